#!/usr/bin/env bash
# usage: run.sh TABLE [UNIT...]
set -u
scripts=$(dirname "$0")
out=build/mutants
jobs=${MUTANT_JOBS:-4}

# The Makefile includes fragments from syn/, so it is copied with the sources.
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv sw scripts tools Makefile "$1"/
  for extra in syn tests; do
    if [ -d "$extra" ]; then cp -r "$extra" "$1"/; fi
  done
}

# ERRORS OF THE BUILD CHECK
# The open-source front end elaborates the test's sources, and only errors that the
# unmutated tree does not have count, so RTL still in progress elsewhere does not hide a row.
build_errors() {
  local dir=$1 test=$2 list top
  list=$(make -s --no-print-directory -C "$dir" "mutant-sources-$test") || return 1
  set -- $list
  top=$1
  shift
  (cd "$dir" && slang -q --error-limit=0 --top "$top" $(python3 scripts/mutants/sources.py "$@") 2>&1) |
    grep ': error:' | sed -E 's/^([^:]+:[0-9]+):[0-9]+:/\1:/' | sort -u
  return 0
}

# ONE ROW
if [ "${1:-}" = --row ]; then
  table=$2 row=$3
  IFS=$'\t' read -r _ unit class _ _ _ test _ <<<"$(awk -F'\t' -v r="$row" '$1 == r' "$table")"
  dir=$out/$row
  copy_tree "$dir"
  python3 "$scripts/apply.py" "$table" "$row" "$dir" >"$dir/apply.log" 2>&1
  applied=$?
  if [ "$(cat "$out/base/$test.status")" != pass ]; then
    status="not run, test fails unmutated"
  elif [ $applied -eq 3 ]; then
    status="line gone"
  elif [ $applied -ne 0 ]; then
    status="not run, see $dir/apply.log"
  elif ! build_errors "$dir" "$test" >"$dir/build.errors"; then
    status="not run, no source list for $test"
  elif [ -n "$(comm -13 "$out/base/$test.errors" "$dir/build.errors")" ]; then
    status="no build"
  elif make -s --no-print-directory -C "$dir" "run-$test" >"$dir/run.log" 2>&1; then
    status=survived
  else
    status=killed
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$row" "$unit" "$class" "$test" "$status" >"$dir/result"
  printf 'row %s %s %s %s: %s\n' "$row" "$unit" "$class" "$test" "$status"
  exit 0
fi

table=$1
shift
[ -s "$table" ] || { echo "mutants: no table $table"; exit 1; }

# ROWS OF THE CHOSEN UNITS
rows=()
while IFS=$'\t' read -r row unit _; do
  if [ $# -eq 0 ] || [[ " $* " == *" $unit "* ]] || [[ " $* " == *" ${unit#jrb_} "* ]]; then
    rows+=("$row")
  fi
done < <(grep -v '^#' "$table" | tail -n +2)
[ ${#rows[@]} -gt 0 ] || { echo "mutants: no rows for $*"; exit 1; }
tests=$(for r in "${rows[@]}"; do awk -F'\t' -v r="$r" '$1 == r { print $7 }' "$table"; done | sort -u)

# UNMUTATED BASELINE
mkdir -p "$out"
copy_tree "$out/base"
# The baselines share MUTANT_JOBS with the rows, so that CI never runs more at once.
for test in $tests; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  (
    if make -s --no-print-directory -C "$out/base" "run-$test" >"$out/base/$test.run.log" 2>&1; then
      echo pass >"$out/base/$test.status"
    else
      echo fail >"$out/base/$test.status"
    fi
    build_errors "$out/base" "$test" >"$out/base/$test.errors" || echo fail >"$out/base/$test.status"
    echo "baseline $test: $(cat "$out/base/$test.status")"
  ) &
done
wait

# MUTANTS
printf '%s\n' "${rows[@]}" | xargs -P "$jobs" -I{} "$0" --row "$table" {}

# SUMMARY
for r in "${rows[@]}"; do
  cat "$out/$r/result" 2>/dev/null || printf '%s\t-\t-\t-\tnot run, no result\n' "$r"
done >"$out/results.tsv"
killed=0 survived=0 other=0 waived=0
while IFS=$'\t' read -r row _ _ _ status; do
  note=$(awk -F'\t' -v r="$row" '$1 == r { print $10 }' "$table")
  case $status in
    killed) killed=$((killed + 1)) ;;
    survived)
      # Only a proof of equivalence or a waiver with its reason excuses a survivor.
      if [[ $note == equivalent:* || $note == waived:* ]]; then
        echo "row $row survived, noted: $note"
      else
        survived=$((survived + 1))
      fi ;;
    *) other=$((other + 1)) ;;
  esac
  [[ $note == waived* ]] && waived=$((waived + 1))
done <"$out/results.tsv"
echo "mutants: $killed killed, $survived survived, $other without a verdict (see $out/results.tsv)"
[ "$waived" -le 2 ] || { echo "mutants: $waived rows waived, at most 2 allowed"; exit 1; }
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
