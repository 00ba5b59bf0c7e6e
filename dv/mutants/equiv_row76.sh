#!/usr/bin/env bash
# usage: dv/mutants/equiv_row76.sh [D], at D = 5 when none is given
# TUSER is compared only while TVALID is high, because the fault is in its reset value.
exec dv/mutants/equiv_miter.sh 76 frame "${1:-5}" "-G TUSER_WITH_TVALID=1"
