#!/usr/bin/env bash
# Summary of one synthesis run; fails on a missing or unparsed report and on a missed clock
set -euo pipefail
out=$1
name=$2
netlist=$3
fail() { echo "synth-$name: $*" >&2; exit 1; }

for report in results.txt paths.txt endpoints.txt estimate.txt self_check.txt synth.log; do
  [ -s "$out/$report" ] || fail "report $report missing or empty"
done
[ -s "$netlist" ] || fail "netlist $netlist missing or empty"
grep -q '^module ' "$netlist" || fail "netlist holds no module"
read -r cells registers area raw_slack raw_tns < <(awk '
  { key = NF == 2 ? $1 : NF == 3 ? $1 " " $2 : NF == 4 ? $1 " " $2 " " $3 : "" }
  key ~ /^(cells|registers|area|worst slack|total negative slack)$/ { value[key] = $NF; seen[key]++ }
  END {
    for (i = split("cells,registers,area,worst slack,total negative slack", keys, ","); i; i--)
      if (seen[keys[i]] != 1 || value[keys[i]] !~ /^-?[0-9]+(\.[0-9]+)?$/) exit 1
    print value["cells"], value["registers"], value["area"], value["worst slack"], value["total negative slack"]
  }' "$out/results.txt") || fail "results.txt not understood (cells, registers, area, worst and total negative slack)"

# Layout estimate: the slack the tool signs off, with high-fanout nets buffered
estimate_line=$(grep -F '[FLOW-040]' "$out/synth.log" | tail -n 1) || fail "no result line in the log"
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

cat > "$out/summary.txt" <<SUMMARY
build $name
cells $cells
registers $registers
area_um2 $area
estimate_slack_ps $estimate_slack
ideal_clock_worst_slack_ps $raw_slack
ideal_clock_tns_ps $raw_tns
self_check $self_check
estimate_worst_path ${estimate_path#Path from }
ideal_clock_worst_endpoint ${raw_path#Endpoint }
ideal_clock_worst_start ${raw_start#Startpoint }
SUMMARY
sed "s/^/synth-$name: /" "$out/summary.txt"
if awk -v slack="$estimate_slack" 'BEGIN { exit !(slack < 0) }'; then
  echo "synth-$name: clock missed by the layout estimate" >&2
  exit 2
fi
