#!/usr/bin/env python3
"""Merge the coverage data that make test left in the build folder and check it against the
targets. No test is run here."""

import argparse
import hashlib
import json
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSIONS = "dv/coverage/exclusions"
RECORD = "record.json"
COVER_FILE = "dv/tb/cb_tb_cover.sv"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Comments of the points that stand for one arm of an if, case or conditional operator
ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")

# Everything the tests are built and checked from. Data recorded from other sources is refused.
SOURCES = ("rtl", "dv/tb", "dv/unit", "dv/model", "dv/tests", "dv/coverage/cb_snn_cov.f",
           "dv/run_top.py", "dv/run_unit.py")

# Data folders under the build folder, each with the record of its runner
RUNS = (("top-level tests, full size", "top/full"),
        ("top-level tests, small size", "top/small"),
        ("unit testbenches at both sizes", "unit"))


# RECORDS OF MAKE TEST
def file_digest(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def source_digest():
    paths = []
    for top in SOURCES:
        if os.path.isfile(os.path.join(ROOT, top)):
            paths.append(top)
        for folder, dirs, files in os.walk(os.path.join(ROOT, top)):
            dirs[:] = [d for d in dirs if d != "__pycache__"]
            paths += [os.path.relpath(os.path.join(folder, f), ROOT) for f in files
                      if not f.endswith(".pyc")]
    digest = hashlib.sha256()
    for path in sorted(paths):
        digest.update(f"{path}\0{file_digest(os.path.join(ROOT, path))}\0".encode())
    return digest.hexdigest()


def write_record(folder, digest, complete, summary, clean, data):
    """Written by a runner after its last test. data maps each expected coverage file to its
    digest, or to None where the file was not written."""
    record = {"sources": digest, "complete": complete, "summary": summary, "clean": clean,
              "data": {os.path.relpath(path, folder): path and os.path.exists(path) and
                       file_digest(path) or None for path in data}}
    with open(os.path.join(folder, RECORD), "w") as handle:
        json.dump(record, handle, indent=1, sort_keys=True)


def clear_record(folder):
    path = os.path.join(folder, RECORD)
    if os.path.exists(path):
        os.remove(path)


def check_record(build, folder, digest):
    """Coverage files of one runner, or the reason why its data cannot be used."""
    path = os.path.join(ROOT, build, folder, RECORD)
    if not os.path.exists(path):
        return None, f"{build}/{folder} holds no record of a finished make test"
    with open(path) as handle:
        record = json.load(handle)
    if record.get("sources") != digest:
        return None, (f"{build}/{folder} was recorded from other sources than the current RTL "
                      f"and testbench")
    if not record.get("complete"):
        return None, f"{build}/{folder} holds a run of selected tests only"
    files = []
    for name, expected in sorted(record["data"].items()):
        data = os.path.join(ROOT, build, folder, name)
        if expected is None:
            return None, f"{build}/{folder}/{name} was not written by its test"
        if not os.path.exists(data) or file_digest(data) != expected:
            return None, f"{build}/{folder}/{name} has changed since make test wrote it"
        files.append(data)
    if not files:
        return None, f"{build}/{folder} lists no coverage data"
    return (files, record["summary"], record["clean"]), None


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/cov", help="build folder, relative to the root")
    args = parser.parse_args()
    started = time.time()
    build = args.build
    problems = []
    test_checks = []

    # RECORDS OF MAKE TEST
    digest = source_digest()
    data = []
    for name, folder in RUNS:
        found, problem = check_record(build, folder, digest)
        if problem:
            problems.append(problem)
            test_checks.append((f"{name}: no usable record", False))
            continue
        files, summary, clean = found
        data += files
        test_checks.append((f"{name}: {summary}, as recorded by make test", clean))
    print(f"coverage files: {len(data)}")

    # Coverage is never reported from data that make test did not leave for these sources
    if problems:
        for problem in problems:
            print(f"ERROR {problem}")
        print("ERROR run make test on the current sources before make coverage")
        for text, ok in test_checks:
            print(f"{'PASS' if ok else 'FAIL'} {text}")
        print("FAIL coverage not measured")
        return 1

    # MERGE
    merged = os.path.join(build, "merged.dat")
    if os.path.exists(os.path.join(ROOT, merged)):
        os.remove(os.path.join(ROOT, merged))
    result = subprocess.run(["verilator_coverage", "--write", merged] +
                            [os.path.relpath(d, ROOT) for d in data], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        problems.append("verilator_coverage could not merge: " + result.stdout.strip())
    else:
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(build, "annotated"),
                        merged], cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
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
         runnable and bool(covers) and not missed),
    ]
    print()
    for problem in problems:
        print(f"ERROR {problem}")
    passed = 0
    for text, ok in checks:
        print(f"{'PASS' if ok else 'FAIL'} {text}")
        passed += ok
    print(f"run time {time.time() - started:.0f} s")
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
