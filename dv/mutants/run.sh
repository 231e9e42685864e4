#!/usr/bin/env bash
# Run the deliberate test bugs of the mutant table, each on its own copy of the tree
#
# Usage: dv/mutants/run.sh [ID ...]
# Environment: MUTANT_WORK (work folder), MUTANT_PARALLEL (rows at once, at
# most 4), MUTANT_TIMEOUT (wall-clock seconds per test run).
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=$root/dv/mutants/table.tsv
waivers=$root/dv/mutants/waivers.tsv
work=${MUTANT_WORK:-$root/build/mutants}
parallel=${MUTANT_PARALLEL:-4}
limit=${MUTANT_TIMEOUT:-600}
[ "$parallel" -le 4 ] || parallel=4

# One row: copy, apply, build, test
run_row() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy=$work/$id at current count indent status
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -a "$work/base/." "$copy/"

  # The row's line, or the one line still holding its old text
  at=$line
  current=""
  [ "$file" = - ] || current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [ "$file" != - ] && [ "$current" != "$old" ]; then
    count=$(sed 's/^[[:space:]]*//' "$copy/$file" | grep -cxF -- "$old")
    if [ "$count" != 1 ]; then
      echo "line-gone" > "$copy/result"
      return
    fi
    at=$(sed 's/^[[:space:]]*//' "$copy/$file" | grep -nxF -- "$old" | cut -d: -f1)
  fi

  if [ "$file" != - ]; then
    indent=$(sed -n "${at}p" "$copy/$file" | sed 's/[^[:space:]].*//')
    python3 - "$copy/$file" "$at" "$indent$new" <<'PY'
import sys
path, line, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split('\n')
lines[line - 1] = text
open(path, 'w').write('\n'.join(lines))
PY
    if cmp -s "$copy/$file" "$work/base/$file"; then
      echo "not-applied" > "$copy/result"
      return
    fi
  fi

  # Build first, so a compile failure never counts as a kill
  if ! make -C "$copy" -s "mutant-build-$test" > "$copy/build.log" 2>&1; then
    echo "build-error" > "$copy/result"
    return
  fi

  timeout "$limit" make -C "$copy" -s "$test" > "$copy/test.log" 2>&1
  status=$?
  if [ "$status" = 124 ]; then
    echo "timeout" > "$copy/result"
  elif [ "$status" != 0 ]; then
    echo "killed" > "$copy/result"
  else
    echo "survived" > "$copy/result"
  fi
  rm -rf "$copy/build"
}

if [ "${1:-}" = --row ]; then
  shift
  run_row "$@"
  exit 0
fi

only=" $* "
mkdir -p "$work"
start=$(date +%s)

# One snapshot of the tracked files and this folder, so edits made during the
# run reach no row
rm -rf "$work/base"
mkdir -p "$work/base"
{ git ls-files -z; git ls-files -z --others --exclude-standard dv/mutants; } | tar --null -T - --ignore-failed-read -cf - 2>/dev/null | tar -xf - -C "$work/base"
rm -rf "$work/base/build"

# Jobs: one baseline per test on the unmodified copy, then the rows
jobs=$work/jobs.tsv
: > "$jobs"
tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind test old new; do
  [ "$only" = "  " ] || [[ "$only" == *" $id "* ]] || continue
  printf "%s\t%s\t%s\t%s\t%s\t%s\n" "$id" "$file" "$line" "$test" "$old" "$new" >> "$jobs.rows"
done
touch "$jobs.rows"
for test in $(cut -f4 "$jobs.rows" | sort -u); do
  printf "baseline-%s\t-\t0\t%s\t-\t-\n" "$test" "$test" >> "$jobs"
done
cat "$jobs.rows" >> "$jobs"
rm -f "$jobs.rows"
if [ ! -s "$jobs" ]; then
  echo "mutants: no row matches '$*'"
  exit 1
fi

export -f run_row
export work limit
tr '\n' '\0' < "$jobs" | xargs -0 -P "$parallel" -I{} bash -c '
  IFS=$'"'"'\t'"'"' read -r id file line test old new <<< "$1"
  run_row "$id" "$file" "$line" "$test" "$old" "$new"
  echo "$id: $(cat "$work/$id/result" 2>/dev/null || echo no-result)"
' _ {}

# Results table and verdict
results=$work/results.tsv
printf "id\tfile\tkind\ttest\tresult\n" > "$results"
failed=0
for test in $(awk -F'\t' '$1 ~ /^baseline-/ {print $4}' "$jobs"); do
  result=$(cat "$work/baseline-$test/result" 2>/dev/null || echo no-result)
  case $result in survived) result=passed ;; killed) result=failed ;; esac
  printf "baseline-%s\t-\t-\t%s\t%s\n" "$test" "$test" "$result" >> "$results"
  if [ "$result" != passed ]; then
    echo "mutants: $test fails on the unmodified tree ($result), so no row of it counts"
    failed=1
  fi
done
tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind test old new; do
  cut -f1 "$jobs" | grep -qxF -- "$id" || continue
  printf "%s\t%s\t%s\t%s\t%s\n" "$id" "$file" "$kind" "$test" "$(cat "$work/$id/result" 2>/dev/null || echo no-result)"
done >> "$results"

waived=0
while IFS=$'\t' read -r id file kind test result; do
  case $id in id|baseline-*) continue ;; esac
  [ "$result" = killed ] && continue
  reason=""
  [ -f "$waivers" ] && reason=$(awk -F'\t' -v id="$id" '$1 == id && NF >= 2 && $2 != "" {print $2}' "$waivers")
  if [ "$result" = survived ] && [ -n "$reason" ]; then
    waived=$((waived + 1))
    echo "mutants: $id survived, waived: $reason"
  else
    echo "mutants: $id $result ($test)"
    failed=1
  fi
done < "$results"
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived waivers, at most 2 are allowed"
  failed=1
fi

column -t -s $'\t' "$results"
echo "mutants: $(($(date +%s) - start)) s, results in $results"
[ "$failed" = 0 ] || { echo "mutants: FAILED"; exit 1; }
echo "mutants: every row killed or waived"
