#!/usr/bin/env bash
# Cell count of the one tile netlist, position pins free, against the area target
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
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
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -c "$root/syn/tile_area.tcl" -- "$root" "$libdir" "$out" > /dev/null
cells=$(awk '/ cells$/ { n = $1 } END { print n }' "$out/tile_stat.txt")
scope=$(awk '$3 == "$scopeinfo" { n = $1 } END { print n + 0 }' "$out/tile_stat.txt")
[ -n "$cells" ] || { echo "tile-area: no cell count in the statistics" >&2; exit 1; }
logic=$((cells - scope - store_bits))
echo "tile-area: $cells mapped cells, $scope scope markers, $store_bits store flops excluded, $logic tile logic cells (limit $limit)"
[ "$logic" -le "$limit" ] && exit 0
echo "tile-area: over the limit of $limit by $((logic - limit)) cells"
exit 2
