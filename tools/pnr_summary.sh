#!/usr/bin/env bash
# Sign-off figures of one layout run: the flow's reports by syn/pnr/check_layout.sh,
# then the router's own wiring check for opens on the final layout
set -euo pipefail
out=$1
name=$2
top=$3
root=$(cd "$(dirname "$0")/.." && pwd)
fail() { echo "pnr-$name: $*" >&2; exit 1; }

status=0
"$root/syn/pnr/check_layout.sh" "$out" "$name" > "$out/figures.txt" || status=$?
[ "$status" -le 2 ] || fail "layout check ended with $status"
[ "$status" -ne 1 ] || fail "layout reports incomplete"

KUF_ODB=$out/results/asap7/$name/base/6_final.odb "${LAYPNR:-laypnr}" -exit "$root/tools/pnr_wiring.tcl" \
  > "$out/wiring.log" 2>&1 || fail "wiring check did not run, see $out/wiring.log"
wiring=$(awk '$1 == "wiring_faults" { print $2 }' "$out/wiring.log")
[[ $wiring =~ ^[0-9]+$ ]] || fail "wiring check not understood, see $out/wiring.log"

printf "build %s\ntop %s\n%s\nwiring_faults %s\n" "$name" "$top" "$(cat "$out/figures.txt")" "$wiring" > "$out/summary.txt"
sed "s/^/pnr-$name: /" "$out/summary.txt"
[ "$wiring" = 0 ] || { echo "pnr-$name: wiring faults" >&2; status=2; }
exit "$status"
