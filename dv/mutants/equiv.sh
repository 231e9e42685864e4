#!/usr/bin/env bash
# Sequential equivalence of a mutated tree against the unmodified one with eqy: equiv.sh CONFIG GOLD_ROOT GATE_ROOT WORKDIR [PASS|FAIL]
#
# CONFIG reads its sources under gold/ and gate/, which are linked here to the
# two trees, and the run must end with the status given (PASS by default).
# JOBS sets the partitions at once.
set -euo pipefail
usage="usage: equiv.sh CONFIG GOLD_ROOT GATE_ROOT WORKDIR [PASS|FAIL]"
config=$(realpath "${1:?$usage}")
gold=$(realpath "${2:?$usage}")
gate=$(realpath "${3:?$usage}")
work=${4:?$usage}
expect=${5:-PASS}
fail() { echo "equiv: $*"; exit 1; }
command -v eqy > /dev/null || fail "eqy is not on the path"

rm -rf "$work"
mkdir -p "$work"
ln -s "$gold" "$work/gold"
ln -s "$gate" "$work/gate"
! diff -rq "$gold/rtl" "$gate/rtl" > /dev/null || fail "the two trees hold the same RTL, so there is nothing to prove"

# ABC stalls when TMPDIR is long
status=0
(cd "$work" && TMPDIR=/tmp eqy -f -j "${JOBS:-2}" -d eqy "$config") > "$work/eqy.log" 2>&1 || status=$?
result=none
for name in PASS FAIL UNKNOWN ERROR TIMEOUT; do
  [ ! -e "$work/eqy/$name" ] || result=$name
done
grep -E "Proved|Could not prove|DONE" "$work/eqy.log" | sed 's/^EQY [0-9:]* \[eqy\] //' || true
[ -f "$work/eqy/summary_targets.list" ] || fail "eqy stopped before it ran the partitions, see $work/eqy.log"

# A port left out of the match list would be left out of the proof
ports=$(awk '$2 != "." && / P=[IO]/ { print $1, $2 }' "$work/eqy/gold.ids" | sort -u)
matched=$(awk '!/^#/ { print $1, $2 }' "$work/eqy/matched.ids" | sort -u)
missing=$(comm -23 <(echo "$ports") <(echo "$matched"))
[ -z "$missing" ] || fail "ports not matched, so not compared:" $missing
! grep "Cannot find" "$work/eqy.log" || fail "a name in $(basename "$config") is gone from the RTL"

# Last status of every partition. FAIL needs a counterexample in some
# partition, since a partition the strategies leave open also ends eqy as FAIL.
read -r partitions passed failed < <(cd "$work/eqy" && while read -r target; do head -n 1 "$target" 2> /dev/null || echo; done < summary_targets.list |
  awk '{ n++ } /^PASS/ { p++ } /^FAIL/ { f++ } END { print n + 0, p + 0, f + 0 }')
echo "equiv: $partitions partitions, $passed proved, $failed with a counterexample, eqy status $result"
[ "$partitions" != 0 ] || fail "no partition was checked"
case $expect in
  PASS) [ "$status" = 0 ] && [ "$result" = PASS ] && [ "$passed" = "$partitions" ] && exit 0 ;;
  FAIL) [ "$result" = FAIL ] && [ "$failed" -gt 0 ] && exit 0 ;;
esac
fail "expected $expect, see $work/eqy.log"
