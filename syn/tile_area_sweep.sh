#!/usr/bin/env bash
# Tile cell count at every array position; roles are constants, so each position maps on its own
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/tile_area_sweep}
jobs=${JOBS:-4}
mkdir -p "$out"
"$root/syn/tile_area.sh" --libs-only "$out"
export TILE_LIB_DIR=$out/lib
for row in $(seq 0 17); do
  for slot in $(seq 0 7); do
    echo "$row $slot"
  done
done | xargs -P "$jobs" -n 2 sh -c '
  TILE_ROW=$0 TILE_SLOT=$1 ASAP7_LIB=${ASAP7_LIB:-/opt/orfs/flow/platforms/asap7/lib/NLDM} \
    "'"$root"'/syn/tile_area.sh" "'"$out"'/p_$0_$1" 2>&1 | grep "^tile-area: row"' > "$out/sweep.txt"
count=$(wc -l < "$out/sweep.txt")
[ "$count" -eq 144 ] || { echo "tile-area-sweep: only $count of 144 positions measured"; exit 1; }
awk '{ n = $(NF - 5); if (n > 1500) over++; if (max == "" || n > max) { max = n; at = $3 " slot " $5; sub(":", "", at) } }
     END { printf "tile-area-sweep: 144 positions, worst %d at row %s, %d above 1500\n", max, at, over }' \
  "$out/sweep.txt"
