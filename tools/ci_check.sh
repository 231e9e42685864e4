#!/usr/bin/env bash
# Tools that CI calls, the synthesis tool among them, each found on the path
set -uo pipefail

missing=0
for tool in verilator slang yosys sby eqy gatesyn; do
  if ! command -v "$tool" >/dev/null; then
    echo "CI: required tool '$tool' is not installed" >&2
    missing=1
  fi
done
exit "$missing"
