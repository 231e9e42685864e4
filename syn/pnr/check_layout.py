#!/usr/bin/env python3
"""Sign-off figures of one layout run from the flow's reports.

Exits 1 when a report, a figure or a corner is missing or a line is not
understood, and 2 when a figure misses: negative setup or hold slack at a
corner, a router DRC violation or an unrouted net.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

END_LINE = re.compile(
    r"^(?P<endpoint>\S+)(?: \([^)]*\))?\s+(?P<required>-?\d+(?:\.\d+)?)\s+"
    r"(?P<actual>-?\d+(?:\.\d+)?)\s+(?P<slack>-?\d+(?:\.\d+)?) \((?:MET|VIOLATED)\)$"
)
FRAME_LINES = (
    re.compile(r"^$"),
    re.compile(r"^(max_delay/setup|min_delay/hold) group \S+$"),
    re.compile(r"^\s+Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
    re.compile(r"^\[WARNING [A-Z]+-\d+\] "),
)


class ReportError(Exception):
    pass


def read_metric(path, key):
    if not path.is_file():
        raise ReportError(f"{path.name} missing")
    try:
        data = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path.name} not understood: {error}") from error
    value = data.get(key)
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise ReportError(f"{path.name} has no figure {key}")
    return value


def worst_end_slack(path):
    """Worst slack of a report_checks -format end report."""
    if not path.is_file():
        raise ReportError(f"{path.name} missing")
    slacks = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = END_LINE.match(line)
        if match:
            slacks.append(float(match.group("slack")))
        elif not any(frame.match(line) for frame in FRAME_LINES):
            raise ReportError(f"{path.name}:{number} not understood: {line}")
    if not slacks:
        raise ReportError(f"{path.name} holds no path")
    return min(slacks)


def net_counts(path):
    if not path.is_file():
        raise ReportError(f"{path.name} missing")
    counts = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(signal_nets|unrouted_nets) (\d+)", line)
        if not match:
            raise ReportError(f"{path.name}:{number} not understood: {line}")
        counts[match.group(1)] = int(match.group(2))
    for key in ("signal_nets", "unrouted_nets"):
        if key not in counts:
            raise ReportError(f"{path.name} has no {key}")
    if counts["signal_nets"] == 0:
        raise ReportError(f"{path.name} counts no signal net")
    return counts


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py WORK_DIR BUILD_NAME", file=sys.stderr)
        return 1
    work = Path(sys.argv[1])
    name = sys.argv[2]
    logs = work / "logs" / "asap7" / name / "base"
    reports = work / "reports" / "asap7" / name / "base"
    results = work / "results" / "asap7" / name / "base"

    figures = {}
    try:
        for result in ("6_final.odb", "6_final.v", "6_final.gds"):
            path = results / result
            if not path.is_file() or path.stat().st_size == 0:
                raise ReportError(f"{result} missing or empty")
        final = logs / "6_report.json"
        figures["std_cells"] = read_metric(final, "finish__design__instance__count__stdcell")
        figures["macros"] = read_metric(final, "finish__design__instance__count__macros")
        figures["cell_area_um2"] = read_metric(final, "finish__design__instance__area")
        figures["die_area_um2"] = read_metric(final, "finish__design__die__area")
        figures["router_drc"] = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
        for corner in CORNERS:
            for check in ("setup", "hold"):
                report = reports / f"6_signoff_{corner}_{check}.rpt"
                figures[f"{corner}_{check}_ws_ps"] = worst_end_slack(report)
        figures.update(net_counts(reports / "6_signoff_nets.rpt"))
    except ReportError as error:
        print(f"layout-{name}: {error}", file=sys.stderr)
        return 1

    for key, value in figures.items():
        print(f"{key} {value:g}" if isinstance(value, float) else f"{key} {value}")

    misses = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if figures[f"{corner}_{check}_ws_ps"] < 0:
                misses.append(f"negative {check} slack at {corner}")
    if figures["router_drc"] != 0:
        misses.append("router DRC violations")
    if figures["unrouted_nets"] != 0:
        misses.append("unrouted nets")
    for miss in misses:
        print(f"layout-{name}: {miss}", file=sys.stderr)
    return 2 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
