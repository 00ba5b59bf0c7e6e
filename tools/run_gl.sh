#!/usr/bin/env bash
# usage: run_gl.sh LOG TOP SEED ARGS...
# Four-state run of a netlist: no two-state start, and the cells' specify
# blocks off, so the netlist runs at zero delay from unknown register values.
set -u
log=$1 top=$2 seed=$3
shift 3
mkdir -p "$(dirname "$log")"
timeout 3600 poppy sim "$@" --top "$top" --seed "$seed" -nospecify --timescale 1ns/10ps \
  >"$log" 2>&1
rc=$?
if [ $rc -ne 0 ]; then
  echo "exit $rc" >>"$log"
  exit 1
fi
grep -q '^TEST PASSED' "$log" || { echo "no pass line" >>"$log"; exit 1; }
! grep -q '^TEST FAILED' "$log"
