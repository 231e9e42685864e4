#!/usr/bin/env python3
"""Merges the coverage runs and checks the RTL's line and branch figures and the cover points."""

import argparse
import collections
import csv
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch|user)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)\s*$")
HARNESS_COVER = re.compile(r"^  cover:((?: [A-Za-z0-9_]+=\d+)*)$")
SHIPPED_DIRS = ("rtl/",)
UNSHIPPED_DIRS = ("rtl/checkers/", "rtl/formal/")


class CoverageError(Exception):
    pass


def relative(path):
    path = os.path.normpath(path if os.path.isabs(path) else os.path.join(ROOT, path))
    return os.path.relpath(path, ROOT)


def shipped(path):
    return path.startswith(SHIPPED_DIRS) and not path.startswith(UNSHIPPED_DIRS)


def parse_key(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        if "\x02" not in item:
            raise CoverageError("coverage key without a value: %r" % item)
        name, value = item.split("\x02", 1)
        fields[name] = value
    for name in ("f", "l", "t", "o"):
        if name not in fields:
            raise CoverageError("coverage key without %s: %r" % (name, text))
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverageError("%s does not start with %r" % (path, HEADER))
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            raise CoverageError("%s:%d cannot be parsed: %r" % (path, number, line[:120]))
        fields = parse_key(match.group(1))
        points.append((fields, int(match.group(2))))
    if not points:
        raise CoverageError("%s holds no coverage points" % path)
    return points


def check_file(path):
    """The merge skips lines it cannot read, so every input is checked first."""
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverageError("%s does not start with %r" % (path, HEADER))
    if len(lines) < 2:
        raise CoverageError("%s holds no coverage points" % path)
    for number, line in enumerate(lines[1:], start=2):
        if not POINT.match(line):
            raise CoverageError("%s:%d cannot be parsed: %r" % (path, number, line[:120]))


def run_tool(arguments, log):
    result = subprocess.run(arguments, capture_output=True, text=True, check=False)
    with open(log, "w", encoding="utf-8") as out:
        out.write(result.stdout)
        out.write(result.stderr)
    if result.returncode != 0:
        raise CoverageError("%s failed (exit %d), see %s" % (arguments[0], result.returncode, log))
    return result.stdout


def plan_cover_points(plan):
    """Cover point names from the test plan's cover point table."""
    with open(plan, encoding="utf-8") as text:
        lines = text.read().splitlines()
    try:
        start = lines.index("Cover points")
    except ValueError as error:
        raise CoverageError("%s has no Cover points section" % plan) from error
    table = [n for n in range(start, len(lines)) if lines[n].startswith(".. csv-table::")]
    if not table:
        raise CoverageError("the Cover points section of %s has no table" % plan)
    rows = []
    for line in lines[table[0] + 1:]:
        if line and not line.startswith(" "):
            break
        stripped = line.strip()
        if not stripped or stripped.startswith(":"):
            continue
        rows.append(stripped)
    names = []
    for row in csv.reader(rows, skipinitialspace=True):
        if len(row) != 2:
            raise CoverageError("cover point row cannot be parsed: %r" % row)
        if row[0] == "Cover point":
            continue
        for name in row[0].split(" / "):
            name = name.strip()
            if name == "dist_N":
                span = re.search(r"every odd N from (\d+) to (\d+)", row[1])
                if not span:
                    raise CoverageError("dist_N row gives no range: %r" % row[1])
                names += ["dist_%d" % n for n in range(int(span.group(1)), int(span.group(2)) + 1, 2)]
            elif re.fullmatch(r"[a-z0-9_]+", name):
                names.append(name)
            else:
                raise CoverageError("cover point name cannot be parsed: %r" % name)
    if not names:
        raise CoverageError("%s lists no cover points" % plan)
    return names


def case_cover_points(cases):
    names = {}
    for path in sorted(glob.glob(os.path.join(cases, "*.txt"))):
        with open(path, encoding="utf-8") as text:
            for line in text:
                words = line.split("#", 1)[0].split()
                if words and words[0] == "cover":
                    for name in words[1:]:
                        names.setdefault(name, os.path.basename(path))
    return names


def read_outside(path, cases):
    """Case files left out of the merged run, each of which must exist and carry a reason."""
    outside = set()
    with open(path, encoding="utf-8") as text:
        for line in text:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 2 or not fields[1].strip():
                raise CoverageError("outside case line without a reason: %r" % line)
            if not os.path.exists(os.path.join(cases, fields[0] + ".txt")):
                raise CoverageError("outside case %s has no case file" % fields[0])
            outside.add(fields[0])
    return outside


def harness_counts(folders, cases, outside):
    """Cover counts summed over every run of every case file, in any build."""
    counts = collections.Counter()
    for path in sorted(glob.glob(os.path.join(cases, "*.txt"))):
        case = os.path.splitext(os.path.basename(path))[0]
        logs = [os.path.join(d, "run.log") for d in folders
                if os.path.basename(d).rsplit(".", 1)[0] == case and "." in os.path.basename(d)]
        if not logs:
            if case in outside:
                continue
            raise CoverageError("case %s has no run among the merged tests" % case)
        for log in logs:
            with open(log, encoding="utf-8", errors="replace") as text:
                lines = text.read().splitlines()
            cover_lines = [line for line in lines if line.startswith("  cover:")]
            if len(cover_lines) != 1 or not any(line.startswith("PASS ") for line in lines):
                raise CoverageError("case %s did not pass with one cover line, see %s" % (case, log))
            match = HARNESS_COVER.match(cover_lines[0])
            if not match:
                raise CoverageError("cover line of %s cannot be parsed: %r" % (case, cover_lines[0]))
            for item in match.group(1).split():
                name, value = item.split("=")
                counts[name] += int(value)
    return counts


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, start=1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 5 or not fields[4].strip():
                raise CoverageError("%s:%d needs file, line, type, source text and a reason" %
                                    (path, number))
            if fields[2] not in ("line", "branch"):
                raise CoverageError("%s:%d type must be line or branch" % (path, number))
            # The source text pins the entry, so an edit above it cannot move it
            with open(os.path.join(ROOT, fields[0]), encoding="utf-8") as source:
                text = source.read().splitlines()
            line_number = int(fields[1])
            if line_number > len(text) or text[line_number - 1].strip() != fields[3].strip():
                raise CoverageError("%s:%d: %s:%s no longer reads %r" %
                                    (path, number, fields[0], fields[1], fields[3].strip()))
            exclusions.append({"file": fields[0], "line": line_number, "type": fields[2],
                               "reason": fields[4].strip(), "where": "%s:%d" % (path, number),
                               "points": 0})
    return exclusions


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", required=True,
                        help="test targets whose run folders under --runs are merged")
    parser.add_argument("--min-line", type=float, required=True)
    parser.add_argument("--min-branch", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--test-plan", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--outside", required=True,
                        help="case files that no merged test runs, with reasons")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Runs and their files: every listed test must have passed and left runs
    folders = []
    for test in args.tests.split():
        where = os.path.join(args.runs, test)
        if not os.path.exists(os.path.join(where, ".passed")):
            raise CoverageError("%s has no passed runs under %s" % (test, where))
        found = sorted(d for d in glob.glob(os.path.join(where, "*")) if os.path.isdir(d))
        if not found:
            raise CoverageError("%s has no run folder under %s" % (test, where))
        folders += found
    files = []
    for folder in folders:
        found = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if not found:
            raise CoverageError("%s holds no coverage file" % folder)
        for path in found:
            check_file(path)
        files += found

    # Merge, then annotate for reading
    merged = os.path.join(args.out, "merged.dat")
    run_tool(["verilator_coverage", "--write", merged] + files, os.path.join(args.out, "merge.log"))
    summary = run_tool(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                        "--annotate-min", "1", merged], os.path.join(args.out, "annotate.log"))
    tool_totals = {}
    for line in summary.splitlines():
        match = SUMMARY.match(line)
        if match:
            tool_totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch", "user"):
        if kind not in tool_totals:
            raise CoverageError("the annotation summary has no %s figure" % kind)

    # Points of the merged file, checked against the tool's own totals
    points = read_points(merged)
    raw = collections.defaultdict(lambda: [0, 0])
    for fields, count in points:
        raw[fields["t"]][0] += count > 0
        raw[fields["t"]][1] += 1
    for kind in ("line", "branch", "user"):
        if tuple(raw[kind]) != tool_totals[kind]:
            raise CoverageError("%s points %d/%d differ from the tool's %d/%d" %
                                (kind, raw[kind][0], raw[kind][1], *tool_totals[kind]))

    # Shipped RTL points over all instances and builds
    rtl = collections.Counter()
    user = collections.Counter()
    for fields, count in points:
        path = relative(fields["f"])
        key = (path, int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
        if fields["t"] == "user":
            user[key] += count
        elif fields["t"] in ("line", "branch") and shipped(path):
            rtl[key] += count
        elif fields["t"] not in ("line", "branch"):
            raise CoverageError("unexpected coverage type %s at %s:%s" %
                                (fields["t"], path, fields["l"]))

    exclusions = read_exclusions(args.exclusions)
    failures = []
    excluded = set()
    for exclusion in exclusions:
        for key, count in rtl.items():
            if key[0] == exclusion["file"] and key[1] == exclusion["line"] and key[3] == exclusion["type"]:
                exclusion["points"] += 1
                excluded.add(key)
                if count:
                    failures.append("excluded point was hit %d times: %s (%s)" %
                                    (count, exclusion["where"], exclusion["reason"]))
        if not exclusion["points"]:
            failures.append("exclusion matches no coverage point: %s" % exclusion["where"])

    # Figures per file, per unit and in total
    figures = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for key, count in sorted(rtl.items()):
        if key in excluded:
            continue
        path, kind = key[0], key[3]
        unit = path.split("/")[1]
        for name in (path, "unit " + unit, "total"):
            figures[name][kind][0] += count > 0
            figures[name][kind][1] += 1
        if not count:
            missed.append("%s:%d %s %s" % (path, key[1], kind, key[4]))
    if "total" not in figures:
        raise CoverageError("no shipped RTL coverage points were found")

    # Cover points
    plan = plan_cover_points(args.test_plan)
    cases = case_cover_points(args.cases)
    counts = harness_counts(folders, args.cases, read_outside(args.outside, args.cases))
    required = sorted(set(plan) | set(cases))
    never = ["harness %s" % name for name in required if not counts[name]]
    never += ["checker %s:%d %s" % (key[0], key[1], key[4]) for key, count in sorted(user.items())
              if not count]
    if not user:
        failures.append("the merged run holds no cover property points")

    # Report
    lines = ["Coverage of the shipped RTL (points hit / points)", ""]
    lines.append("%-40s %22s %22s" % ("", "line", "branch"))
    order = ["total"] + sorted(n for n in figures if n.startswith("unit ")) + \
        sorted(n for n in figures if n.startswith("rtl/"))
    for name in order:
        cells = []
        for kind in ("line", "branch"):
            hit, total = figures[name][kind]
            cells.append("%6.1f%% (%5d/%5d)" % (percent(hit, total), hit, total))
        lines.append("%-40s %22s %22s" % (name, cells[0], cells[1]))
    lines += ["", "Exclusions"]
    lines += ["  %s:%d %s (%d points): %s" % (e["file"], e["line"], e["type"], e["points"], e["reason"])
              for e in exclusions] or ["  none"]
    lines += ["", "Cover points: %d harness points required, %d checker cover properties" %
              (len(required), len(user))]
    lines += ["  harness %s=%d" % (name, counts[name]) for name in required]
    lines += ["  checker %s:%d %s=%d" % (key[0], key[1], key[4], count)
              for key, count in sorted(user.items())]
    lines += ["", "Cover points never hit"] + (["  " + item for item in never] or ["  none"])
    lines += ["", "Points never hit: %d" % len(missed)] + ["  " + item for item in missed]
    report = os.path.join(args.out, "summary.txt")
    with open(report, "w", encoding="utf-8") as out:
        out.write("\n".join(lines) + "\n")

    total = figures["total"]
    if percent(*total["line"]) < args.min_line:
        failures.append("line coverage %.1f%% is below %.0f%%" % (percent(*total["line"]), args.min_line))
    if percent(*total["branch"]) < args.min_branch:
        failures.append("branch coverage %.1f%% is below %.0f%%" %
                        (percent(*total["branch"]), args.min_branch))
    if never:
        failures.append("%d cover points were never hit" % len(never))

    shown = lines[:lines.index("Points never hit: %d" % len(missed)) + 1]
    print("\n".join(shown + ["  " + item for item in missed[:40]]))
    if len(missed) > 40:
        print("  and %d more" % (len(missed) - 40))
    print("full list of points never hit in %s, annotated sources in %s" %
          (report, os.path.join(args.out, "annotated")))
    for failure in failures:
        print("FAIL coverage: " + failure)
    if failures:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print("FAIL coverage: %s" % error)
        sys.exit(1)
