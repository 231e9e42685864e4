#!/usr/bin/env bash
# Merged line and branch coverage of the shipped RTL and the cover points: check.sh RUNS OUT MIN CASES TEST...
set -euo pipefail
shopt -s nullglob
export LC_ALL=C
cd "$(dirname "$0")/../.."
runs=$1
out=$2
min=$3
cases=$4
shift 4
fail() { echo "FAIL coverage: $*" >&2; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# Every test passed and left run folders, each with its coverage files
for test in "$@"; do
  [ -e "$runs/$test/.passed" ] || fail "$test has no passed runs under $runs/$test"
  compgen -G "$runs/$test/*/" > /dev/null || fail "$test has no run folder under $runs/$test"
  for folder in "$runs/$test"/*/; do
    echo "${folder%/}" >> "$out/folders"
    compgen -G "$folder*.dat" >> "$out/inputs" || fail "${folder%/} holds no coverage file"
  done
done

# The merge skips lines it cannot read, so every input is checked first
xargs -d '\n' awk 'BEGIN { for (i = 1; i < ARGC; i++) empty[ARGV[i]] }
  function bad(message) { print "FAIL coverage: " message; failed = 1; exit 1 }
  FNR == 1 && $0 != "# SystemC::Coverage-3" { bad(FILENAME " does not start with the header") }
  FNR == 2 { delete empty[FILENAME] }
  FNR > 1 && !/^C \047.*\047 [0-9]+$/ { bad(FILENAME ":" FNR " cannot be parsed: " substr($0, 1, 120)) }
  END { if (!failed) for (name in empty) bad(name " holds no coverage points") }' < "$out/inputs" >&2 || exit 1
verilator_coverage --write "$out/merged.dat" $(cat "$out/inputs") > "$out/merge.log" 2>&1 ||
  fail "verilator_coverage failed (exit $?), see $out/merge.log"
verilator_coverage --report summary "$out/merged.dat" > "$out/merged_summary.txt" 2>&1 ||
  fail "verilator_coverage failed (exit $?), see $out/merged_summary.txt"

# Shipped RTL points without their instance, and every cover property, less
# the exclusions. Each exclusion is pinned by its source text, so an edit
# above it cannot move it.
awk -F'\t' -v root="$PWD" -v out="$out" '
  function bad(message) { print "FAIL coverage: " message > "/dev/stderr"; failed = 1; exit 1 }
  function trim(text) { gsub(/^[[:space:]]+|[[:space:]]+$/, "", text); return text }
  FILENAME == ARGV[1] {
    if (/^#/ || !/[^[:space:]]/) next
    where = FILENAME ":" FNR
    if (NF != 5 || $2 !~ /^[0-9]+$/ || trim($5) == "") bad(where " needs file, line, type, source text and a reason")
    if ($3 != "line" && $3 != "branch") bad(where " type must be line or branch")
    for (number = 0; number < $2 && (getline text < $1) > 0; number++) { }
    close($1)
    if (number < $2 || trim(text) != trim($4)) bad(where ": " $1 ":" $2 " no longer reads \"" trim($4) "\"")
    pin = $1 SUBSEP $2 SUBSEP $3
    excluded[pin] = where
    reason[pin] = trim($5)
    order[++exclusions] = pin
    next
  }
  FNR == 1 { if ($0 != "# SystemC::Coverage-3") bad(FILENAME " does not start with the header"); next }
  {
    if (substr($0, 1, 3) != "C \047" || !match($0, /\047 [0-9]+$/)) bad(FILENAME ":" FNR " cannot be parsed: " substr($0, 1, 120))
    count = substr($0, RSTART + 2)
    split("", field)
    items = split(substr($0, 4, RSTART - 4), item, "\001")
    for (i = 2; i <= items; i++) {
      if (!(at = index(item[i], "\002"))) bad("coverage key without a value: " item[i])
      field[substr(item[i], 1, at - 1)] = substr(item[i], at + 1)
    }
    if (!("f" in field && "l" in field && "t" in field && "o" in field)) bad("coverage key without f, l, t or o: " FILENAME ":" FNR)
    path = field["f"]
    type = field["t"]
    if (index(path, root "/") == 1) path = substr(path, length(root) + 2)
    sub(/^\.\//, "", path)
    total[type]++
    hit[type] += count > 0
    if (type != "line" && type != "branch" && type != "user") bad("unexpected coverage type " type " at " path ":" field["l"])
    if (type != "user" && (path !~ /^rtl\// || path ~ /^rtl\/(checkers|formal)\//)) next
    pin = path SUBSEP field["l"] SUBSEP type
    if (pin in excluded) {
      if (!((pin, field["n"], field["o"]) in seen)) points[pin]++
      seen[pin, field["n"], field["o"]]
      hits[pin] += count
      next
    }
    printf "C \047\001f\002%s\001l\002%s\001n\002%s\001t\002%s\001o\002%s\047 %s\n", path, field["l"], field["n"], type, field["o"], count
  }
  END {
    if (failed) exit 1
    for (i = split("line branch user", kind, " "); i; i--) print kind[i], hit[kind[i]] + 0, total[kind[i]] + 0 > (out "/parsed_totals")
    for (i = 1; i <= exclusions; i++) {
      pin = order[i]
      split(pin, part, SUBSEP)
      printf "  %s:%s %s (%d points): %s\n", part[1], part[2], part[3], points[pin], reason[pin] > (out "/exclusions.txt")
      if (!points[pin]) print "exclusion matches no coverage point: " excluded[pin] > (out "/failures")
      if (hits[pin]) print "excluded point was hit " hits[pin] " times: " excluded[pin] " (" reason[pin] ")" > (out "/failures")
    }
  }' dv/coverage/exclusions.tsv "$out/merged.dat" > "$out/rtl_points.dat"

# The tool merges the instances and gives the figures
verilator_coverage --write "$out/rtl.dat" "$out/rtl_points.dat" > "$out/merge.log" 2>&1 ||
  fail "verilator_coverage failed (exit $?), see $out/merge.log"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/rtl.dat" > "$out/annotate.log" 2>&1 ||
  fail "verilator_coverage failed (exit $?), see $out/annotate.log"
figures() {
  awk -v from="$1" '$1 ~ /^(line|branch|user)$/ && $2 == ":" && match($0, /\( *[0-9]+\/ *[0-9]+\)/) {
    split(substr($0, RSTART + 1, RLENGTH - 2), count, "/"); print $1, count[1] + 0, count[2] + 0; found[$1] }
    END { for (kind in found) seen++; if (seen != 3) { print "FAIL coverage: the summary in " from " lacks a line, branch or user figure" > "/dev/stderr"; exit 1 } }' "$1"
}
figures "$out/merged_summary.txt" | sort > "$out/tool_totals"
sort "$out/parsed_totals" | cmp -s - "$out/tool_totals" ||
  fail "points read from the merged file ($(sort "$out/parsed_totals" | tr '\n' ' ')) differ from the tool's ($(tr '\n' ' ' < "$out/tool_totals"))"
figures "$out/annotate.log" > "$out/rtl_totals"

# Cover points: the test plan's table and the case files name them, and the
# harness runs of the merged tests count them
awk -v plan=doc/test_plan.rst '
  function bad(message) { print "FAIL coverage: " message > "/dev/stderr"; failed = 1; exit 1 }
  $0 == "Cover points" { section = 1 }
  section && !table && /^\.\. csv-table::/ { table = 1; next }
  table && /^[^ ]/ { exit }
  table {
    row = $0
    gsub(/^[[:space:]]+|[[:space:]]+$/, "", row)
    if (row == "" || row ~ /^:/) next
    cells = row
    gsub(/"([^"]|"")*"/, "", cells)
    if (split(cells, cell, ",") != 2) bad("cover point row cannot be parsed: " row)
    if (cell[1] == "Cover point") next
    names = split(cell[1], name, " / ")
    for (i = 1; i <= names; i++) {
      gsub(/^[[:space:]]+|[[:space:]]+$/, "", name[i])
      if (name[i] == "dist_N") {
        if (!match(row, /every odd N from [0-9]+ to [0-9]+/)) bad("dist_N row gives no range: " row)
        split(substr(row, RSTART + 17, RLENGTH - 17), span, " to ")
        for (n = span[1]; n <= span[2]; n += 2) print "dist_" n
      } else if (name[i] ~ /^[a-z0-9_]+$/) print name[i]
      else bad("cover point name cannot be parsed: " name[i])
      listed++
    }
  }
  END {
    if (failed) exit 1
    if (!section) bad(plan " has no Cover points section")
    if (!table) bad("the Cover points section of " plan " has no table")
    if (!listed) bad(plan " lists no cover points")
  }' doc/test_plan.rst > "$out/plan_points"
: > "$out/cases"
for case in "$cases"/*.txt; do
  sed 's/#.*//' "$case" | awk '$1 == "cover" { for (i = 2; i <= NF; i++) print $i }'
  basename "$case" .txt >> "$out/cases"
done > "$out/case_points"
sort -u "$out/plan_points" "$out/case_points" > "$out/required"
awk -F'\t' -v cases="$cases" '
  function bad(message) { print "FAIL coverage: " message > "/dev/stderr"; failed = 1; exit 1 }
  FILENAME == ARGV[1] {
    if (/^#/ || !/[^[:space:]]/) next
    if (NF != 2 || $2 !~ /[^[:space:]]/) bad("outside case line without a reason: " $0)
    if ((getline line < (cases "/" $1 ".txt")) < 0) bad("outside case " $1 " has no case file")
    outside[$1]
    next
  }
  FILENAME == ARGV[2] {
    base = $0
    sub(/.*\//, "", base)
    if (sub(/\.[^.]*$/, "", base)) logs[base] = logs[base] " " $0 "/run.log"
    next
  }
  !($0 in logs) { if ($0 in outside) next; bad("case " $0 " has no run among the merged tests") }
  {
    for (i = split(logs[$0], run_log, " "); i; i--) {
      covers = passed = 0
      while ((getline line < run_log[i]) > 0) {
        passed += line ~ /^PASS /
        if (line ~ /^  cover:/) { covers++; cover = line }
      }
      close(run_log[i])
      if (covers != 1 || !passed) bad("case " $0 " did not pass with one cover line, see " run_log[i])
      if (cover !~ /^  cover:( [A-Za-z0-9_]+=[0-9]+)*$/) bad("cover line of " $0 " cannot be parsed: " cover)
      for (j = split(substr(cover, 9), item, " "); j; j--) { split(item[j], pair, "="); counts[pair[1]] += pair[2] }
    }
  }
  END { if (failed) exit 1; for (name in counts) print name, counts[name] }' dv/coverage/outside_cases.tsv "$out/folders" "$out/cases" \
  > "$out/harness_counts"

# Report, then the verdict
awk -v out="$out" -v min="$min" '
  function field(name) { match($0, "\001" name "\002[^\001\047]*"); return substr($0, RSTART + length(name) + 2, RLENGTH - length(name) - 2) }
  FILENAME == ARGV[1] { count[$1] = $2; next }
  FILENAME == ARGV[2] { order[++names] = $1; if (!count[$1]) never[++missing] = "harness " $1; next }
  FILENAME == ARGV[3] {
    if ($1 != "user" && ($3 == 0 || 100 * $2 < min * $3))
      low = low sprintf("%s coverage %.1f%% (%d/%d) is below %d%%\n", $1, $3 ? 100 * $2 / $3 : 0, $2, $3, min)
    next
  }
  FNR == 1 { next }
  {
    path = field("f")
    line = field("l")
    type = field("t")
    comment = field("o")
    if (type == "user") {
      checker[++checkers] = path ":" line " " comment "=" $NF
      if (!$NF) never[++missing] = "checker " path ":" line " " comment
      next
    }
    split(path, part, "/")
    for (i = split("0_total|1_unit " part[2] "|2_" path, group, "|"); i; i--) { hit[group[i], type] += $NF > 0; all[group[i], type]++; row[group[i]] }
    if (!$NF) missed[++misses] = path ":" line " " type " " comment
  }
  END {
    print "Coverage of the shipped RTL (points hit / points)\n"
    printf "%-40s %22s %22s\n", "", "line", "branch"
    for (name in row) {
      printf "%s\t%-40s", name, substr(name, 3) | "sort | cut -f 2-"
      for (i = split("line branch", kind, " "); i; i--)
        cell[i] = sprintf("%6.1f%% (%5d/%5d)", all[name, kind[i]] ? 100 * hit[name, kind[i]] / all[name, kind[i]] : 0, hit[name, kind[i]], all[name, kind[i]])
      printf " %22s %22s\n", cell[1], cell[2] | "sort | cut -f 2-"
    }
    close("sort | cut -f 2-")
    print "\nExclusions"
    while ((getline line < (out "/exclusions.txt")) > 0) listed = listed "\n" line
    print (listed ? substr(listed, 2) : "  none")
    printf "\nCover points: %d harness points required, %d checker cover properties\n", names, checkers
    for (i = 1; i <= names; i++) print "  harness " order[i] "=" count[order[i]] + 0
    for (i = 1; i <= checkers; i++) print "  checker " checker[i]
    print "\nCover points never hit"
    for (i = 1; i <= missing; i++) print "  " never[i]
    if (!missing) print "  none"
    print "\nPoints never hit: " misses + 0
    for (i = 1; i <= misses; i++) print "  " missed[i] | "sort"
    close("sort")
    printf "%s", low >> (out "/failures")
    if (missing) print missing " cover points were never hit" >> (out "/failures")
    if (!checkers) print "the merged run holds no cover property points" >> (out "/failures")
  }' "$out/harness_counts" "$out/required" "$out/rtl_totals" "$out/rtl.dat" > "$out/summary.txt"
awk '/^Points never hit: / { shown = NR; more = $4 - 40 } !shown || NR <= shown + 40
  END { if (more > 0) print "  and " more " more" }' "$out/summary.txt"
echo "full list of points never hit in $out/summary.txt, annotated sources in $out/annotated"
[ ! -s "$out/failures" ] || { sed 's/^/FAIL coverage: /' "$out/failures"; exit 1; }
echo "PASS coverage"
