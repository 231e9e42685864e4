#!/usr/bin/env bash
# Tile cell count against the area target: every mapped cell but the layer-store flops
set -euo pipefail
# tile_area.sh --libs-only OUT only unpacks the libraries into OUT/lib
root=$(cd "$(dirname "$0")/.." && pwd)
libs_only=0
if [ "${1:-}" = "--libs-only" ]; then
  libs_only=1
  shift
fi
out=${1:-$root/build/tile_area}
libsrc=${ASAP7_LIB:-/opt/orfs/flow/platforms/asap7/lib/NLDM}
libdir=${TILE_LIB_DIR:-$out/lib}
limit=1500
store_bits=$((34 * 24))
mkdir -p "$out" "$libdir"
for kind in SIMPLE AO OA INVBUF; do
  for f in "$libsrc"/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib.gz; do
    [ -f "$libdir/$(basename "$f" .gz)" ] || zcat "$f" > "$libdir/$(basename "$f" .gz)"
  done
done
cp -n "$libsrc"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$libdir/"
[ "$libs_only" = 0 ] || exit 0
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -c "$root/syn/tile_area.tcl" -- "$root" "$libdir" "$out" > /dev/null
cells=$(awk '/ cells$/ { n = $1 } END { print n }' "$out/tile_stat.txt")
scope=$(awk '$3 == "$scopeinfo" { n = $1 } END { print n + 0 }' "$out/tile_stat.txt")
[ -n "$cells" ] || { echo "tile-area: no cell count in the statistics" >&2; exit 1; }
logic=$((cells - scope - store_bits))
echo "tile-area: row ${TILE_ROW:-3} slot ${TILE_SLOT:-4}: $cells mapped cells, $scope scope markers, $store_bits store flops excluded, $logic tile logic cells (limit $limit)"
[ "$logic" -le "$limit" ] || { echo "tile-area: over the limit"; exit 2; }
