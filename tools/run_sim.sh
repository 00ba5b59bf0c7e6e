#!/usr/bin/env bash
# usage: run_sim.sh LOG TOP DUT SEED ARGS...
set -u
log=$1 top=$2 dut=$3 seed=$4
shift 4
mkdir -p "$(dirname "$log")"
init=()
[ -n "$dut" ] && init=(--two-state=random:"$seed" --two-state-module "$dut")
# A failing run can print an assertion message every cycle until its watchdog, so only the
# first 64 MB of the log are kept. The run still goes to its end and its exit code decides.
timeout 1200 poppy sim "$@" --top "$top" --seed "$seed" "${init[@]}" 2>&1 |
  { head -c 67108864; cat >/dev/null; } >"$log"
rc=${PIPESTATUS[0]}
if [ $rc -ne 0 ]; then
  echo "exit $rc" >>"$log"
  exit 1
fi
grep -q '^TEST PASSED' "$log" || { echo "no pass line" >>"$log"; exit 1; }
! grep -q '^TEST FAILED' "$log"
