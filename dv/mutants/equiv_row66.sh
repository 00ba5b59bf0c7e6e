#!/usr/bin/env bash
# usage: dv/mutants/equiv_row66.sh [D], at D = 5 when none is given
exec dv/mutants/equiv_frame.sh 66 "${1:-5}"
