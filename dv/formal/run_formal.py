#!/usr/bin/env python3
import argparse
import os
import re
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

FORMAL_DIR = Path(__file__).resolve().parent
REPO_DIR = FORMAL_DIR.parents[1]

# Wall-clock limit per proof on top of the solver's own, so a hung tool still ends as a failure
GRACE_SECONDS = 60

# Run times of the last run in the build folder, which order the next one
SECONDS_FILE = "seconds.tsv"


def read_sby(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        header = re.match(r"^\[(\w+)\]\s*$", line)
        if header:
            name = header.group(1)
            sections[name] = []
        elif name and line.strip() and not line.startswith("#"):
            sections[name].append(line.strip())

    options = dict(line.split(None, 1) for line in sections.get("options", []))
    engine = sections.get("engines", ["?"])[0]
    return {
        "mode": options.get("mode", "bmc"),
        "depth": options.get("depth", "20"),
        "engine": engine,
        "timeout": int(options.get("timeout", "600")),
    }


def find_proofs():
    proofs = []
    for folder in sorted(FORMAL_DIR.iterdir()):
        if folder.is_dir():
            for sby in sorted(folder.glob("*.sby")):
                proofs.append((sby.stem, sby))
    return proofs


def read_seconds(build):
    seconds = {}
    path = build / SECONDS_FILE
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 2:
                try:
                    seconds[fields[0]] = float(fields[1])
                except ValueError:
                    pass
    return seconds


def write_seconds(build, seconds):
    lines = [f"{name}\t{value:.1f}" for name, value in sorted(seconds.items())]
    (build / SECONDS_FILE).write_text("\n".join(lines) + "\n")


def longest_first(proofs, build):
    """Order the proofs by their time in the last run, longest first. A proof without one is
    taken at its timeout, so an unknown proof starts early."""
    known = read_seconds(build)

    def expected(proof):
        name, sby = proof
        return known.get(name, float(read_sby(sby)["timeout"]))

    return sorted(proofs, key=lambda proof: (-expected(proof), proof[0]))


def failed_asserts(workdir):
    log = workdir / "logfile.txt"
    if not log.exists():
        return []
    text = log.read_text(errors="replace")
    names = re.findall(r"Assert failed in \S+: (\S+)", text)
    names += re.findall(r"Unreached cover statement at \S+: (\S+)", text)
    return sorted(set(names))


def run_proof(name, sby, build):
    info = read_sby(sby)
    workdir = build / name
    env = dict(os.environ)
    env.setdefault("TMPDIR", tempfile.gettempdir())

    command = ["sby", "-f", "-d", str(workdir), sby.name]
    start = time.monotonic()
    status = "ERROR"
    with open(build / f"{name}.log", "w") as log:
        try:
            process = subprocess.Popen(command, cwd=sby.parent, env=env, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start sby: {error}\n")
            process = None
        if process:
            try:
                process.wait(timeout=info["timeout"] + GRACE_SECONDS)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGTERM)
                try:
                    process.wait(timeout=10)
                except subprocess.TimeoutExpired:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                status = "TIMEOUT"
    seconds = time.monotonic() - start

    # A stale status from an earlier run is removed by sby -f before the new one starts
    status_file = workdir / "status"
    if process and status != "TIMEOUT" and status_file.exists():
        words = status_file.read_text().split()
        status = words[0] if words else "ERROR"

    depth = "unbounded" if info["mode"] == "prove" else info["depth"]
    return {
        "name": name,
        "engine": info["engine"],
        "depth": depth,
        "status": status,
        "seconds": seconds,
        "asserts": failed_asserts(workdir) if status == "FAIL" else [],
        "trace": workdir / "engine_0" / "trace.vcd",
    }


def main():
    parser = argparse.ArgumentParser(description="Run the formal proofs.")
    parser.add_argument("--build", default="build/formal", help="output folder")
    parser.add_argument("--jobs", type=int, default=2, help="proofs run in parallel")
    parser.add_argument("proofs", nargs="*", help="run only these proofs")
    args = parser.parse_args()

    build = Path(args.build)
    if not build.is_absolute():
        build = REPO_DIR / build
    build.mkdir(parents=True, exist_ok=True)

    proofs = find_proofs()
    if args.proofs:
        proofs = [proof for proof in proofs if proof[0] in args.proofs]
    if not proofs:
        print("no proof selected")
        return 1

    # The pool starts the proofs in the order given, so the longest one never starts last
    proofs = longest_first(proofs, build)
    jobs = max(1, args.jobs)
    print(f"{len(proofs)} proofs, {jobs} at a time: {' '.join(name for name, _ in proofs)}",
          flush=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda proof: run_proof(proof[0], proof[1], build), proofs))
    results.sort(key=lambda result: result["name"])

    # A run that broke early says nothing about the proof's length, so its time is dropped
    seconds = read_seconds(build)
    for result in results:
        if result["status"] in ("PASS", "FAIL", "TIMEOUT"):
            seconds[result["name"]] = result["seconds"]
        else:
            seconds.pop(result["name"], None)
    write_seconds(build, seconds)

    # SUMMARY
    width = max(len(result["name"]) for result in results)
    print(f"{'proof':<{width}}  {'engine':<18}  {'depth':<9}  {'result':<7}  seconds")
    for result in results:
        print(f"{result['name']:<{width}}  {result['engine']:<18}  {result['depth']:<9}  "
              f"{result['status']:<7}  {result['seconds']:7.1f}")
    for result in results:
        if result["asserts"]:
            print(f"{result['name']}: failed {', '.join(result['asserts'])}, "
                  f"trace {result['trace'].relative_to(REPO_DIR)}")

    passed = sum(result["status"] == "PASS" for result in results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
