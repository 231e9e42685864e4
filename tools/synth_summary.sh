#!/usr/bin/env bash
# Summary of one synthesis run; fails on a missing or unparsed report and on a missed clock
set -euo pipefail
out=$1
name=$2
netlist=$3
log=$out/synth.log

fail() {
  echo "synth-$name: $*" >&2
  exit 1
}

for report in results.txt paths.txt endpoints.txt estimate.txt self_check.txt; do
  [ -s "$out/$report" ] || fail "report $report missing or empty"
done
[ -s "$log" ] || fail "log missing"
[ -s "$netlist" ] || fail "netlist $netlist missing or empty"
grep -q '^module ' "$netlist" || fail "netlist holds no module"

cells=$(awk '$1 == "cells" && NF == 2 { print $2 }' "$out/results.txt")
registers=$(awk '$1 == "registers" && NF == 2 { print $2 }' "$out/results.txt")
area=$(awk '$1 == "area" && NF == 2 { print $2 }' "$out/results.txt")
raw_slack=$(awk '$1 == "worst" && $2 == "slack" && NF == 3 { print $3 }' "$out/results.txt")
raw_tns=$(awk '$1 == "total" && $2 == "negative" && $3 == "slack" && NF == 4 { print $4 }' "$out/results.txt")
number='^-?[0-9]+(\.[0-9]+)?$'
for value in "$cells" "$registers" "$area" "$raw_slack" "$raw_tns"; do
  [[ $value =~ $number ]] || fail "results.txt not understood (cells, registers, area, worst and total negative slack)"
done

# Layout estimate: the slack the tool signs off, with high-fanout nets buffered
estimate_line=$(grep -F '[FLOW-040]' "$log" | tail -n 1) || fail "no result line in the log"
if [[ $estimate_line =~ is\ met\ with\ ([0-9.]+)\ ps\ to\ spare ]]; then
  estimate_slack=${BASH_REMATCH[1]}
elif [[ $estimate_line =~ is\ missed\ by\ ([0-9.]+)\ ps ]]; then
  estimate_slack=-${BASH_REMATCH[1]}
else
  fail "result line not understood: $estimate_line"
fi

# Worst path by the estimate, and by ideal-clock timing of the netlist
estimate_path=$(grep -m 1 '^Path from ' "$out/estimate.txt") || fail "estimate.txt holds no path"
raw_path=$(grep -m 1 '^Endpoint ' "$out/paths.txt") || fail "paths.txt holds no path"
raw_start=$(grep -m 1 '^Startpoint ' "$out/paths.txt") || fail "paths.txt names no startpoint"
self_check=$(awk '$1 == "self-check" { print $2; exit }' "$out/self_check.txt")
[ -n "$self_check" ] || fail "self_check.txt not understood"

{
  echo "build $name"
  echo "cells $cells"
  echo "registers $registers"
  echo "area_um2 $area"
  echo "estimate_slack_ps $estimate_slack"
  echo "ideal_clock_worst_slack_ps $raw_slack"
  echo "ideal_clock_tns_ps $raw_tns"
  echo "self_check $self_check"
  echo "estimate_worst_path ${estimate_path#Path from }"
  echo "ideal_clock_worst_endpoint ${raw_path#Endpoint }"
  echo "ideal_clock_worst_start ${raw_start#Startpoint }"
} > "$out/summary.txt"
sed "s/^/synth-$name: /" "$out/summary.txt"

if awk -v s="$estimate_slack" 'BEGIN { exit !(s < 0) }'; then
  echo "synth-$name: clock missed by the layout estimate" >&2
  exit 2
fi
