#!/usr/bin/env bash
# Sign-off figures of one layout run from the flow's reports: check_layout.sh WORK_DIR BUILD_NAME
#
# Exits 1 when a report, a figure or a corner is missing or a line is not
# understood, and 2 when a figure misses: negative setup or hold slack at a
# corner, a router DRC violation or an unrouted net.
set -euo pipefail
[ $# = 2 ] || { echo "usage: check_layout.sh WORK_DIR BUILD_NAME" >&2; exit 1; }
name=$2
logs=$1/logs/asap7/$name/base
reports=$1/reports/asap7/$name/base
fail() { echo "layout-$name: $*" >&2; exit 1; }
command -v jq > /dev/null || fail "jq not found"
for result in 6_final.odb 6_final.v 6_final.gds; do
  [ -s "$1/results/asap7/$name/base/$result" ] || fail "$result missing or empty"
done

# A number of the flow's metrics, and the worst slack of a report_checks -format end report
metric() {
  [ -f "$logs/$1" ] || fail "$1 missing"
  jq -e --arg key "$2" '.[$key] | numbers' "$logs/$1" 2> /dev/null || fail "$1 has no figure $2"
}
worst_slack() {
  [ -f "$reports/$1" ] || fail "$1 missing"
  awk -v report="layout-$name: $1" -v number='-?[0-9]+(\\.[0-9]+)?' '
    $0 ~ "^[^[:space:]]+( \\([^)]*\\))?[[:space:]]+" number "[[:space:]]+" number "[[:space:]]+" number " \\((MET|VIOLATED)\\)$" {
      if (!paths++ || $(NF - 1) + 0 < worst) worst = $(NF - 1) + 0
      next
    }
    /^$/ || /^(max_delay\/setup|min_delay\/hold) group [^[:space:]]+$/ || /^[[:space:]]+Required[[:space:]]+Actual$/ { next }
    /^Endpoint[[:space:]]+Delay[[:space:]]+Delay[[:space:]]+Slack$/ || /^-+$/ || /^\[WARNING [A-Z]+-[0-9]+\] / { next }
    { print report ":" NR " not understood: " $0 > "/dev/stderr"; exit 1 }
    END { if (!paths) { print report " holds no path" > "/dev/stderr"; exit 1 } printf "%g\n", worst }' "$reports/$1"
}

figures="std_cells $(metric 6_report.json finish__design__instance__count__stdcell)"
figures+=$'\n'"macros $(metric 6_report.json finish__design__instance__count__macros)"
figures+=$'\n'"cell_area_um2 $(metric 6_report.json finish__design__instance__area)"
figures+=$'\n'"die_area_um2 $(metric 6_report.json finish__design__die__area)"
figures+=$'\n'"router_drc $(metric 5_2_route.json detailedroute__route__drc_errors)"
for corner in WC BC; do
  for check in setup hold; do
    figures+=$'\n'"${corner}_${check}_ws_ps $(worst_slack "6_signoff_${corner}_${check}.rpt")"
  done
done
[ -f "$reports/6_signoff_nets.rpt" ] || fail "6_signoff_nets.rpt missing"
nets=$(awk -v report="layout-$name: 6_signoff_nets.rpt" '!/^(signal_nets|unrouted_nets) [0-9]+$/ {
  print report ":" NR " not understood: " $0 > "/dev/stderr"; exit 1 } 1' "$reports/6_signoff_nets.rpt")
for key in signal_nets unrouted_nets; do
  grep -q "^$key " <<< "$nets" || fail "6_signoff_nets.rpt has no $key"
done
! grep -qx "signal_nets 0" <<< "$nets" || fail "6_signoff_nets.rpt counts no signal net"
echo "$figures"$'\n'"$nets"

# Misses
awk -v name="layout-$name" '$1 ~ /_ws_ps$/ && $2 < 0 { split($1, part, "_"); print name ": negative " part[2] " slack at " part[1]; miss = 1 }
  $1 ~ /^(router_drc|unrouted_nets)$/ && $2 != 0 { print name ": " ($1 == "router_drc" ? "router DRC violations" : "unrouted nets"); miss = 1 }
  END { exit 2 * miss }' <<< "$figures"$'\n'"$nets" >&2
