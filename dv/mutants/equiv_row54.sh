#!/usr/bin/env bash
# usage: dv/mutants/equiv_row54.sh D, after make mutants-jrb_qec_graph has made build/mutants/54
set -eu
d=${1:-5}
gate=build/mutants/54/rtl
work=build/mutants/equiv54_d$d
mkdir -p "$work"
files() { echo "$1/jrb_qec_pkg.sv $1/jrb_qec_graph_if.sv $1/jrb_qec_graph_edge.sv $1/jrb_qec_graph_vertex.sv $1/jrb_qec_graph.sv dv/mutants/graph_flat.sv"; }
read_design() { echo "read_slang $(files "$1") --top graph_flat -G D=$d; prep -top graph_flat; flatten; opt_clean"; }

# The mutated child flags differ by construction, so no equality is assumed on them, and
# every other net, the outputs included, must be proved equal.
yosys -p "$(read_design rtl); select -list w:*child*" 2>/dev/null | sed -n 's|^graph_flat/||p' >"$work/blacklist.txt"
[ -s "$work/blacklist.txt" ]
yosys -q -l "$work/equiv.log" -p "$(read_design rtl); rename graph_flat gold; design -stash gold;
  $(read_design "$gate"); rename graph_flat gate; design -stash gate;
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate;
  equiv_make -blacklist $work/blacklist.txt gold gate equiv; hierarchy -top equiv;
  equiv_struct; equiv_simple -undef; equiv_induct -undef; equiv_status -assert"
echo "row 54 equivalent at D = $d"
