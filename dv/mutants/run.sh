#!/usr/bin/env bash
# Run the deliberate test bugs of the mutant table, each on its own copy of the tree
#
# Usage: dv/mutants/run.sh [ID ...]
# Environment: JOBS (cores to use), MUTANT_PARALLEL (rows at once, JOBS / 2
# unless given), MUTANT_TIMEOUT (wall-clock seconds per test run),
# MUTANT_CXXFLAGS (C++ flags of every build in the run), MUTANT_WORK,
# MUTANT_TABLE (another table, to try the runner itself).
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=${MUTANT_TABLE:-$root/dv/mutants/table.tsv}
waivers=$root/dv/mutants/waivers.tsv
work=${MUTANT_WORK:-$root/build/mutants}
jobs_total=${JOBS:-$(nproc)}
parallel=${MUTANT_PARALLEL:-$((jobs_total / 2))}
[ "$parallel" -ge 1 ] || parallel=1
limit=${MUTANT_TIMEOUT:-600}
cxxflags=${MUTANT_CXXFLAGS:--O1 -std=c++17}

# Tests in order of build cost, dearest first, so the long rows start early
order="test-tile test-wm test-peel test-commit test-ingest test-csr"

# Apply a row to the tree under ROOT: its own line, or the one line that still
# holds its old text. On failure the result and its reason go to ROOT.
apply_row() {
  local root=$1 file=$2 line=$3 old=$4 new=$5 at current count indent
  if [ ! -f "$root/$file" ]; then
    echo "line-gone" > "$root/result"
    echo "$file is gone" > "$root/reason"
    return 1
  fi
  at=$line
  current=$(sed -n "${line}p" "$root/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    count=$(sed 's/^[[:space:]]*//' "$root/$file" | grep -cxF -- "$old")
    if [ "$count" = 0 ]; then
      echo "line-gone" > "$root/result"
      echo "old text no longer in $file" > "$root/reason"
      return 1
    elif [ "$count" != 1 ]; then
      echo "line-ambiguous" > "$root/result"
      echo "old text on $count lines of $file, none of them line $line" > "$root/reason"
      return 1
    fi
    at=$(sed 's/^[[:space:]]*//' "$root/$file" | grep -nxF -- "$old" | cut -d: -f1)
  fi

  indent=$(sed -n "${at}p" "$root/$file" | sed 's/[^[:space:]].*//')
  python3 - "$root/$file" "$at" "$indent$new" <<'PY'
import sys
path, line, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split('\n')
lines[line - 1] = text
open(path, 'w').write('\n'.join(lines))
PY
  if cmp -s "$root/$file" "$work/base/$file"; then
    echo "not-applied" > "$root/result"
    return 1
  fi
}

# One row: copy, apply, build, test, and the proof of a survivor that has one
run_row() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy=$work/$id status
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -a "$work/base/." "$copy/"
  if [ "$file" != - ]; then
    apply_row "$copy" "$file" "$line" "$old" "$new" || return
  fi

  # Build once, first, so a compile failure never counts as a kill; the test
  # target then finds its binaries up to date
  if ! make -C "$copy" -s "mutant-build-$test" CXXFLAGS_DV="$cxxflags" > "$copy/build.log" 2>&1; then
    echo "build-error" > "$copy/result"
    return
  fi

  timeout "$limit" make -C "$copy" -s "$test" CXXFLAGS_DV="$cxxflags" > "$copy/test.log" 2>&1
  status=$?
  rm -rf "$copy/build"
  if [ "$status" = 124 ]; then
    echo "timeout" > "$copy/result"
    return
  elif [ "$status" != 0 ]; then
    echo "killed" > "$copy/result"
    return
  fi

  # A survivor with an equivalence proof against the unmodified snapshot. The
  # same check must also find the proof's control row (a killed row of the
  # same unit) not equivalent, or it shows nothing.
  local proofs=$work/base/dv/mutants/proofs control
  if [ "$file" != - ] && [ -f "$proofs/$id.eqy" ]; then
    control=$work/$id-control
    rm -rf "$control"
    mkdir -p "$control"
    cp -a "$work/base/rtl" "$control/"
    if ! IFS=$'\t' read -r _ cfile cline _ _ cold cnew < <(awk -F'\t' -v id="$(cat "$proofs/$id.control")" \
      '$1 == id' "$table") || ! apply_row "$control" "$cfile" "$cline" "$cold" "$cnew"; then
      echo "proof-failed" > "$copy/result"
      echo "control row $(cat "$proofs/$id.control" 2>/dev/null) could not be applied" > "$copy/reason"
      return
    fi
    if JOBS=2 timeout "$limit" "$work/base/dv/mutants/equiv.sh" "$proofs/$id.eqy" "$work/base" "$copy" \
      "$copy/equiv" PASS > "$copy/proof.log" 2>&1 &&
      JOBS=2 timeout "$limit" "$work/base/dv/mutants/equiv.sh" "$proofs/$id.eqy" "$work/base" "$control" \
        "$control/equiv" FAIL > "$copy/control.log" 2>&1; then
      echo "proved" > "$copy/result"
    else
      echo "proof-failed" > "$copy/result"
    fi
    return
  fi
  echo "survived" > "$copy/result"
}

# The whole run is one function, read in full before it starts, so an edit of
# this file during a run cannot change the rest of that run
main() {
  only=" $* "
  mkdir -p "$work"
  start=$(date +%s)

  # One snapshot of the tracked files and this folder, so edits made during the
  # run reach no row
  rm -rf "$work/base"
  mkdir -p "$work/base"
  { git ls-files -z; git ls-files -z --others --exclude-standard dv/mutants; } |
    tar --null -T - --ignore-failed-read -cf - 2>/dev/null | tar -xf - -C "$work/base"
  rm -rf "$work/base/build"

  # Jobs: one baseline per test on the unmodified copy, then the rows, dearest
  # test first
  rows=$work/rows.tsv
  jobs=$work/jobs.tsv
  : > "$rows"
  : > "$jobs"
  tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind test old new; do
    [ "$only" = "  " ] || [[ "$only" == *" $id "* ]] || continue
    printf "%s\t%s\t%s\t%s\t%s\t%s\n" "$id" "$file" "$line" "$test" "$old" "$new" >> "$rows"
  done
  tests=$(cut -f4 "$rows" | sort -u)
  for test in $tests; do
    [[ " $order " == *" $test "* ]] || order="$order $test"
  done
  for test in $order; do
    grep -qxF -- "$test" <<< "$tests" || continue
    printf "baseline-%s\t-\t0\t%s\t-\t-\n" "$test" "$test" >> "$jobs"
    awk -F'\t' -v test="$test" '$4 == test' "$rows" >> "$jobs"
  done
  if [ ! -s "$jobs" ]; then
    echo "mutants: no row matches '$*'"
    exit 1
  fi
  echo "mutants: $(wc -l < "$rows") rows, $parallel at once, C++ flags '$cxxflags'"

  export -f apply_row run_row
  export work limit cxxflags table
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
  declare -A tally=()
  while IFS=$'\t' read -r id file kind test result; do
    case $id in id|baseline-*) continue ;; esac
    reason=""
    if [ "$result" = survived ] && [ -f "$waivers" ]; then
      reason=$(awk -F'\t' -v id="$id" '$1 == id && NF >= 2 && $2 != "" {print $2}' "$waivers")
      if [ -n "$reason" ]; then
        result=waived
        waived=$((waived + 1))
        echo "mutants: $id survived, waived: $reason"
      fi
    fi
    tally[$result]=$((${tally[$result]:-0} + 1))
    case $result in
      killed | waived) ;;
      proved) echo "mutants: $id survived, proved equivalent by eqy with dv/mutants/proofs/$id.eqy" ;;
      line-gone | line-ambiguous)
        echo "mutants: $id $result ($(cat "$work/$id/reason")), the table must be updated"
        failed=1
        ;;
      *)
        echo "mutants: $id $result ($test)"
        failed=1
        ;;
    esac
  done < "$results"
  if [ "$waived" -gt 2 ]; then
    echo "mutants: $waived waivers, at most 2 are allowed"
    failed=1
  fi

  column -t -s $'\t' "$results"
  summary=""
  for result in killed proved waived survived line-gone line-ambiguous build-error timeout not-applied proof-failed no-result; do
    [ -n "${tally[$result]:-}" ] && summary="$summary, ${tally[$result]} $result"
  done
  echo "mutants: ${summary#, }"
  echo "mutants: $(($(date +%s) - start)) s wall time, $parallel rows at once, results in $results"
  [ "$failed" = 0 ] || { echo "mutants: FAILED"; exit 1; }
  echo "mutants: every row killed, proved or waived"
}

main "$@"
