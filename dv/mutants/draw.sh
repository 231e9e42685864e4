#!/usr/bin/env bash
# Draw mutant lines once: half from control lines, half from datapath lines.
# The rows are deliberate test bugs; run.sh applies each to a copy of the tree.
set -euo pipefail
cd "$(dirname "$0")/../.."

# draw.sh COUNT SEED draws the table anew; draw.sh --append COUNT SEED adds rows
append=0
if [ "${1:-}" = "--append" ]; then
  append=1
  shift
fi
count=${1:-30}
seed=${2:-keelung}
table=dv/mutants/table.tsv

# Unit sources and the test that owns each
units=(
  "rtl/array/kuf_tile.v test-tile"
  "rtl/array/kuf_tile_select.v test-tile"
  "rtl/array/kuf_tile_update.v test-tile"
  "rtl/ingest/kuf_ingest.v test-ingest"
  "rtl/ingest/kuf_syndrome_buffer.v test-ingest"
  "rtl/csr/kuf_csr.v test-csr"
  "rtl/wm/kuf_wm_streams.v test-wm"
  "rtl/wm/kuf_wm_sequencer.v test-wm"
  "rtl/wm/kuf_wm_loader.v test-wm"
  "rtl/wm/kuf_wm_tokens.v test-wm"
  "rtl/peel/kuf_peel.v test-peel"
  "rtl/peel/kuf_peel_reverse.v test-peel"
  "rtl/commit/kuf_commit.v test-commit"
  "rtl/commit/kuf_output.v test-commit"
)

candidates=$(mktemp)
for entry in "${units[@]}"; do
  set -- $entry
  [ -f "$1" ] || continue
  awk -v file="$1" -v test="$2" '
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(input|output|wire|reg|integer|genvar|localparam|parameter|module|endmodule|for|`)/ { next }
    /(==|!=|&&|\|\||<=|>=|[+~&|^-]|1.b[01])/ {
      kind = ($0 ~ /(valid|ready|state|busy|done|start|_en|req|ack|phase|count|pending|full|empty|turn|take|issue|last)/) ? "control" : "data"
      printf "%s\t%d\t%s\t%s\n", file, NR, test, kind
    }' "$1" >> "$candidates"
done

rand() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

# Fixed operator list; the first one found right of the assignment is applied once
olds=('==' '!=' '&&' '||' '<=' '>=' ' + 1' ' - 1' "1'b1" "1'b0" ' & ' ' | ' ' ^ ' '~')
news=('!=' '==' '||' '&&' '<' '>' ' - 1' ' + 1' "1'b0" "1'b1" ' | ' ' & ' ' & ' '')

mutate() {
  local text=$1 lhs rhs i
  if [[ "$text" =~ ^([[:space:]]*[A-Za-z_][A-Za-z0-9_\.]*(\[[^]]*\])*[[:space:]]*(<=|=)[[:space:]]*)(.*)$ ]]; then
    lhs=${BASH_REMATCH[1]}
    rhs=${BASH_REMATCH[4]}
  elif [[ "$text" =~ ^([[:space:]]*assign[[:space:]]+[^=]*=[[:space:]]*)(.*)$ ]]; then
    lhs=${BASH_REMATCH[1]}
    rhs=${BASH_REMATCH[2]}
  else
    lhs=""
    rhs=$text
  fi
  for i in "${!olds[@]}"; do
    if [[ "$rhs" == *"${olds[$i]}"* ]]; then
      printf "%s%s" "$lhs" "${rhs/"${olds[$i]}"/"${news[$i]}"}"
      return 0
    fi
  done
  return 1
}

# New IDs follow the highest one ever given, retired rows included
if [ "$append" = 1 ]; then
  id=$(tail -q -n +2 "$table" dv/mutants/retired.tsv | cut -f1 | tr -dc '0-9\n' | sed 's/^0*//' |
    sort -n | tail -n 1)
  id=${id:-0}
else
  printf "id\tfile\tline\tkind\ttest\told\tnew\n" > "$table"
  id=0
fi
used=$(mktemp)
tail -q -n +2 "$table" dv/mutants/retired.tsv | cut -f2,3 > "$used"
for kind in control data; do
  [ "$kind" = control ] && want=$((count / 2)) || want=$((count - count / 2))
  got=0
  while IFS=$'\t' read -r file line test k; do
    [ "$got" -lt "$want" ] || break
    grep -q -x -F "$(printf '%s\t%s' "$file" "$line")" "$used" && continue
    text=$(sed -n "${line}p" "$file")
    if mutated=$(mutate "$text"); then
      id=$((id + 1))
      got=$((got + 1))
      printf "M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n" "$id" "$file" "$line" "$kind" "$test" \
        "$(echo "$text" | sed 's/^[[:space:]]*//')" "$(echo "$mutated" | sed 's/^[[:space:]]*//')" >> "$table"
    fi
  done < <(grep -P "\t${kind}\$" "$candidates" | shuf --random-source=<(rand))
done
rm -f "$candidates" "$used"
echo "drew $id mutants into $table"
