#!/usr/bin/env bash
# usage: dv/mutants/prove.sh TABLE [UNIT...]
set -u
table=$1
shift

# Every row noted equivalent has its proof script, dv/mutants/equiv_rowN.sh, and the proof is
# run again on the current RTL, so a note alone never excuses a survivor.
status=0 count=0
while IFS=$'\t' read -r row unit _ _ _ _ _ _ _ note; do
  [[ $note == equivalent:* ]] || continue
  if [ $# -gt 0 ] && [[ " $* " != *" $unit "* ]] && [[ " $* " != *" ${unit#jrb_} "* ]]; then
    continue
  fi
  count=$((count + 1))
  script=dv/mutants/equiv_row$row.sh
  if [ ! -x "$script" ]; then
    echo "row $row: no proof script $script"
    status=1
  elif ! "$script"; then
    status=1
  fi
done < <(grep -v '^#' "$table" | tail -n +2)
echo "proofs: $count rows noted equivalent, $([ $status -eq 0 ] && echo all proved || echo not all proved)"
exit $status
