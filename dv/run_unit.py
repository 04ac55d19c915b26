#!/usr/bin/env python3
"""Run every unit testbench and add up their summaries."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

from run_coverage import clear_record, source_digest, write_record

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

UNITS = {
    "hit_port": ["bash", "dv/unit/hit_port/run.sh"],
    "binner": ["bash", "dv/unit/binner/run.sh"],
    "seq": ["make", "-s", "-C", "dv/unit/seq", "test"],
    "core": ["make", "-s", "-C", "dv/unit/core", "all"],
    "out": ["make", "-s", "-C", "dv/unit/out", "test"],
    "regs": ["make", "-s", "-C", "dv/unit/regs", "all"],
}
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)


def run(name, build, coverage=None):
    log = os.path.join(build, name + ".log")
    env = dict(os.environ)
    # Each unit builds its coverage variant in a folder of its own and writes one file per size
    if coverage:
        env["COV_DIR"] = os.path.join(coverage, name)
    with open(log, "w") as handle:
        result = subprocess.run(UNITS[name], cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                env=env)
    text = open(log).read()
    counts = [(int(p), int(f)) for p, f in SUMMARY.findall(text)]
    passed = sum(p for p, _ in counts)
    failed = sum(f for _, f in counts)
    # A unit that printed no summary, or exited non-zero with none failed, ran incompletely
    if not counts or (result.returncode != 0 and failed == 0):
        failed += 1
    return name, passed, failed, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/unit")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--coverage", metavar="DIR",
                        help="build with line and user coverage, data files under DIR")
    parser.add_argument("units", nargs="*", default=list(UNITS))
    args = parser.parse_args()
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)
    coverage = os.path.join(ROOT, args.coverage) if args.coverage else None
    started = time.time()

    # Data files of an earlier run must not stand in for a unit that writes none
    if coverage:
        digest = source_digest()
        data = [os.path.join(coverage, unit, size + ".dat") for unit in args.units
                for size in ("full", "small")]
        os.makedirs(coverage, exist_ok=True)
        clear_record(coverage)
        for path in data:
            if os.path.exists(path):
                os.remove(path)

    total_passed = total_failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for name, passed, failed, log in pool.map(lambda unit: run(unit, build, coverage),
                                                       args.units):
            state = "PASS" if failed == 0 else "FAIL"
            print("%s %-9s %4d passed, %d failed  (%s)" % (state, name, passed, failed,
                                                          os.path.relpath(log, ROOT)))
            total_passed += passed
            total_failed += failed
    summary = "%d passed, %d failed" % (total_passed, total_failed)
    if coverage:
        write_record(coverage, digest, sorted(args.units) == sorted(UNITS), summary,
                     total_failed == 0, data)
    print("run time %.0f s" % (time.time() - started))
    print(summary)
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
