#!/usr/bin/env python3
"""Checks that the peeling testbench fails on every deliberate test bug.

Each mutant of mutants.txt is applied to a copy of the RTL under
build/peel/mutants/<name>/ and built with the unchanged testbench. Exits
non-zero when a mutant survives, cannot be applied or does not build.
"""

import os
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
OUT = os.path.join(ROOT, "build", "peel", "mutants")
VERILATOR = os.environ.get("VERILATOR", "verilator")
LATENCY, MIN_DEPTH, CREDITS = "10", "4", "4"


def mutants():
    with open(os.path.join(ROOT, "dv", "peel", "mutants.txt")) as table:
        for line in table:
            if line.startswith("#") or not line.strip():
                continue
            name, path, original, mutated = [f.strip() for f in line.rstrip("\n").split(" @@ ")]
            yield name, path, original, mutated


def run(name, path, original, mutated):
    work = os.path.join(OUT, name)
    subprocess.run(["rm", "-rf", work], check=True)
    os.makedirs(os.path.join(work, "rtl"))
    for group in ("peel", "common", "include", "checkers"):
        subprocess.run(["cp", "-r", os.path.join(ROOT, "rtl", group), os.path.join(work, "rtl")], check=True)
    target = os.path.join(work, path)
    text = open(target).read()
    if text.count(original) != 1:
        return "not applied"
    open(target, "w").write(text.replace(original, mutated))
    with open(os.path.join(ROOT, "rtl", "kuf_peel.f")) as files:
        sources = [os.path.join(work, f.strip()) for f in files if f.strip()]
    build = [VERILATOR, "--cc", "--exe", "--build", "-j", "2", "--assert", "-Wno-WIDTH",
             "-I" + os.path.join(work, "rtl", "include"), "--top-module", "kuf_peel",
             "-Mdir", os.path.join(work, "obj"),
             "-GACC_LATENCY=" + LATENCY, "-GMIN_DEPTH=" + MIN_DEPTH, "-GCREDITS=" + CREDITS,
             "-CFLAGS", f"-O2 -std=c++17 -I{ROOT}/dv/model -DPEEL_ACC_LATENCY={LATENCY} -DPEEL_MIN_DEPTH={MIN_DEPTH}",
             "-o", "Vkuf_peel"] + sources + [
             os.path.join(work, "rtl", "checkers", "kuf_peel_checker.sv"),
             os.path.join(ROOT, "dv", "peel", "tb_peel.cpp"),
             os.path.join(ROOT, "dv", "model", "kuf_model.cpp"),
             os.path.join(ROOT, "dv", "model", "kuf_window.cpp")]
    with open(os.path.join(work, "build.log"), "w") as log:
        if subprocess.run(build, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            return "build failed"
    with open(os.path.join(work, "run.log"), "w") as log:
        result = subprocess.run([os.path.join(work, "obj", "Vkuf_peel"), "+seed=1", "+grown=60", "+dense=20",
                                 "+model=20"], stdout=log, stderr=subprocess.STDOUT)
    if result.returncode == 0:
        return "survived"
    first = ""
    for line in open(os.path.join(work, "run.log")):
        if "FAIL" in line or "Assertion" in line or "Error" in line:
            first = line.strip()[:160]
            break
    return "killed: " + first


def main():
    bad = 0
    for name, path, original, mutated in mutants():
        verdict = run(name, path, original, mutated)
        print(f"{name:20s} {verdict}", flush=True)
        if not verdict.startswith("killed"):
            bad += 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
