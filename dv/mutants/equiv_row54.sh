#!/usr/bin/env bash
# usage: dv/mutants/equiv_row54.sh [D...], at D = 3 and 5 when none is given
set -u
status=0
for d in ${*:-3 5}; do
  dv/mutants/equiv_miter.sh 54 graph "$d" &
done
for job in $(jobs -p); do wait "$job" || status=1; done
exit $status
