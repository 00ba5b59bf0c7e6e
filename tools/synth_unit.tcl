# Synthesis of one unit for layout: gatesyn tools/synth_unit.tcl TOP FILELIST
# WRAPPER SDC OUT_DIR THREADS. Writes OUT_DIR/TOP.v, OUT_DIR/TOP.rpt and the
# stages for the equivalence check in OUT_DIR/stages.
if {[llength $argv] != 6} {
  error "usage: gatesyn tools/synth_unit.tcl TOP FILELIST WRAPPER SDC OUT_DIR THREADS"
}
lassign $argv top file_list wrapper sdc_file out_dir threads
file mkdir $out_dir
file delete -force $out_dir/stages $out_dir/$top.v $out_dir/$top.rpt

# LIBRARIES
# The same slow-corner RVT set as the full synthesis, fakeram last.
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [list $lib_dir/fakeram_256x128.lib]
foreach lib [concat $cell_libs $macro_libs] {
  if {![file exists $lib]} { error "missing library $lib" }
  read_liberty $lib
}
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram_256x128.lef

# LAYOUT HAND-OVER
# As the flow's own script does for laypnr: a tie cell per constant port,
# port buffers of the flow's size, and tap names kept for the proof.
set_tie_cells -per_port -z_outputs -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_design_rules -keep_tap_names

# SOURCES
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
  lappend sources $line
}
close $list_channel
lappend sources $wrapper

set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n
read_rtl -top $top -define JRB_RAM_MACRO=1 {*}$sources
link_design $top
read_sdc $sdc_file

# BUILD
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# REPORT
report_estimate > $out_dir/$top.estimate.rpt
set report [open $out_dir/$top.rpt w]
puts $report "top $top"
puts $report "clock period [get_property [get_clocks clk] period] ps"
puts $report "cells [llength [get_cells -hierarchical *]]"
puts $report "registers [llength [get_pins -hierarchical */CLK]]"
puts $report "macros [llength [get_cells -hierarchical * -filter {is_macro == true}]]"
puts $report "worst setup slack [format %.1f [worst_slack -max]] ps (ideal clock, before buffering)"
close $report
report_checks -path_count 1 > $out_dir/$top.worst.rpt

if {![file exists $out_dir/$top.v] || ![file exists $out_dir/$top.rpt]} {
  error "synthesis report missing"
}
