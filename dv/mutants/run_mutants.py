#!/usr/bin/env python3
"""Apply each planted fault of the mutant table to a copy of rtl/ and run its test."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw_mutants import parse, strip_comment  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
TABLE = os.path.join(HERE, "mutants.tsv")
WAIVERS = os.path.join(HERE, "waivers.tsv")

# UNIT TESTBENCHES
# Each entry repeats the unit's own Verilator command with the small configuration, so a
# mutant builds only the unit it touches.
BASE_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal"]
QUIET_FLAGS = ["-Wno-lint", "-Wno-style"]
X_FLAGS = ["--x-assign", "unique", "--x-initial", "unique"]
RAND_RESET = ["+verilator+rand+reset+2", "+verilator+seed+1", "+seed=1"]
SMALL = ["-GNumPorts=2", "-GChPerPort=8", "-GNumCores=2", "-GCoreLanes=4"]


def file_list(path):
    with open(os.path.join(ROOT, path)) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("//")]


UNITS = {
    "hit_port": {
        "top": "tb_hit_port",
        "sources": lambda: file_list("dv/unit/hit_port/hit_port.f"),
        "flags": QUIET_FLAGS + ["-Idv/unit/hit_port"],
        "small": ["-GNumPorts=2", "-GChPerPort=8", "-GNumCores=2"],
        "run": [],
    },
    "binner": {
        "top": "tb_binner",
        "sources": lambda: file_list("dv/unit/binner/binner.f") + [
            "rtl/sva/cb_binner_chk.sv",
            "rtl/sva/cb_bin_lane_chk.sv",
            "rtl/sva/cb_bin_desc_chk.sv",
            "dv/unit/binner/tb_binner.sv",
        ],
        "flags": QUIET_FLAGS,
        "small": ["-GNumPorts=2", "-GChPerPort=8"],
        "run": [],
    },
    "seq": {
        "top": "cb_seq_tb",
        "sources": lambda: [
            "rtl/pkg/cb_pkg.sv",
            "rtl/if/cb_cfg_if.sv",
            "rtl/if/cb_desc_if.sv",
            "rtl/if/cb_pool_rd_if.sv",
            "rtl/if/cb_evbus_if.sv",
            "rtl/if/cb_readout_if.sv",
            "rtl/if/cb_stat_if.sv",
            "rtl/seq/cb_lane_merge.sv",
            "rtl/seq/cb_spike_router.sv",
            "rtl/seq/cb_step_sequencer.sv",
            "rtl/sva/cb_seq_chk.sv",
            "dv/unit/seq/cb_seq_tb.sv",
        ],
        "flags": X_FLAGS,
        "small": SMALL,
        "run": ["+verilator+error+limit+1000"] + RAND_RESET,
    },
    "core": {
        "top": "tb_core",
        "sources": lambda: file_list("dv/unit/core/files.f"),
        "flags": QUIET_FLAGS + X_FLAGS,
        "small": ["-DCB_SMALL"],
        "run": RAND_RESET,
    },
    "out": {
        "top": "cb_out_tb",
        "sources": lambda: [
            "dv/unit/out/cb_out.vlt",
            "rtl/pkg/cb_pkg.sv",
            "rtl/if/cb_readout_if.sv",
            "rtl/if/cb_decision_if.sv",
            "rtl/if/cb_cfg_if.sv",
            "rtl/if/cb_stat_if.sv",
            "rtl/if/cb_timer_if.sv",
            "rtl/if/cb_axis_if.sv",
            "rtl/mem/cb_ram_ff.sv",
            "rtl/out/cb_argmax.sv",
            "rtl/out/cb_trigger_queue.sv",
            "rtl/out/cb_record_fifo.sv",
            "rtl/out/cb_readout.sv",
            "rtl/out/cb_trigger_out.sv",
            "rtl/sva/cb_out_chk.sv",
            "rtl/sva/cb_readout_chk.sv",
            "dv/unit/out/cb_out_tb.sv",
        ],
        "flags": X_FLAGS,
        "small": ["-GCoreLanes=4", "-GNumCores=2"],
        "run": RAND_RESET + ["+verilator+quiet"],
    },
    "regs": {
        "top": "tb_cb_regs",
        "sources": lambda: [
            "rtl/pkg/cb_pkg.sv",
            "rtl/if/cb_apb_if.sv",
            "rtl/if/cb_cfg_if.sv",
            "rtl/if/cb_tbl_if.sv",
            "rtl/if/cb_stat_if.sv",
            "rtl/mem/cb_ram_ff.sv",
            "rtl/regs/cb_regs_pkg.sv",
            "rtl/regs/cb_apb_sub.sv",
            "rtl/regs/cb_param_queue.sv",
            "rtl/regs/cb_counters.sv",
            "rtl/regs/cb_table_access.sv",
            "rtl/regs/cb_reg_store.sv",
            "rtl/regs/cb_regs.sv",
            "rtl/sva/cb_regs_chk.sv",
            "dv/unit/regs/tb_cb_regs.sv",
        ],
        "flags": QUIET_FLAGS,
        "small": SMALL,
        "run": [],
    },
}

# EQUIVALENCE SHELLS
# A row whose test is eqy:<shell> passes when eqy proves the mutant equal to the RTL.
EQY_SHELLS = {
    "cb_readout_eqy": [
        "rtl/pkg/cb_pkg.sv",
        "rtl/if/cb_readout_if.sv",
        "rtl/if/cb_cfg_if.sv",
        "rtl/if/cb_stat_if.sv",
        "rtl/if/cb_decision_if.sv",
        "rtl/out/cb_argmax.sv",
        "rtl/out/cb_readout.sv",
    ],
}

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)
ERROR = re.compile(r"^(%Error|%Fatal|FAIL\b|ERROR\b)|Assertion failed", re.M)


# TABLE
def read_table(path):
    with open(path, newline="") as handle:
        body = [line for line in handle if not line.startswith("#")]
    return [row for row in csv.DictReader(body, delimiter="\t") if row["id"]]


def read_waivers():
    if not os.path.exists(WAIVERS):
        return {}
    waivers = {row["id"]: row["reason"].strip() for row in read_table(WAIVERS)}
    if len(waivers) > 2 or not all(waivers.values()):
        sys.exit("at most two waivers are allowed, each with a reason")
    return waivers


# MUTANT TREE
def copy_tree(tree):
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    shutil.copytree(os.path.join(ROOT, "dv"), os.path.join(tree, "dv"),
                    ignore=shutil.ignore_patterns("__pycache__", "mutants"))


def replace_line(row, tree, text):
    """Replace the row's line in the tree by the text, keeping its indent. Returns the line
    number, or None where the line is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")

    # The line number is a hint; the text itself must still be in the file exactly once
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + text
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return index + 1


def apply_fault(row, tree):
    """Copy the RTL and test sources into the tree and replace the row's line."""
    copy_tree(tree)
    if row is None:
        return "ok"
    return "ok" if replace_line(row, tree, row["new"]) else "gone"


# SWITCHED FAULTS
# The rows of one unit test are built into one model, each behind a select that the run sets
# with +mutant=<number>. With the select at zero every line does what the RTL does.
SELECT_PKG = """package cb_mutant_pkg;
  function automatic int unsigned requested();
    int unsigned value;
    if (!$value$plusargs("mutant=%d", value)) value = 0;
    return value;
  endfunction
  int unsigned sel = requested();
endpackage
"""


def number(row):
    return int(row["id"].lstrip("m"))


def switched(row):
    """The row's line with the fault taken only when the select names the row, or None where
    the line has no form that keeps the original exactly."""
    old = strip_comment(row["old"]).strip()
    new = row["new"]
    parsed = parse(old)
    if not parsed:
        return None
    select = f"cb_mutant_pkg::sel == {number(row)}"
    for kind in ("cond", "rhs"):
        if not parsed[kind]:
            continue
        start, end = parsed[kind]
        tail = len(old) - end
        if new[:start] != old[:start] or new[len(new) - tail:] != old[end:]:
            continue
        faulty = new[start:len(new) - tail]

        # Both conditions are reduced to one bit, so the select changes neither
        if kind == "cond":
            return (old[:start] + f"!(({select}) ? !({faulty}) : !({old[start:end]}))" +
                    old[end:])

        # A procedural assignment is doubled, so each copy keeps its own expression context
        lhs = parsed["lhs"]
        body = parsed["body"]
        if not old.startswith("assign"):
            head = old[:body].rstrip()
            return ((head + " " if head else "") +
                    f"begin if ({select}) {new[body:].strip()} else {old[body:].strip()} end")

        # A continuous assignment casts both arms to the width of its target, which is what
        # the assignment does to its right-hand side. Assignment patterns need their type.
        # An enum target refuses a width cast, so a stuck enum casts both arms to the enum
        # type that the fault names.
        original = old[start:end].strip()
        if original.startswith("'{") or faulty.strip().startswith("'{"):
            return None
        width = f"($bits({lhs}))"
        named = re.fullmatch(r"([A-Za-z_][\w:]*)'\('[01]\)", faulty.strip())
        if row["operator"] == "stick" and named:
            width = named.group(1)
        return (old[:start] + f" ({select}) ? {width}'({faulty.strip()}) : "
                f"{width}'({original})" + old[end:])
    return None


def run_logged(command, cwd, log, limit):
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=limit)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


# TEST
def build_unit(unit, size, tree, threads, limit, extra=()):
    recipe = UNITS[unit]
    obj = os.path.join(tree, "obj")
    params = [] if size == "full" else recipe["small"]
    command = ["verilator"] + BASE_FLAGS + recipe["flags"] + params + [
        "--top-module", recipe["top"], "--Mdir", obj, "-o", "sim", "-j", str(threads),
        "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
    ] + list(extra) + recipe["sources"]()
    code = run_logged(command, tree, os.path.join(tree, "build.log"), limit)
    if code is None:
        return "build-timeout"
    if code != 0:
        return "build-error"
    return "ok"


def run_sim(unit, tree, log, limit, extra=()):
    binary = os.path.join(tree, "obj", "sim")
    code = run_logged([binary] + UNITS[unit]["run"] + list(extra), tree, log, limit)
    if code is None:
        return "timeout"
    with open(log, errors="replace") as handle:
        text = handle.read()
    summary = SUMMARY.findall(text)
    clean = code == 0 and summary and int(summary[-1][0]) > 0 and summary[-1][1] == "0"
    return "pass" if clean and not ERROR.search(text) else "fail"


def run_unit(unit, size, tree, threads, limit):
    state = build_unit(unit, size, tree, threads, limit)
    if state != "ok":
        return state
    return run_sim(unit, tree, os.path.join(tree, "run.log"), limit)


def run_top(name, tree, threads, limit):
    command = [sys.executable, "dv/run_top.py", "-t", name, "--build", "build/tb",
               "-j", str(threads)]
    log = os.path.join(tree, "run.log")
    code = run_logged(command, tree, log, limit)
    if code is None:
        return "timeout"
    with open(log, errors="replace") as handle:
        text = handle.read()
    if "build failed" in text:
        return "build-error"
    summary = SUMMARY.findall(text)
    if not summary:
        return "no-result"
    return "pass" if code == 0 and summary[-1][1] == "0" else "fail"


def run_eqy(shell, tree, limit):
    shell_file = os.path.join(ROOT, "dv", "mutants", "eqy", shell + ".sv")
    sections = []
    for side, base in (("gold", ROOT), ("gate", tree)):
        files = " ".join(os.path.join(base, path) for path in EQY_SHELLS[shell])
        sections.append(f"[{side}]\nread_slang --top {shell} {files} {shell_file}\n"
                        f"prep -top {shell}\n")
    sections.append("[collect *]\ngroup *\n")
    sections.append("[strategy sat]\nuse sat\ndepth 8\n")
    sections.append("[strategy sby]\nuse sby\ndepth 8\nengine smtbmc yices\n")
    config = os.path.join(tree, shell + ".eqy")
    with open(config, "w") as handle:
        handle.write("\n".join(sections))
    code = run_logged(["eqy", "-f", config, "-d", os.path.join(tree, "eqy")], tree,
                      os.path.join(tree, "run.log"), limit)
    if code is None:
        return "timeout"
    return "equivalent" if code == 0 else "not-proved"


def run_test(test, tree, threads, limit):
    kind, _, name = test.partition(":")
    name, _, size = name.partition(":")
    if kind == "unit" and name in UNITS and size in ("", "small", "full"):
        return run_unit(name, size, tree, threads, limit)
    if kind == "top" and name:
        return run_top(name, tree, threads, limit)
    if kind == "eqy" and name in EQY_SHELLS:
        return run_eqy(name, tree, limit)
    return "no-test"


# ONE ROW
def judge(row, build, threads, limit, waivers):
    start = time.time()
    tree = os.path.join(build, row["id"])
    state = apply_fault(row, tree)
    if state == "ok":
        state = run_test(row["test"], tree, threads, limit)
    verdict, passed = decide(row, state, waivers)
    if verdict == "killed":
        shutil.rmtree(os.path.join(tree, "obj"), ignore_errors=True)
    return row, verdict, passed, time.time() - start


def decide(row, state, waivers):
    # A failing test kills the mutant; a build error or wall-clock time-out does not
    verdict = {"fail": "killed", "pass": "survived"}.get(state, state)
    return verdict, verdict in ("killed", "equivalent") or row["id"] in waivers


def baseline(test, build, threads, limit):
    if test.startswith("eqy:"):
        return test, "pass"
    tree = os.path.join(build, "base_" + test.replace(":", "_"))
    apply_fault(None, tree)
    return test, run_test(test, tree, threads, limit)


# SHARED MODEL
def unit_test(test):
    kind, _, name = test.partition(":")
    name, _, size = name.partition(":")
    if kind == "unit" and name in UNITS and size in ("", "small", "full"):
        return name, size
    return None


def shared_tree(test, build):
    return os.path.join(build, "shared_" + test.replace(":", "_"))


def build_shared(test, rows, build, threads, limit):
    """Build one model of the unit test with every row behind its select and check it with the
    select at zero. Returns the rows the model holds. Every other row is built on its own."""
    start = time.time()
    unit, size = unit_test(test)
    tree = shared_tree(test, build)
    held = list(rows)
    for attempt in range(2):
        copy_tree(tree)
        lines = {}
        for row in list(held):
            text = switched(row)
            line = replace_line(row, tree, text) if text else None
            if line:
                lines[row["id"]] = (row["file"], line)
            else:
                held.remove(row)
        if not held:
            break
        package = os.path.join(tree, "cb_mutant_pkg.sv")
        with open(package, "w") as handle:
            handle.write(SELECT_PKG)
        state = build_unit(unit, size, tree, threads, limit, [package])
        if state == "ok":
            state = run_sim(unit, tree, os.path.join(tree, "run.log"), limit)
            if state != "pass":
                held = []
            break

        # Rows whose switched line does not build leave the model, and it is built once more
        with open(os.path.join(tree, "build.log"), errors="replace") as handle:
            errors = re.findall(r"^%Error[^:]*: ([^:\s]+):(\d+):", handle.read(), re.M)
        failing = {(os.path.relpath(os.path.join(tree, path), tree), int(line))
                   for path, line in errors}
        kept = [row for row in held if lines[row["id"]] not in failing]
        if attempt or len(kept) == len(held):
            held = []
            break
        held = kept
    return test, held, time.time() - start


def judge_shared(row, build, limit, waivers):
    start = time.time()
    unit, _ = unit_test(row["test"])
    folder = os.path.join(build, row["id"])
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    state = run_sim(unit, shared_tree(row["test"], build), os.path.join(folder, "run.log"),
                    limit, [f"+mutant={number(row)}"])
    verdict, passed = decide(row, state, waivers)
    return row, verdict, passed, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mut"))
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--jobs", type=int, default=2, help="mutants run side by side")
    parser.add_argument("--threads", type=int, default=1, help="compile jobs per mutant")
    parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds per step")
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--separate", action="store_true",
                        help="build every row on its own instead of one shared model per test")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    waivers = read_waivers()
    start = time.time()

    # Unmutated baselines must pass, or no verdict of their rows means anything. A shared model
    # that passes without the plusarg is the baseline of its test, also for the rows of that
    # test built on their own, so the unmodified RTL is built only for the other tests.
    tests = sorted({row["test"] for row in rows})
    shared = {} if args.separate else {
        test: [row for row in rows if row["test"] == test] for test in tests if unit_test(test)}
    bases = {}
    held = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, group, seconds in pool.map(
                lambda item: build_shared(item[0], item[1], build, args.threads, args.limit),
                shared.items()):
            held.update((row["id"], row) for row in group)
            if group:
                bases[test] = "pass"
            print(f"shared {test:16s} {len(group)} of {len(shared[test])} rows {seconds:.0f} s",
                  flush=True)
    unbased = [test for test in tests if test not in bases]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        bases.update(pool.map(lambda test: baseline(test, build, args.threads, args.limit),
                              unbased))
    for test in tests:
        source = "shared model" if test not in unbased else "no build" if test.startswith(
            "eqy:") else "RTL"
        print(f"baseline {test:16s} {bases[test]} ({source})", flush=True)

    runnable = [row for row in rows if bases[row["test"]] == "pass"]
    results = {row["id"]: (row, "baseline-" + bases[row["test"]], False, 0.0)
               for row in rows if bases[row["test"]] != "pass"}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        # Rows with builds of their own go first, because they take longest
        jobs = [pool.submit(judge, row, build, args.threads, args.limit, waivers)
                for row in runnable if row["id"] not in held]
        jobs += [pool.submit(judge_shared, row, build, args.limit, waivers)
                 for row in runnable if row["id"] in held]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, passed, seconds = job.result()
            results[row["id"]] = (row, verdict, passed, seconds)
            note = " (waived)" if verdict not in ("killed", "equivalent") and passed else ""
            model = "shared" if row["id"] in held else "own"
            print(f"{row['id']} {row['test']:16s} {verdict}{note} {seconds:.0f} s ({model} "
                  f"build)", flush=True)

    # SUMMARY
    passed = sum(1 for result in results.values() if result[2])
    failed = len(results) - passed
    with open(os.path.join(build, "results.tsv"), "w") as handle:
        handle.write("id\ttest\tverdict\tseconds\tbuild\n")
        for key in sorted(results):
            row, verdict, _, seconds = results[key]
            model = "shared" if key in held else "own"
            handle.write(f"{key}\t{row['test']}\t{verdict}\t{seconds:.0f}\t{model}\n")
    print(f"run time {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and rows else 1


if __name__ == "__main__":
    sys.exit(main())
