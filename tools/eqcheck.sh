#!/usr/bin/env bash
# usage: eqcheck.sh RUN_DIR TOP NETLIST STAGES FILE_LIST|none [SOURCE..]
set -u
run_dir=$1 top=$2 netlist=$3 stages=$4 file_list=$5
shift 5
budget=${EQ_BUDGET_S:-1800}
threads=${EQ_THREADS:-2}
tools_dir=$(cd "$(dirname "$0")" && pwd -P)

mkdir -p "$run_dir"
run_dir=$(cd "$run_dir" && pwd -P)
verdict=$run_dir/verdict
rm -rf "$run_dir/in" "$run_dir/out" "$verdict"
mkdir -p "$run_dir/in" "$run_dir/out"

finish() {
  echo "$1 $top: $2" >"$verdict"
  echo "$1 $top: $2"
  [ "$1" = pass ]
  exit
}

# LIBRARIES
# The slow-corner RVT set of synthesis, with the RAM macro last.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram_256x128.lib"
)
lib_args=()
lib_list=""
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || finish fail "library $lib missing"
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done

# INPUTS
# eqcheck refuses paths through links and inputs in its own folder, so real
# copies go one folder below the run.
[ -s "$netlist" ] || finish fail "netlist $netlist missing"
[ -d "$stages" ] && [ -n "$(ls -A "$stages")" ] || finish fail "stages folder $stages missing"
cp -L "$netlist" "$run_dir/in/net.v"
cp -rL "$stages" "$run_dir/in/stages"

list_args=()
[ "$file_list" = none ] || list_args=(-f "$file_list")
gatesyn ref --top "$top" "${lib_args[@]}" -D JRB_RAM_MACRO=1 "${list_args[@]}" "$@" \
  --findings "$run_dir/in/ref.findings" -o "$run_dir/in/ref.v" >"$run_dir/out/ref.log" 2>&1 \
  || finish fail "reference not written (see $run_dir/out/ref.log)"
[ -s "$run_dir/in/ref.v" ] || finish fail "reference empty"

sed -e "s|@TOP@|$top|g" -e "s|@LIBS@|$lib_list|" -e "s|@BUDGET@|$budget|" \
  -e "s|@THREADS@|$threads|" "$tools_dir/eqcheck_job.yaml" >"$run_dir/job.yaml"

# CHECK
# Exit 0 alone is a proof. 1 is a difference, 2 no answer within the budget,
# and 3 to 5 a refused input or a tool that could not run.
start=$(date +%s)
(cd "$run_dir" && eqcheck --config job.yaml) >"$run_dir/out/run.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))
line=$(grep -o 'Verdict: .*' "$run_dir/out/run.log" | tail -1 | cut -c1-160)
case $rc in
  0) finish pass "equivalent in $seconds s" ;;
  1) finish fail "not equivalent in $seconds s: $line" ;;
  2) finish fail "undecided in $seconds s: $line" ;;
  *) finish fail "no check (exit $rc) in $seconds s: $line" ;;
esac
