#!/usr/bin/env bash
# Prove a mutant row equivalent to the unmodified module
#
# Usage: dv/mutants/prove.sh ID
# Both copies are elaborated and optimized by yosys under the same file name,
# and the row counts as equivalent only when the two netlists are identical.
# The partitioned induction of eqy (sat strategy) is not used: it passed a row
# that keeps the AXI write-data slot full, which is a real change.
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
id=${1:?usage: prove.sh ID}
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
[ -n "$row" ] || { echo "prove: no row $id"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new <<< "$row"
top=$(basename "$file" .v)

work=$root/build/mutants/proof/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
name=$(basename "$file")
cp "$file" "$work/gold/$name"
cp "$file" "$work/gate/$name"

current=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
[ "$current" = "$old" ] || { echo "prove: $file:$line no longer holds the row's text"; exit 1; }
indent=$(sed -n "${line}p" "$file" | sed 's/[^[:space:]].*//')
python3 - "$work/gate/$name" "$line" "$indent$new" <<'PY'
import sys
path, line, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split('\n')
lines[line - 1] = text
open(path, 'w').write('\n'.join(lines))
PY
if cmp -s "$work/gold/$name" "$work/gate/$name"; then
  echo "prove: row $id changes nothing"
  exit 1
fi

# Same elaboration of both copies
for side in gold gate; do
  (cd "$work/$side" &&
    yosys -q -l yosys.log -p "read_verilog -I$root/rtl/include $name; prep -top $top; opt -full; write_rtlil netlist.il")
done
if cmp -s "$work/gold/netlist.il" "$work/gate/netlist.il"; then
  echo "prove: $id elaborates to the same netlist as the unmodified $top"
else
  echo "prove: $id NOT proved equivalent, the netlists in $work differ"
  exit 1
fi
