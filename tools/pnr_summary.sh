#!/usr/bin/env bash
# Sign-off figures of one layout run; fails on a missing figure, an open,
# a router DRC violation or negative setup or hold slack over both corners
set -euo pipefail
out=$1
name=$2
top=$3
base_logs=$out/logs/asap7/$name/base
base_results=$out/results/asap7/$name/base
root=$(cd "$(dirname "$0")/.." && pwd)

fail() {
  echo "pnr-$name: $*" >&2
  exit 1
}

for file in "$base_logs/6_report.json" "$base_logs/5_2_route.json" "$base_results/6_final.odb" \
  "$base_results/6_final.v" "$base_results/6_final.gds"; do
  [ -s "$file" ] || fail "$(basename "$file") missing or empty"
done

metric() {
  python3 - "$1" "$2" <<'PY'
import json, sys
with open(sys.argv[1]) as handle:
    data = json.load(handle)
value = data.get(sys.argv[2])
if not isinstance(value, (int, float)):
    sys.exit(1)
print(value)
PY
}
setup_ws=$(metric "$base_logs/6_report.json" finish__timing__setup__ws) || fail "no setup slack in 6_report.json"
hold_ws=$(metric "$base_logs/6_report.json" finish__timing__hold__ws) || fail "no hold slack in 6_report.json"
setup_tns=$(metric "$base_logs/6_report.json" finish__timing__setup__tns) || fail "no setup TNS in 6_report.json"
hold_tns=$(metric "$base_logs/6_report.json" finish__timing__hold__tns) || fail "no hold TNS in 6_report.json"
drc=$(metric "$base_logs/5_2_route.json" detailedroute__route__drc_errors) || fail "no DRC count in 5_2_route.json"
area=$(metric "$base_logs/6_report.json" finish__design__instance__area) || fail "no cell area in 6_report.json"
die=$(metric "$base_logs/6_report.json" finish__design__die__area) || fail "no die area in 6_report.json"
cells=$(metric "$base_logs/6_report.json" finish__design__instance__count__stdcell) || fail "no cell count in 6_report.json"
grep -q '^Corner: WC' "$out/reports/asap7/$name/base/6_finish.rpt" || fail "slow corner not timed"
grep -q '^Corner: BC' "$out/reports/asap7/$name/base/6_finish.rpt" || fail "fast corner not timed"

wiring_log=$out/wiring.log
KUF_ODB=$base_results/6_final.odb "${LAYPNR:-laypnr}" -exit "$root/tools/pnr_wiring.tcl" > "$wiring_log" 2>&1 ||
  fail "wiring check did not run, see $wiring_log"
wiring=$(awk '$1 == "wiring_faults" { print $2 }' "$wiring_log")
[[ $wiring =~ ^[0-9]+$ ]] || fail "wiring check not understood, see $wiring_log"

{
  echo "build $name"
  echo "top $top"
  echo "std_cells $cells"
  echo "cell_area_um2 $area"
  echo "die_area_um2 $die"
  echo "setup_ws_ps $setup_ws"
  echo "setup_tns_ps $setup_tns"
  echo "hold_ws_ps $hold_ws"
  echo "hold_tns_ps $hold_tns"
  echo "router_drc $drc"
  echo "wiring_faults $wiring"
} > "$out/summary.txt"
sed "s/^/pnr-$name: /" "$out/summary.txt"

status=0
awk -v s="$setup_ws" 'BEGIN { exit !(s < 0) }' && { echo "pnr-$name: setup slack negative" >&2; status=2; }
awk -v s="$hold_ws" 'BEGIN { exit !(s < 0) }' && { echo "pnr-$name: hold slack negative" >&2; status=2; }
[ "$drc" = 0 ] || { echo "pnr-$name: router DRC violations" >&2; status=2; }
[ "$wiring" = 0 ] || { echo "pnr-$name: wiring faults" >&2; status=2; }
exit $status
