if {[llength $argv] < 4} {
  error "usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR \[INSTANCE:MODULE ..\]"
}
lassign $argv top file_list sdc_file out_dir
set instances {}
set modules {}
foreach word [lrange $argv 4 end] {
  lassign [split $word :] instance module
  lappend instances $instance
  lappend modules $module
}
file mkdir $out_dir

# LIBRARIES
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

# SOURCES
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
  lappend sources $line
}
close $list_channel

set_thread_count 2
set_design_rules -same_polarity
set_reset_inputs rst_n
if {[llength $modules] > 0} { set_keep_hierarchy {*}$modules }
read_rtl -top $top -define JRB_RAM_MACRO=1 {*}$sources
link_design $top
read_sdc $sdc_file

# BUILD
synthesize
write_netlist $out_dir/$top.v

# REPORT
proc end_line {file_name} {
  set channel [open $file_name r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    if {[string match "Endpoint *" $line]} { return $line }
  }
  return ""
}

set worst [worst_slack -max]

# the estimate counts wires, the clock tree and port buffers
report_estimate > $out_dir/$top.estimate.rpt
set estimate_slack none
set channel [open $out_dir/$top.estimate.rpt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from .* slack (\S+)$} $line -> value]} {
    set estimate_slack [format %.1f $value]
    break
  }
}
close $channel

set report [open $out_dir/$top.rpt w]
puts $report "top $top"
puts $report "clock period [get_property [get_clocks clk] period] ps"
puts $report "cells [llength [get_cells -hierarchical *]]"
puts $report "registers [llength [get_pins -hierarchical */CLK]]"
puts $report "macros [llength [get_cells -hierarchical * -filter {is_macro == true}]]"
puts $report "worst setup slack [format %.1f $worst] ps (ideal clock, before buffering)"
puts $report "worst setup slack $estimate_slack ps (layout estimate)"
puts $report "total negative slack [format %.1f [total_negative_slack -max]] ps"
puts $report ""

# PER UNIT
# A unit's slack is that of the paths ending in it, at register data pins
# and macro inputs.
puts $report [format "%-12s %8s %10s %12s  %s" instance cells registers "slack (ps)" "worst path"]
foreach name $instances {
  set cells [get_cells -quiet $name/*]
  set registers [get_pins -quiet $name/*/CLK]
  set ends {}
  foreach clock_pin $registers {
    set data_pin [get_pins -quiet [regsub {/CLK$} [get_full_name $clock_pin] /D]]
    if {[llength $data_pin] > 0} { lappend ends $data_pin }
  }
  foreach macro [get_cells -quiet $name/* -filter {is_macro == true}] {
    set ends [concat $ends [get_pins -quiet -of_objects $macro -filter {direction == input}]]
  }
  set slack 1e30
  set worst_pin ""
  foreach pin $ends {
    set pin_slack [get_property $pin slack_max]
    if {$pin_slack < $slack} {
      set slack $pin_slack
      set worst_pin $pin
    }
  }
  set path ""
  if {$worst_pin ne ""} {
    report_checks -to $worst_pin -path_count 1 > $out_dir/unit_$name.rpt
    report_checks -to $worst_pin -path_count 1 -format end > $out_dir/unit_$name.end
    set path [end_line $out_dir/unit_$name.end]
    if {$path eq ""} { set path "Endpoint [get_full_name $worst_pin] (no path reported)" }
  }
  puts $report [format "%-12s %8d %10d %12.1f  %s" $name [llength $cells] [llength $registers] $slack $path]
}
report_checks -to [all_outputs] -path_count 1 -format end > $out_dir/unit_ports.end
puts $report [format "%-12s %8s %10s %12s  %s" outputs - - - [end_line $out_dir/unit_ports.end]]
close $report

report_checks -path_count 200 -format end > $out_dir/$top.paths.rpt
report_checks -path_count 1 > $out_dir/$top.worst.rpt
report_results

if {![file exists $out_dir/$top.v] || ![file exists $out_dir/$top.rpt]} {
  error "synthesis report missing"
}
