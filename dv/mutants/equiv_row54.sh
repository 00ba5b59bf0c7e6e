#!/usr/bin/env bash
# usage: dv/mutants/equiv_row54.sh [D...], at D = 3 and 5 when none is given
set -eu
table=dv/mutants/table.tsv
base=build/mutants/equiv54
distances=${*:-3 5}

# mutated copy of the RTL
rm -rf "$base/gate"
mkdir -p "$base/gate"
cp -r rtl "$base/gate/"
python3 scripts/mutants/apply.py "$table" 54 "$base/gate" >"$base/apply.log"
gate=$base/gate/rtl

files() { echo "$1/jrb_qec_pkg.sv $1/jrb_qec_graph_if.sv $1/jrb_qec_graph_edge.sv $1/jrb_qec_graph_vertex.sv $1/jrb_qec_graph.sv dv/mutants/graph_flat.sv"; }
read_design() { echo "read_slang $(files "$1") --top graph_flat -G D=$2; prep -top graph_flat; flatten; opt_clean"; }

prove() {
  local d=$1 work=$base/d$1
  mkdir -p "$work"

  # The mutated child flags differ by construction, so no equality is assumed on them, and
  # every other net, the outputs included, must be proved equal.
  yosys -p "$(read_design rtl "$d"); select -list w:*child*" 2>/dev/null | sed -n 's|^graph_flat/||p' >"$work/blacklist.txt"
  [ -s "$work/blacklist.txt" ]
  yosys -q -l "$work/equiv.log" -p "$(read_design rtl "$d"); rename graph_flat gold; design -stash gold;
    $(read_design "$gate" "$d"); rename graph_flat gate; design -stash gate;
    design -copy-from gold -as gold gold; design -copy-from gate -as gate gate;
    equiv_make -blacklist $work/blacklist.txt gold gate equiv; hierarchy -top equiv;
    equiv_struct; equiv_simple -undef; equiv_induct -undef; equiv_status -assert" >/dev/null
  echo "row 54 equivalent at D = $d"
}

# distances in parallel
pids=()
for d in $distances; do
  prove "$d" &
  pids+=($!)
done
status=0
for pid in "${pids[@]}"; do wait "$pid" || status=1; done
[ $status -eq 0 ] || echo "row 54: equivalence not proved, see $base/d*/equiv.log"
exit $status
