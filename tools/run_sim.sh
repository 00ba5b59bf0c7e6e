#!/usr/bin/env bash
# usage: run_sim.sh LOG TOP DUT SEED ARGS...
set -u
log=$1 top=$2 dut=$3 seed=$4
shift 4
mkdir -p "$(dirname "$log")"
init=()
[ -n "$dut" ] && init=(--two-state=random:"$seed" --two-state-module "$dut")
timeout 1200 poppy sim "$@" --top "$top" --seed "$seed" "${init[@]}" >"$log" 2>&1
rc=$?
if [ $rc -ne 0 ]; then
  echo "exit $rc" >>"$log"
  exit 1
fi
grep -q '^TEST PASSED' "$log" || { echo "no pass line" >>"$log"; exit 1; }
! grep -q '^TEST FAILED' "$log"
