#!/usr/bin/env bash
# Run the deliberate test bugs of the mutant table, each on its own copy of the tree: run.sh [ID ...]
#
# Environment: JOBS, MUTANT_PARALLEL (rows at once, JOBS / 2 unless given),
# MUTANT_TIMEOUT (wall-clock seconds per test run), MUTANT_PROOF_TIMEOUT (per
# equivalence proof), MUTANT_CXXFLAGS,
# MUTANT_WORK and MUTANT_TABLE (another table, to try the runner itself).
set -uo pipefail
cd "$(dirname "$0")/../.."

# Every copy builds in its own build folder, so variables given to make
# mutants (BUILD among them) must not reach the copies' builds
unset MAKEFLAGS MFLAGS MAKEOVERRIDES MAKELEVEL
waivers=$PWD/dv/mutants/waivers.tsv
export table=${MUTANT_TABLE:-$PWD/dv/mutants/table.tsv} work=${MUTANT_WORK:-$PWD/build/mutants}
export limit=${MUTANT_TIMEOUT:-600} proof_limit=${MUTANT_PROOF_TIMEOUT:-1800} cxxflags=${MUTANT_CXXFLAGS:--O1 -std=c++17}
parallel=${MUTANT_PARALLEL:-$((${JOBS:-$(nproc)} / 2))}
[ "$parallel" -ge 1 ] || parallel=1

# Apply a row to the tree under ROOT, on its own line or on the one line that
# still holds its old text. On failure the result and its reason go to ROOT.
apply_row() {
  local root=$1 file=$2 line=$3 at
  [ -f "$root/$file" ] || { echo line-gone > "$root/result"; echo "$file is gone" > "$root/reason"; return 1; }
  at=$(old=$4 awk -v line="$line" '{ sub(/^[[:space:]]+/, "") }
    $0 == ENVIRON["old"] { count++; at = NR; own = own || NR == line }
    END { print (own ? line : count ? (count == 1 ? at : -count) : 0) }' "$root/$file")
  if [ "$at" = 0 ]; then
    echo line-gone > "$root/result"
    echo "old text no longer in $file" > "$root/reason"
    return 1
  elif [ "$at" -lt 0 ]; then
    echo line-ambiguous > "$root/result"
    echo "old text on $((-at)) lines of $file, none of them line $line" > "$root/reason"
    return 1
  fi
  new=$5 awk -v at="$at" 'NR == at { match($0, /^[[:space:]]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["new"] } 1' \
    "$root/$file" > "$root/$file.mutant" && mv "$root/$file.mutant" "$root/$file"
  ! cmp -s "$root/$file" "$work/base/$file" || { echo not-applied > "$root/result"; return 1; }
}

# One job: copy, apply, build, test, and the proof of a survivor that has one
run_row() {
  local id file line test old new copy status control cfile cline cold cnew proofs=$work/base/dv/mutants/proofs
  IFS=$'\t' read -r id file line test old new <<< "$1"
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -a "$work/base/." "$copy/"
  [ "$file" = - ] || apply_row "$copy" "$file" "$line" "$old" "$new" || return

  # Build first, so a compile failure never counts as a kill
  make -C "$copy" -s "mutant-build-$test" CXXFLAGS_DV="$cxxflags" > "$copy/build.log" 2>&1 ||
    { echo build-error > "$copy/result"; return; }
  timeout "$limit" make -C "$copy" -s "$test" CXXFLAGS_DV="$cxxflags" > "$copy/test.log" 2>&1
  status=$?
  rm -rf "$copy/build"
  case $status in
    0) ;;
    124) echo timeout > "$copy/result"; return ;;
    *) echo killed > "$copy/result"; return ;;
  esac
  [ "$file" != - ] && [ -f "$proofs/$id.eqy" ] || { echo survived > "$copy/result"; return; }

  # The eqy proof against the unmodified snapshot must also find its control
  # row (a killed row of the same unit) not equivalent, or it shows nothing
  control=$work/$id-control
  rm -rf "$control"
  mkdir -p "$control"
  cp -a "$work/base/rtl" "$control/"
  if ! IFS=$'\t' read -r _ cfile cline _ _ cold cnew < <(awk -F'\t' -v id="$(cat "$proofs/$id.control")" '$1 == id' "$table") ||
    ! apply_row "$control" "$cfile" "$cline" "$cold" "$cnew"; then
    echo proof-failed > "$copy/result"
    echo "control row $(cat "$proofs/$id.control" 2> /dev/null) could not be applied" > "$copy/reason"
  elif JOBS=2 timeout "$proof_limit" "$work/base/dv/mutants/equiv.sh" "$proofs/$id.eqy" "$work/base" "$copy" "$copy/equiv" PASS > "$copy/proof.log" 2>&1 &&
    JOBS=2 timeout "$proof_limit" "$work/base/dv/mutants/equiv.sh" "$proofs/$id.eqy" "$work/base" "$control" "$control/equiv" FAIL > "$copy/control.log" 2>&1; then
    echo proved > "$copy/result"
  else
    echo proof-failed > "$copy/result"
  fi
}
run_job() {
  run_row "$1"
  echo "${1%%$'\t'*}: $(cat "$work/${1%%$'\t'*}/result" 2> /dev/null || echo no-result)"
}

# The whole run is one function, read in full before it starts, so an edit of
# this file during a run cannot change the rest of that run
main() {
  local start=$SECONDS jobs=$work/jobs.tsv results=$work/results.tsv test

  # One snapshot of the tracked files and of the untracked sources under rtl/
  # and dv/, so edits made during the run reach no row
  rm -rf "$work/base"
  mkdir -p "$work/base"
  { git ls-files -z; git ls-files -z --others --exclude-standard rtl dv; } |
    tar --null -T - --ignore-failed-read -cf - 2> /dev/null | tar -xf - -C "$work/base"
  rm -rf "$work/base/build"

  # Jobs: one baseline per test on the unmodified copy, then its rows, dearest test first
  awk -F'\t' -v only=" $* " 'NR > 1 && (only == "  " || index(only, " " $1 " ")) { print $1 "\t" $2 "\t" $3 "\t" $5 "\t" $6 "\t" $7 }' \
    "$table" > "$work/rows.tsv"
  for test in $({ printf "%s\n" test-array test-tile test-wm test-peel test-commit test-ingest test-csr; cut -f4 "$work/rows.tsv" | sort -u; } |
    awk '!seen[$0]++'); do
    awk -F'\t' -v test="$test" '$4 == test { if (!rows++) printf "baseline-%s\t-\t0\t%s\t-\t-\n", test, test; print }' "$work/rows.tsv"
  done > "$jobs"
  [ -s "$jobs" ] || { echo "mutants: no row matches '$*'"; exit 1; }
  echo "mutants: $(wc -l < "$work/rows.tsv") rows, $parallel at once, C++ flags '$cxxflags'"
  export -f apply_row run_row run_job
  xargs -d '\n' -n 1 -P "$parallel" bash -c 'run_job "$1"' _ < "$jobs"

  # Results table and verdict
  awk -F'\t' -v OFS='\t' -v work="$work" '
    function result(id,  file, text) { file = work "/" id "/result"; text = "no-result"; getline text < file; close(file); return text }
    BEGIN { print "id", "file", "kind", "test", "result" }
    NR == FNR && /^baseline-/ { text = result($1); print $1, "-", "-", $4, (text == "survived" ? "passed" : text == "killed" ? "failed" : text) }
    NR == FNR { row[$1]; next }
    FNR > 1 && $1 in row { print $1, $2, $4, $5, result($1) }' "$jobs" "$table" > "$results"
  column -t -s $'\t' "$results"
  awk -F'\t' -v waivers="$waivers" -v work="$work" -v seconds=$((SECONDS - start)) -v parallel="$parallel" -v results="$results" '
    BEGIN { while ((getline line < waivers) > 0) if (split(line, field, "\t") >= 2 && field[2] != "") reason[field[1]] = field[2] }
    FNR == 1 { next }
    $1 ~ /^baseline-/ {
      if ($5 != "passed") { print "mutants: " $4 " fails on the unmodified tree (" $5 "), so no row of it counts"; failed = 1 }
      next
    }
    $5 == "survived" && $1 in reason { $5 = "waived"; waived++; print "mutants: " $1 " survived, waived: " reason[$1] }
    { tally[$5]++ }
    $5 == "proved" { print "mutants: " $1 " survived, proved equivalent by eqy with dv/mutants/proofs/" $1 ".eqy" }
    $5 ~ /^line-(gone|ambiguous)$/ { getline why < (work "/" $1 "/reason"); print "mutants: " $1 " " $5 " (" why "), the table must be updated" }
    $5 !~ /^(killed|waived|proved)$/ { failed = 1 }
    $5 !~ /^(killed|waived|proved|line-gone|line-ambiguous)$/ { print "mutants: " $1 " " $5 " (" $4 ")" }
    END {
      if (waived > 2) { print "mutants: " waived " waivers, at most 2 are allowed"; failed = 1 }
      split("killed proved waived survived line-gone line-ambiguous build-error timeout not-applied proof-failed no-result", order, " ")
      for (i = 1; i in order; i++) if (order[i] in tally) summary = summary ", " tally[order[i]] " " order[i]
      print "mutants: " substr(summary, 3)
      print "mutants: " seconds " s wall time, " parallel " rows at once, results in " results
      print (failed ? "mutants: FAILED" : "mutants: every row killed, proved or waived")
      exit failed
    }' "$results"
}

main "$@"
