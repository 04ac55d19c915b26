#!/usr/bin/env python3
"""Run the top-level tests and the unit testbenches with coverage, merge the results and check
the tests and the RTL against the targets."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSIONS = "dv/coverage/exclusions"
FILELIST = "dv/coverage/cb_snn_cov.f"
COVER_FILE = "dv/tb/cb_tb_cover.sv"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Comments of the points that stand for one arm of an if, case or conditional operator
ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")

# Unit testbenches of dv/run_unit.py, each run at full and small size
UNITS = ("hit_port", "binner", "seq", "core", "out", "regs")

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")


def summary_of(lines):
    """Last summary line of a runner and whether it reports passing tests and no failure."""
    for line in reversed(lines):
        match = SUMMARY.match(line)
        if match:
            return line, int(match.group(1)) > 0 and match.group(2) == "0"
    return "no summary line", False


def parse_key(key):
    fields = {}
    parts = key.split("\x01")
    for part in parts[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def line_set(text, first):
    lines = set()
    for item in text.split(","):
        if not item:
            continue
        low, _, high = item.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def read_points(path):
    """Coverage points of a merged file, summed over instances."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, _, count = text[3:].rstrip("\n").rpartition("' ")
            fields = parse_key("\x01" + key.lstrip("\x01"))
            line = int(fields.get("l", "0"))
            # Some unit builds name their sources by absolute path
            source = fields.get("f", "")
            if os.path.isabs(source):
                source = os.path.relpath(source, ROOT)
            ident = (source, line, fields.get("n", ""), fields.get("t", ""),
                     fields.get("o", ""))
            entry = points.setdefault(ident, {"count": 0, "lines": set()})
            entry["count"] += int(count)
            entry["lines"] |= line_set(fields.get("S", ""), line)
    return points


def read_exclusions(path):
    entries = []
    problems = []
    if not os.path.exists(path):
        return entries, [f"{EXCLUSIONS} is missing"]
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or len(fields[2]) < 10:
                problems.append(f"{EXCLUSIONS}:{number} has no reason")
                continue
            span = fields[1]
            if span == "*":
                low, high = 1, 1 << 30
            else:
                low_text, _, high_text = span.partition("-")
                low, high = int(low_text), int(high_text or low_text)
            entries.append({"file": fields[0], "low": low, "high": high, "reason": fields[2],
                            "used": 0})
    return entries, problems


def excluded(entries, path, line):
    for entry in entries:
        if entry["file"] == path and entry["low"] <= line <= entry["high"]:
            entry["used"] += 1
            return True
    return False


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def run_top(build, small, jobs):
    name = "small" if small else "full"
    command = [sys.executable, "dv/run_top.py", "--coverage", "--filelist", FILELIST, "--build",
               os.path.join(build, "top"), "-j", str(jobs)] + (["--small"] if small else [])
    log_path = os.path.join(ROOT, build, f"top_{name}.log")
    with open(log_path, "w") as log:
        subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    with open(log_path) as log:
        lines = log.read().splitlines()
    summary, clean = summary_of(lines)
    failures = [l for l in lines if l.startswith(("FAIL ", "KNOWN ISSUE ", "build failed"))]
    return name, summary, clean, failures


def run_units(build, jobs):
    command = [sys.executable, "dv/run_unit.py", "--build", os.path.join(build, "unit_logs"),
               "--coverage", os.path.join(build, "unit"), "-j", str(jobs)]
    log_path = os.path.join(ROOT, build, "unit.log")
    with open(log_path, "w") as log:
        subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    with open(log_path) as log:
        lines = log.read().splitlines()
    summary, clean = summary_of(lines)
    failures = [l for l in lines if l.startswith("FAIL ")]
    return summary, clean, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/cov", help="build folder, relative to the root")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--reuse", action="store_true",
                        help="merge the coverage files of the last run without running the tests")
    args = parser.parse_args()
    started = time.time()
    build = args.build
    os.makedirs(os.path.join(ROOT, build), exist_ok=True)
    problems = []
    test_checks = []

    # TOP-LEVEL RUNS
    # The tests themselves are checked here as well, so CI runs each of them once
    if not args.reuse:
        for folder in glob.glob(os.path.join(ROOT, build, "top", "*", "*_s*")):
            shutil.rmtree(folder)
        for small in (False, True):
            phase = time.time()
            name, summary, clean, failures = run_top(build, small, args.jobs)
            print(f"top-level tests, {name} configuration: {summary} "
                  f"({time.time() - phase:.0f} s)")
            for line in failures:
                print(f"  {line}")
            test_checks.append((f"top-level tests, {name} configuration: {summary}", clean))

        # UNIT TESTBENCHES
        for stale in glob.glob(os.path.join(ROOT, build, "unit", "*", "*.dat")):
            os.remove(stale)
        phase = time.time()
        summary, clean, failures = run_units(build, args.jobs)
        print(f"unit testbenches: {summary} ({time.time() - phase:.0f} s)")
        for line in failures:
            print(f"  {line}")
        test_checks.append((f"unit testbenches at both sizes: {summary}", clean))

    # MERGE
    data = sorted(glob.glob(os.path.join(ROOT, build, "top", "*", "*", "coverage.dat")))
    unit_data = sorted(glob.glob(os.path.join(ROOT, build, "unit", "*", "*.dat")))
    print(f"coverage files: {len(data)} from top-level tests, {len(unit_data)} from unit runs")
    data += unit_data
    tests = sorted(glob.glob(os.path.join(ROOT, build, "top", "*", "*_s*", "pass1.log")))
    missing = [os.path.relpath(os.path.dirname(t), ROOT) for t in tests
               if not os.path.exists(os.path.join(os.path.dirname(t), "coverage.dat"))]
    for unit in UNITS:
        for size in ("full", "small"):
            path = os.path.join(ROOT, build, "unit", unit, f"{size}.dat")
            if not os.path.exists(path):
                missing.append(os.path.relpath(path, ROOT))
    for folder in missing:
        print(f"no coverage data from {folder}")
    merged = os.path.join(build, "merged.dat")
    if data:
        result = subprocess.run(["verilator_coverage", "--write", merged] +
                                [os.path.relpath(d, ROOT) for d in data], cwd=ROOT,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            problems.append("verilator_coverage could not merge: " + result.stdout.strip())
        else:
            subprocess.run(["verilator_coverage", "--annotate", os.path.join(build, "annotated"),
                            merged], cwd=ROOT, stdout=subprocess.DEVNULL,
                           stderr=subprocess.DEVNULL)
    else:
        problems.append("no coverage data was written")
    points = read_points(os.path.join(ROOT, merged)) if not problems else {}

    exclusions, exclusion_problems = read_exclusions(os.path.join(ROOT, EXCLUSIONS))
    problems += exclusion_problems

    # LINES AND BRANCHES OF THE RTL
    lines = {}
    arms = {}
    excluded_lines = set()
    excluded_arms = 0
    for (path, line, column, kind, comment), entry in points.items():
        if not path.startswith("rtl/") or path.startswith("rtl/sva/"):
            continue
        if kind not in ("line", "branch"):
            continue
        if excluded(exclusions, path, line):
            if kind == "line":
                excluded_lines |= {(path, l) for l in entry["lines"]}
            if comment in ARMS:
                excluded_arms += 1
            continue
        if kind == "line":
            for number in entry["lines"]:
                lines[(path, number)] = max(lines.get((path, number), 0), entry["count"])
        if comment in ARMS:
            arms[(path, line, column, kind, comment)] = entry["count"]

    units = {}
    for (path, _), count in lines.items():
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0])
        unit[0] += count > 0
        unit[1] += 1
    for (path, *_), count in arms.items():
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0])
        unit[2] += count > 0
        unit[3] += 1

    print()
    print(f"{'unit':<8} {'lines':>16} {'branches':>16}")
    for name in sorted(units):
        lh, lt, bh, bt = units[name]
        print(f"{name:<8} {lh:>6}/{lt:<5} {percent(lh, lt):5.1f}% {bh:>6}/{bt:<5} "
              f"{percent(bh, bt):5.1f}%")
    line_hit = sum(u[0] for u in units.values())
    line_total = sum(u[1] for u in units.values())
    arm_hit = sum(u[2] for u in units.values())
    arm_total = sum(u[3] for u in units.values())
    print(f"{'total':<8} {line_hit:>6}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
          f"{arm_hit:>6}/{arm_total:<5} {percent(arm_hit, arm_total):5.1f}%")
    print(f"excluded: {len(excluded_lines)} lines and {excluded_arms} branches "
          f"by {len(exclusions)} entries")
    for entry in exclusions:
        if not entry["used"]:
            print(f"exclusion matches no point: {entry['file']} {entry['low']}-{entry['high']}")

    # COVER POINTS
    covers = {}
    for (path, line, _, kind, comment), entry in points.items():
        if kind == "user" and path == COVER_FILE:
            name = comment.rsplit(".", 1)[-1] or f"line {line}"
            covers[name] = covers.get(name, 0) + entry["count"]
    missed = sorted(name for name, count in covers.items() if count == 0)
    print()
    print(f"cover points: {len(covers) - len(missed)} of {len(covers)} hit")
    for name in missed:
        print(f"  missed {name}")

    # CHECKS
    runnable = not problems and line_total > 0
    checks = test_checks + [
        (f"line coverage {percent(line_hit, line_total):.1f}% >= {LINE_TARGET:.0f}%",
         runnable and percent(line_hit, line_total) >= LINE_TARGET),
        (f"branch coverage {percent(arm_hit, arm_total):.1f}% >= {BRANCH_TARGET:.0f}%",
         runnable and arm_total > 0 and percent(arm_hit, arm_total) >= BRANCH_TARGET),
        (f"every cover point hit ({len(missed)} missed)",
         runnable and covers and not missed),
    ]
    print()
    for problem in problems:
        print(f"ERROR {problem}")
    if missing:
        print(f"ERROR {len(missing)} tests wrote no coverage data")
    passed = 0
    for text, ok in checks:
        ok = ok and not missing
        print(f"{'PASS' if ok else 'FAIL'} {text}")
        passed += ok
    print(f"run time {time.time() - started:.0f} s")
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
