#!/usr/bin/env bash
# Sequential equivalence of a mutated tree against the unmodified one, with eqy
#
# Usage: dv/mutants/equiv.sh CONFIG GOLD_ROOT GATE_ROOT WORKDIR [EXPECT]
# CONFIG reads its sources under gold/ and gate/, which are linked here to the
# two trees. EXPECT is PASS (the default) or FAIL, the status the run must end
# with. Environment: JOBS (partitions at once).
set -euo pipefail
config=$(realpath "${1:?usage: equiv.sh CONFIG GOLD_ROOT GATE_ROOT WORKDIR [EXPECT]}")
gold=$(realpath "${2:?missing GOLD_ROOT}")
gate=$(realpath "${3:?missing GATE_ROOT}")
work=${4:?missing WORKDIR}
expect=${5:-PASS}
jobs=${JOBS:-2}

command -v eqy > /dev/null || { echo "equiv: eqy is not on the path"; exit 1; }

rm -rf "$work"
mkdir -p "$work"
ln -s "$gold" "$work/gold"
ln -s "$gate" "$work/gate"
if diff -rq "$gold/rtl" "$gate/rtl" > /dev/null; then
  echo "equiv: the two trees hold the same RTL, so there is nothing to prove"
  exit 1
fi

# ABC stalls when TMPDIR is long
status=0
(cd "$work" && TMPDIR=/tmp eqy -f -j "$jobs" -d eqy "$config") > "$work/eqy.log" 2>&1 || status=$?
result=none
for name in PASS FAIL UNKNOWN ERROR TIMEOUT; do
  [ -e "$work/eqy/$name" ] && result=$name
done
grep -E "Proved|Could not prove|DONE" "$work/eqy.log" | sed 's/^EQY [0-9:]* \[eqy\] //' || true
if [ ! -f "$work/eqy/summary_targets.list" ]; then
  echo "equiv: eqy stopped before it ran the partitions, see $work/eqy.log"
  exit 1
fi

# A port left out of the match list would be left out of the proof
top_ports=$(awk '$2 != "." && / P=[IO]/ {print $1, $2}' "$work/eqy/gold.ids" | sort -u)
matched=$(awk '!/^#/ {print $1, $2}' "$work/eqy/matched.ids" | sort -u)
missing=$(comm -23 <(echo "$top_ports") <(echo "$matched"))
if [ -n "$missing" ]; then
  echo "equiv: ports not matched, so not compared:" $missing
  exit 1
fi
if grep -q "Cannot find" "$work/eqy.log"; then
  echo "equiv: a name in $(basename "$config") is gone from the RTL"
  grep "Cannot find" "$work/eqy.log"
  exit 1
fi

# Last status of every partition. FAIL needs a counterexample in some
# partition, since a partition the strategies leave open also ends eqy as FAIL.
partitions=0
passed=0
failed=0
while read -r target; do
  partitions=$((partitions + 1))
  case $(cat "$work/eqy/$target" 2> /dev/null) in
    PASS*) passed=$((passed + 1)) ;;
    FAIL*) failed=$((failed + 1)) ;;
  esac
done < "$work/eqy/summary_targets.list"
echo "equiv: $partitions partitions, $passed proved, $failed with a counterexample, eqy status $result"
if [ "$partitions" = 0 ]; then
  echo "equiv: no partition was checked"
  exit 1
fi
case $expect in
  PASS) [ "$status" = 0 ] && [ "$result" = PASS ] && [ "$passed" = "$partitions" ] && exit 0 ;;
  FAIL) [ "$result" = FAIL ] && [ "$failed" -gt 0 ] && exit 0 ;;
esac
echo "equiv: expected $expect, see $work/eqy.log"
exit 1
