#!/usr/bin/env bash
# usage: dv/mutants/equiv_row76.sh [D], at D = 5 when none is given
# TUSER is compared only while TVALID is high, because the fault is in its reset value.
exec dv/mutants/equiv_frame.sh 76 "${1:-5}" 1
