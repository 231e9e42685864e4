#!/usr/bin/env bash
# Prove a mutant row equivalent to the unmodified module: prove.sh ID
#
# Both copies are elaborated and optimized by yosys under the same file name,
# and the row counts as equivalent only when the two netlists are identical.
# The partitioned induction of eqy (sat strategy) is not used: it passed a row
# that keeps the AXI write-data slot full, which is a real change.
set -euo pipefail
cd "$(dirname "$0")/../.."
id=${1:?usage: prove.sh ID}
IFS=$'\t' read -r _ file line _ _ old new < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv) ||
  { echo "prove: no row $id"; exit 1; }
name=$(basename "$file")
work=$PWD/build/mutants/proof/$id
include=$PWD/rtl/include
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp "$file" "$work/gold/$name"
old=$old awk -v line="$line" 'NR == line { sub(/^[[:space:]]+/, ""); same = $0 == ENVIRON["old"]; exit } END { exit !same }' "$file" ||
  { echo "prove: $file:$line no longer holds the row's text"; exit 1; }
new=$new awk -v line="$line" 'NR == line { match($0, /^[[:space:]]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["new"] } 1' \
  "$file" > "$work/gate/$name"
! cmp -s "$work/gold/$name" "$work/gate/$name" || { echo "prove: row $id changes nothing"; exit 1; }

# Same elaboration of both copies
for side in gold gate; do
  (cd "$work/$side" && yosys -q -l yosys.log -p "read_verilog -I$include $name; prep -top ${name%.v}; opt -full; write_rtlil netlist.il")
done
if cmp -s "$work/gold/netlist.il" "$work/gate/netlist.il"; then
  echo "prove: $id elaborates to the same netlist as the unmodified ${name%.v}"
else
  echo "prove: $id NOT proved equivalent, the netlists in $work differ"
  exit 1
fi
