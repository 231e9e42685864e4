#!/usr/bin/env bash
# Routed netlist against the RTL: the synthesis tool writes the reference, the
# equivalence checker proves it, guided by the stages of that synthesis
#
# equiv.sh WORK TOP NETLIST STAGES FILELIST [-G name=value | -D name ...]
# Liberty files come from $EQUIV_LIBS, the wall budget from $EQUIV_WALL_S and the
# thread count from $EQUIV_THREADS. Only exit 0 of the checker passes.
set -euo pipefail
work=$1
top=$2
netlist=$3
stages=$4
file_list=$5
shift 5
root=$(cd "$(dirname "$0")/.." && pwd)
fail() { echo "equiv-$top: $*" >&2; exit 1; }
command -v "${GATESYN:=gatesyn}" > /dev/null || fail "synthesis tool not found"
command -v "${EQCHECK:=eqcheck}" > /dev/null || fail "equivalence checker not found"
[ -s "$netlist" ] || fail "netlist $netlist missing"
[ -d "$stages" ] || fail "synthesis stages $stages missing"
[ -n "${EQUIV_LIBS:-}" ] || fail "EQUIV_LIBS not set"

# The checker refuses links and inputs in its own folder, so inputs go one below
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
(cd "$root" && "$GATESYN" ref --top "$top" $(printf -- "--lib %s " $EQUIV_LIBS) "$@" -I rtl/include \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" -f "$file_list") > "$work/ref.log" 2>&1 ||
  fail "reference not written, see $work/ref.log"
# An x of the reference is a value the language leaves open (a case default,
# a read past the end of a memory). The netlist has to agree whatever it
# holds, so an x that reaches a compared point can leave the check without an
# answer. The findings of these kinds are printed to help find it.
grep -E '^(x|z|undriven|full_case|parallel_case) |^warning .*can pass the end' "$work/in/findings.txt" |
  sed "s/^warning //; s/^/equiv-$top: reference finding: /" || true
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(printf "'%s', " $EQUIV_LIBS | sed 's/, $//')]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: ${EQUIV_WALL_S:-1200}
threads: ${EQUIV_THREADS:-1}
JOB

status=0
(cd "$work" && "$EQCHECK" --config job.yaml > check.log 2>&1) || status=$?
verdict=$(grep -m 1 'Verdict:' "$work/check.log" | sed 's/.*Verdict: //') || true
echo "equiv-$top: ${verdict:-no verdict}"
case $status in
  0) ;;
  1) fail "not equivalent, see $work/check.log" ;;
  2) fail "no answer, see $work/check.log" ;;
  *) fail "checker ended with $status, see $work/check.log" ;;
esac
