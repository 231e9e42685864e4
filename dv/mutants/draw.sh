#!/usr/bin/env bash
# Draw the lines of the deliberate test bugs once, half control and half datapath:
# draw.sh [--append] [--files FILE[,FILE...] | --changed COMMIT FILE[,FILE...] | --lines FILE:LINE[,FILE:LINE...]] [COUNT [SEED]]
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/table.tsv
append=0
since=
files=
lines=
while [ "${1:-}" = --append ] || [ "${1:-}" = --files ] || [ "${1:-}" = --changed ] || [ "${1:-}" = --lines ]; do
  case $1 in
    --append) append=1; shift ;;
    --files)
      [ $# -ge 2 ] || { echo "draw: --files needs a list of files" >&2; exit 1; }
      files=$2
      shift 2 ;;
    --changed)
      [ $# -ge 3 ] || { echo "draw: --changed needs a commit and a list of files" >&2; exit 1; }
      since=$2 files=$3
      shift 3 ;;
    --lines)
      [ $# -ge 2 ] || { echo "draw: --lines needs a list of FILE:LINE" >&2; exit 1; }
      lines=$2
      shift 2 ;;
  esac
done
[ -z "$lines" ] || [ -z "$files" ] || { echo "draw: --lines takes no --files or --changed" >&2; exit 1; }
count=${1:-30}
seed=${2:-keelung}

# Unit sources and the test that owns each
units="rtl/array/kuf_tile.v:test-tile rtl/array/kuf_tile_select.v:test-tile rtl/array/kuf_tile_update.v:test-tile
  rtl/ingest/kuf_ingest.v:test-ingest rtl/ingest/kuf_syndrome_buffer.v:test-ingest rtl/csr/kuf_csr.v:test-csr
  rtl/wm/kuf_wm_streams.v:test-wm rtl/wm/kuf_wm_sequencer.v:test-wm rtl/wm/kuf_wm_loader.v:test-wm
  rtl/wm/kuf_wm_tokens.v:test-wm rtl/peel/kuf_peel.v:test-peel rtl/peel/kuf_peel_reverse.v:test-peel
  rtl/peel/kuf_peel_neighbour.v:test-peel rtl/commit/kuf_commit.v:test-commit rtl/commit/kuf_output.v:test-commit
  rtl/array/kuf_tile_decode.v:test-array"

# With --files, only the listed unit sources are candidates. With --changed,
# only their working-tree lines that differ from COMMIT are (the new side of
# every hunk of git diff -U0), and with --lines only the lines listed.
keep=
if [ -n "$lines" ]; then
  keep=$(tr ',' '\n' <<< "$lines" | awk -F: '$2 !~ /^[0-9]+$/ { exit 1 } { printf "%s\t%d\n", $1, $2 }') ||
    { echo "draw: --lines takes FILE:LINE pairs" >&2; exit 1; }
  files=$(cut -f1 <<< "$keep" | sort -u | paste -sd,)
fi
for file in ${files//,/ }; do
  [ -f "$file" ] || { echo "draw: no file $file" >&2; exit 1; }
  [[ " ${units//$'\n'/ } " == *" $file:"* ]] || { echo "draw: $file is not a unit source" >&2; exit 1; }
done
if [ -n "$since" ]; then
  git rev-parse -q --verify "$since^{commit}" > /dev/null || { echo "draw: no commit $since" >&2; exit 1; }
  keep=$(for file in ${files//,/ }; do
    git diff -U0 "$since" -- "$file" | awk -v file="$file" '
      /^@@ / {
        split($3, range, ",")
        first = substr(range[1], 2)
        lines = (2 in range) ? range[2] : 1
        for (line = first; line < first + lines; line++) printf "%s\t%d\n", file, line
      }'
  done)
fi

# Statements with an operator, and plain copies, classed by the names they use
candidates() {
  for unit in $units; do
    [ -f "${unit%:*}" ] || continue
    [ -z "$files" ] || [[ ",$files," == *",${unit%:*},"* ]] || continue
    awk -v test="${unit#*:}" '
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(input|output|wire|reg|integer|genvar|localparam|parameter|module|endmodule|for|`)/ { next }
      /(==|!=|&&|\|\||<=|>=|[+~&|^-]|1.b[01])/ ||
      /^[[:space:]]*(assign[[:space:]]+)?[A-Za-z_][A-Za-z0-9_]*[[:space:]]*=[[:space:]]*[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*;/ {
        kind = /(valid|ready|state|busy|done|start|_en|req|ack|phase|count|pending|full|empty|turn|take|issue|last)/ ? "control" : "data"
        printf "%s\t%d\t%s\t%s\n", FILENAME, FNR, test, kind
      }' "${unit%:*}"
  done | if [ -n "$since$lines" ]; then
    awk -F'\t' 'NR == FNR { keep[$1 "\t" $2]; next } ($1 "\t" $2) in keep' <(printf "%s\n" "$keep") -
  else
    cat
  fi
}
random() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null; }

# New IDs follow the highest one ever given, retired rows included, and no line is drawn twice
if [ "$append" = 1 ]; then
  id=$(tail -q -n +2 "$table" dv/mutants/retired.tsv | cut -f1 | tr -dc '0-9\n' | sed 's/^0*//' | sort -n | tail -n 1)
else
  printf "id\tfile\tline\tkind\ttest\told\tnew\n" > "$table"
fi
id=${id:-0}
used=$(tail -q -n +2 "$table" dv/mutants/retired.tsv | cut -f2,3)
for kind in control data; do
  [ "$kind" = control ] && want=$((count / 2)) || want=$((count - count / 2))

  # The first operator of the list found right of the assignment is changed
  # once. Where there is none, a plain copy into a one-bit name is inverted.
  rows=$(candidates | awk -F'\t' -v kind="$kind" '$4 == kind' | shuf --random-source=<(random) |
    awk -F'\t' -v want="$want" -v id="$id" -v used="$used" '
      function one_bit(file, name,  line, count, names, n) {
        if (!(file in read)) {
          read[file]
          while ((getline line < file) > 0) {
            if (line !~ /^[[:space:]]*(input|output|wire|reg)[[:space:]]/ || line ~ /\[/) continue
            sub(/\/\/.*/, "", line)
            sub(/=.*/, "", line)
            sub(/^[[:space:]]*((input|output|wire|reg)[[:space:]]+)+/, "", line)
            count = split(line, names, /[[:space:],;]+/)
            for (n = 1; n <= count; n++) if (names[n] != "") bit[file, names[n]]
          }
          close(file)
        }
        return (file, name) in bit
      }
      BEGIN {
        split("== != && || <= >= _+_1 _-_1 1'\''b1 1'\''b0 _&_ _|_ _^_ ~", olds, " ")
        split("!= == || && < > _-_1 _+_1 1'\''b0 1'\''b1 _|_ _&_ _&_ _", news, " ")
        split(used, lines, "\n")
        for (n in lines) taken[lines[n]]
      }
      got == want || ($1 "\t" $2) in taken { next }
      {
        for (number = 0; number < $2 && (getline text < $1) > 0; number++) { }
        close($1)
        lhs = ""
        if (match(text, /^[[:space:]]*[A-Za-z_][A-Za-z0-9_\\.]*(\[[^]]*\])*[[:space:]]*(<=|=)[[:space:]]*/) ||
            match(text, /^[[:space:]]*assign[[:space:]]+[^=]*=[[:space:]]*/))
          lhs = substr(text, 1, RLENGTH)
        rhs = substr(text, length(lhs) + 1)
        mutated = ""
        for (i = 1; i in olds; i++) {
          old = olds[i]
          new = news[i]
          gsub(/_/, " ", old)
          gsub(/_/, " ", new)
          if (new == " ") new = ""
          if (at = index(rhs, old)) {
            mutated = lhs substr(rhs, 1, at - 1) new substr(rhs, at + length(old))
            break
          }
        }
        target = lhs
        sub(/^[[:space:]]*(assign[[:space:]]+)?/, "", target)
        sub(/[[:space:]]*<?=[[:space:]]*$/, "", target)
        if (mutated == "" && rhs ~ /^[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*;[[:space:]]*$/ &&
            target ~ /^[A-Za-z_][A-Za-z0-9_]*$/ && one_bit($1, target))
          mutated = lhs "!" rhs
        if (mutated != "") {
          sub(/^[[:space:]]*/, "", text)
          sub(/^[[:space:]]*/, "", mutated)
          printf "M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n", ++id, $1, $2, $4, $3, text, mutated
          got++
        }
      }')
  [ -z "$rows" ] || { echo "$rows" >> "$table"; id=$((id + $(wc -l <<< "$rows"))); }
  got=$(grep -c . <<< "$rows" || true)
  [ "$got" = "$want" ] || echo "draw: only $got of $want $kind rows found"
done
echo "drew $id mutants into $table"
