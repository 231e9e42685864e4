#!/usr/bin/env bash
# Run each mutant of the table on a copy of the tree against its test
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/table.tsv
work=${MUTANT_WORK:-$root/build/mutants}
only=${1:-}
mkdir -p "$work"
results=$work/results.tsv
printf "id\tresult\n" > "$results"
survivors=0

tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind test old new; do
  [ -n "$only" ] && [ "$only" != "$id" ] && continue
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 -I{} cp --parents {} "$copy"/ 2>/dev/null
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    printf "%s\tline-gone\n" "$id" >> "$results"
    echo "$id: line $file:$line no longer matches the table"
    continue
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
  python3 - "$copy/$file" "$line" "$indent$new" <<'PY'
import sys
path, line, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split('\n')
lines[line - 1] = text
open(path, 'w').write('\n'.join(lines))
PY
  if ! (cd "$copy" && make -s "$test" > "$copy/test.log" 2>&1); then
    if grep -q -E "%Error|error:" "$copy/test.log" && ! grep -q -E "FAIL|MISMATCH|watchdog|Assertion|mismatch" "$copy/test.log"; then
      printf "%s\tbuild-error\n" "$id" >> "$results"
      echo "$id: does not build"
    else
      printf "%s\tkilled\n" "$id" >> "$results"
      echo "$id: killed by $test"
    fi
  else
    printf "%s\tsurvived\n" "$id" >> "$results"
    echo "$id: SURVIVED $test"
  fi
  rm -rf "$copy/build"
done
cat "$results"
