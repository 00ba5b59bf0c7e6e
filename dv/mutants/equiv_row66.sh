#!/usr/bin/env bash
# usage: dv/mutants/equiv_row66.sh [D], at D = 5 when none is given
exec dv/mutants/equiv_miter.sh 66 frame "${1:-5}"
