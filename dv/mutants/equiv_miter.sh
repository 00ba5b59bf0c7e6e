#!/usr/bin/env bash
# usage: dv/mutants/equiv_miter.sh ROW UNIT D [WRAPPER_PARAMETERS], UNIT graph or frame
set -eu
row=$1 unit=$2 d=$3 parameters=${4:-}
table=dv/mutants/table.tsv
work=build/mutants/equiv$row/d$d
case $unit in
  graph) sources="jrb_qec_pkg.sv jrb_qec_graph_if.sv jrb_qec_graph_edge.sv jrb_qec_graph_vertex.sv jrb_qec_graph.sv" ;;
  frame) sources="jrb_qec_pkg.sv jrb_qec_corr_if.sv jrb_qec_flip_if.sv jrb_qec_ctl_if.sv jrb_qec_frame_opq.sv jrb_qec_frame.sv" ;;
  *) echo "equiv_miter: unknown unit $unit"; exit 1 ;;
esac
top=${unit}_flat

# mutated copy of the RTL
rm -rf "$work"
mkdir -p "$work/gate"
cp -r rtl "$work/gate/"
python3 scripts/mutants/apply.py "$table" "$row" "$work/gate" >"$work/apply.log"

files() { for f in $sources; do echo -n "$1/$f "; done; echo "dv/mutants/$top.sv"; }
read_design() {
  echo "read_slang $(files "$1") --top $top -G D=$d $parameters; prep -top $top; rename $top $2;
    design -stash $2"
}

# MITER
# Every register starts at zero in both copies and every input sequence is allowed, resets and
# clears at any cycle included. Registers that the two copies hold alike are merged first, which
# halves the sequential problem.
yosys -q -l "$work/miter.log" -p "$(read_design rtl gold); $(read_design "$work/gate/rtl" gate);
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate;
  miter -equiv -flatten gold gate miter; hierarchy -top miter; flatten; memory_map; opt; techmap; opt;
  setundef -undriven -zero; setundef -init -zero; opt_merge -share_all; opt -full; dffunmap; aigmap;
  opt_clean; write_aiger $work/miter.aig" >/dev/null 2>&1 ||
  { echo "row $row: no miter, see $work/miter.log"; exit 1; }

# The miter's output is asserted when any output differs. Signal correspondence and induction
# prove that it never is.
yosys-abc -c "read_aiger $work/miter.aig; print_stats; dprove -v" >"$work/prove.log" 2>&1
if grep -q '^Networks are equivalent' "$work/prove.log"; then
  echo "row $row equivalent at D = $d"
else
  echo "row $row: equivalence not proved at D = $d, see $work/prove.log"
  exit 1
fi
