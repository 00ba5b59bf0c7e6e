#!/usr/bin/env bash
# usage: dv/mutants/prove.sh TABLE [UNIT...]
set -u
table=$1
shift

# Every row noted equivalent has its proof script, dv/mutants/equiv_rowN.sh, and the proof is
# run again on the current RTL, so a note alone never excuses a survivor. The proofs run at once.
pids=()
rows=()
status=0
while IFS=$'\t' read -r row unit _ _ _ _ _ _ _ note; do
  [[ $note == equivalent:* ]] || continue
  if [ $# -gt 0 ] && [[ " $* " != *" $unit "* ]] && [[ " $* " != *" ${unit#jrb_} "* ]]; then
    continue
  fi
  script=dv/mutants/equiv_row$row.sh
  if [ ! -x "$script" ]; then
    echo "row $row: no proof script $script"
    status=1
    continue
  fi
  "$script" &
  pids+=($!)
  rows+=("$row")
done < <(grep -v '^#' "$table" | tail -n +2)

for i in "${!pids[@]}"; do
  wait "${pids[$i]}" || { echo "row ${rows[$i]}: proof failed"; status=1; }
done
echo "proofs: ${#rows[@]} rows noted equivalent, $([ $status -eq 0 ] && echo all proved || echo not all proved)"
exit $status
