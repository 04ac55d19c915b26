#!/usr/bin/env python3
"""Build the top-level testbench once, then run every test in two passes around the model."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

from run_coverage import clear_record, source_digest, write_record

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_FILES = [
    "dv/tb/cb_tb_pins_if.sv",
    "dv/tb/cb_tb_pkg.sv",
    "dv/tb/cb_tb_tests.sv",
    "dv/tb/cb_tb_hook_mon.sv",
    "dv/tb/cb_tb_binds.sv",
    "dv/tb/tb_cb_snn.sv",
]
MODEL = "dv/model/cb_model.py"
COVER_FILE = "dv/tb/cb_tb_cover.sv"
COVERAGE_FILELIST = "dv/coverage/cb_snn_cov.f"

# name, seed, watchdog cycles. The longest test comes first, so the others run beside it.
TESTS = [
    ("gsn_wrap", 142, 5200000),
    ("reg_reset_values", 1, 50000),
    ("reg_access", 1, 50000),
    ("reg_pslverr", 1, 50000),
    ("load_paused_vs_running", 1, 200000),
    ("ws_during_weight_load", 1, 200000),
    ("rule_argmax_membrane", 11, 200000),
    ("rule_argmax_spike", 12, 200000),
    ("rule_first_membrane", 13, 200000),
    ("rule_first_spike", 14, 200000),
    ("rule_thr_argmax_membrane", 15, 200000),
    ("rule_thr_argmax_spike", 16, 200000),
    ("rule_logit_membrane", 17, 200000),
    ("rule_logit_spike", 18, 200000),
    ("reset_subtract", 21, 200000),
    ("reset_zero", 22, 200000),
    ("if_mode", 23, 200000),
    ("per_neuron_params", 24, 200000),
    ("scalar_params", 25, 200000),
    ("recurrence_on", 26, 200000),
    ("recurrence_off", 26, 200000),
    ("eos_early", 31, 200000),
    ("eos_backlogged", 32, 200000),
    ("back_to_back_stragglers", 33, 200000),
    ("one_step_unchanged_params", 34, 200000),
    ("one_step_rewritten_params", 34, 200000),
    ("reject_reasons", 41, 200000),
    ("pileup", 42, 200000),
    ("pool_cross_group", 43, 200000),
    ("pool_one_lane", 44, 200000),
    ("arrival_jitter_early", 45, 200000),
    ("arrival_jitter_late", 45, 200000),
    ("step_budget_nominal", 51, 200000),
    ("dense_step_no_shed", 52, 200000),
    ("burst_shed_boundary", 53, 200000),
    ("stuck_eight_masked", 61, 200000),
    ("mask_release_burst", 62, 200000),
    ("saturated_subtract", 63, 200000),
    ("weight_flip_ded", 71, 200000),
    ("trig_latency_align", 81, 200000),
    ("trig_late", 82, 200000),
    ("trig_latency_zero", 83, 200000),
    ("axi_backpressure", 91, 200000),
    ("record_fifo_full", 92, 200000),
    ("reset_mid_traffic", 93, 300000),
    ("tag_survives_reset", 94, 300000),
    ("reset_after_write_back", 95, 300000),
    ("random_showers", 101, 200000),
    ("random_showers", 102, 200000),
    ("trained_showers", 111, 200000),
    ("lane_intake_four_ports", 121, 200000),
    ("three_live_windows", 122, 200000),
    ("paused_waits_for_record", 123, 200000),
    ("param_entry_shared_then_freed", 124, 200000),
    ("param_set_split_by_start", 125, 200000),
    ("shed_cut_equal_nibble", 126, 200000),
    ("back_to_back_straggler_pairs", 127, 200000),
    ("mask_change_fifo_full", 129, 200000),
    ("occupancy_short_windows", 127, 200000),
    ("membrane_parity_poison", 128, 200000),
    ("start_meets_apb_and_eos", 131, 200000),
    ("param_queue_full_refusal", 132, 200000),
    ("start_pairs_and_eos", 231, 200000),
    ("start_meets_writes", 232, 200000),
    ("start_meets_queue_free", 233, 200000),
    ("start_at_init_end", 234, 300000),
    ("stuck_clear_meets_seal", 133, 200000),
    ("stuck_clear_queue_limit", 138, 200000),
    ("settings_queue_limit", 139, 200000),
    ("mask_on_zero_hot", 134, 200000),
    ("load_meets_scrub", 135, 200000),
    ("trigger_chain_short_windows", 136, 200000),
    ("pool_stall_overload", 141, 300000),
    ("lane_hold_late_port", 142, 200000),
    ("lane_hold_short_period", 143, 200000),
    ("lane_hold_longest_latency", 144, 200000),
    ("port_skew_quiet", 145, 200000),
    ("port_skew_random", 146, 300000),
    ("port_skew_random", 147, 300000),
    ("port_skew_random", 161, 300000),
    ("port_skew_random", 2008, 300000),
    ("pool_read_back_to_back", 151, 200000),
    ("pool_read_wrap", 152, 300000),
    ("random_traffic", 201, 300000),
    ("random_traffic", 202, 300000),
    ("random_traffic", 203, 300000),
    ("random_traffic", 309, 300000),
    ("random_traffic", 316, 300000),
    ("random_traffic", 2120, 300000),
    ("random_traffic", 3002, 300000),
    ("random_traffic_reset", 211, 300000),
    ("random_traffic_reset", 212, 300000),
    ("random_traffic_reset", 324, 300000),
    ("random_traffic_reset", 328, 300000),
    ("random_traffic_reset", 2135, 300000),
    ("read_edges", 137, 200000),
    ("skew_latency_drop", 151, 200000),
    ("skew_latency_drop_below", 151, 200000),
    ("skew_latency_rise_miss", 173, 200000),
    ("skew_quiet_port_longest_latency", 155, 200000),
    ("batch_seal_dense_steps", 152, 200000),
    ("batch_seal_latency_zero", 156, 200000),
    ("pool_stall_queue_full", 153, 300000),
    ("reset_queue_one_cycle", 154, 300000),
    ("hold_sparse_backlog", 157, 300000),
    ("hold_one_set_backlog", 158, 300000),
    ("hold_small_drop", 159, 300000),
    ("hold_drop_late_end", 160, 300000),
    ("credit_dense_72", 182, 300000),
    ("credit_dense_72_below", 183, 300000),
    ("credit_dense_73", 184, 300000),
    ("credit_dense_73_below", 185, 300000),
    ("credit_lanes_288", 186, 300000),
    ("credit_lanes_288_below", 187, 300000),
    ("seal_rate_early_port", 188, 200000),
    ("credit_long_batch_72", 189, 300000),
    ("credit_chain_72", 191, 300000),
    ("credit_chain_72_below", 192, 300000),
    ("credit_chain_72_margin", 193, 300000),
    ("credit_lanes_288_margin", 194, 300000),
    ("dense_port_fifo_at_seal", 195, 200000),
    ("irq_set_cycles", 171, 300000),
    ("step_budget_decision_cycle", 172, 200000),
    ("membrane_flip_windows", 174, 200000),
    ("membrane_flip_traffic", 175, 200000),
    ("membrane_flip_traffic", 176, 200000),
    ("scrub_walk_bound", 177, 200000),
    ("scrub_multi_core_events", 178, 200000),
    ("membrane_flip_between_compares", 179, 200000),
    ("membrane_two_flips_one_step", 180, 200000),
    ("weight_halves_counted", 196, 200000),
    ("weight_halves_all_layers", 197, 300000),
    ("ecc_both_halves_case", 198, 200000),
    ("commit_caps_mixed_periods", 181, 200000),
    ("random_config", 401, 1000000),
    ("random_config", 402, 1000000),
    ("random_config", 403, 1000000),
    ("random_config", 510, 1000000),
    ("random_config", 517, 1000000),
    ("shed_spikes_without_input", 191, 200000),
    ("arrival_jitter_shed_twins", 192, 200000),
    ("mask_change_at_hit_seal", 193, 200000),
    ("start_refused_without_set", 194, 200000),
    ("shed_cut_equal_values", 195, 200000),
    ("review_start_edges", 241, 200000),
    ("review_entry_free_edges", 242, 200000),
    ("review_param_queue_lag", 243, 200000),
    ("review_sustained_burst", 244, 200000),
    ("stuck_clear_meets_new_stuck", 243, 200000),
    ("mask_write_meets_seal", 244, 200000),
    ("start_meets_tag_seal", 245, 200000),
    ("reset_meets_last_pins", 246, 200000),
    ("reset_meets_trigger_and_write", 247, 200000),
    ("eos_meets_backlog", 251, 200000),
    ("reset_port_first_cycle", 252, 200000),
    ("counter_visible_cycles", 253, 200000),
    ("regmap_walk", 191, 400000),
    ("regmap_commit_strobe", 192, 50000),
    ("scrub_stop_boundary", 261, 300000),
    ("tbl_read_double_half", 262, 50000),
    ("small_row_upper_half", 263, 300000),
    ("tbl_cmd_whole_word", 264, 50000),
    ("mask_release_same_update", 265, 200000),
    ("read_setup_in_reset", 266, 50000),
    ("mask_age_saturation", 267, 5200000),
    ("record_push_meets_pop", 271, 100000),
    ("paused_after_last_record", 272, 200000),
    ("irq_clear_meets_set", 273, 50000),
    ("scrub_write_back_held", 274, 300000),
    ("scrub_mixed_row_kept", 275, 300000),
    ("tbl_read_clears_staging", 276, 50000),
    ("audit_stamp_edges", 271, 200000),
    ("audit_sixteen_live", 272, 200000),
    ("audit_check_order", 273, 300000),
    ("audit_conditioner_edges", 274, 200000),
    ("audit_stuck_runs", 275, 200000),
    ("audit_mask_release", 276, 200000),
    ("shed_entry_boundary", 271, 200000),
    ("trigger_late_edges", 272, 200000),
    ("record_full_push_and_pop", 273, 200000),
    ("logit_saturation", 274, 200000),
    ("masked_hits_saturate", 275, 300000),
    ("trigger_queue_depth", 276, 200000),
    ("shed_hits_saturate", 277, 200000),
]

# Tests that fail on the current design for a listed reason, by name and size. They still run
# and print their result, but they do not fail the run; the README lists the same issues.
KNOWN_ISSUES = {}

# The small configuration runs the tests that do not depend on the full channel count. The
# GSN wrap takes 66,038 steps and the mask age past its range 65,792, so both run at the small
# size only, and so does the hold behind a full descriptor queue, which needs pools that never
# fill.
SMALL_TESTS = ["gsn_wrap", "reg_reset_values", "reg_access", "reg_pslverr",
               "load_paused_vs_running", "reset_mid_traffic", "reset_after_write_back",
               "random_traffic", "pileup",
               "random_traffic_reset", "stuck_clear_queue_limit", "settings_queue_limit",
               "lane_hold_late_port", "lane_hold_short_period", "lane_hold_longest_latency",
               "port_skew_quiet", "port_skew_random", "pool_read_back_to_back",
               "pool_read_wrap",
               "skew_latency_drop", "skew_latency_drop_below", "skew_latency_rise_miss",
               "batch_seal_dense_steps",
               "reset_queue_one_cycle", "skew_quiet_port_longest_latency",
               "batch_seal_latency_zero", "hold_small_drop", "irq_set_cycles",
               "step_budget_decision_cycle", "membrane_flip_windows",
               "membrane_flip_traffic",
               "scrub_walk_bound", "scrub_multi_core_events", "membrane_flip_between_compares",
               "membrane_two_flips_one_step", "weight_halves_counted",
               "weight_halves_all_layers",
               "commit_caps_mixed_periods", "random_config",
               "mask_change_at_hit_seal", "mask_change_fifo_full", "start_refused_without_set",
               "back_to_back_straggler_pairs",
               "review_start_edges", "review_entry_free_edges",
               "start_pairs_and_eos", "start_meets_writes", "start_meets_queue_free",
               "start_at_init_end",
               "regmap_walk", "regmap_commit_strobe",
               "record_push_meets_pop", "paused_after_last_record", "irq_clear_meets_set",
               "scrub_write_back_held", "scrub_mixed_row_kept", "tbl_read_clears_staging",
               "credit_dense_72", "credit_dense_72_below", "credit_dense_73",
               "credit_dense_73_below", "credit_lanes_288", "credit_lanes_288_below",
               "seal_rate_early_port", "credit_chain_72", "credit_chain_72_below",
               "credit_chain_72_margin", "credit_lanes_288_margin",
               "dense_port_fifo_at_seal",
               "stuck_clear_meets_new_stuck", "mask_write_meets_seal", "start_meets_tag_seal",
               "reset_meets_last_pins", "reset_meets_trigger_and_write", "eos_meets_backlog",
               "reset_port_first_cycle", "scrub_stop_boundary", "tbl_read_double_half",
               "small_row_upper_half", "tbl_cmd_whole_word", "mask_release_same_update",
               "read_setup_in_reset", "counter_visible_cycles", "mask_age_saturation",
               "audit_stamp_edges", "audit_sixteen_live", "audit_check_order",
               "audit_conditioner_edges", "audit_stuck_runs", "audit_mask_release",
               "shed_entry_boundary", "trigger_late_edges", "record_full_push_and_pop",
               "logit_saturation", "masked_hits_saturate", "trigger_queue_depth"]
SMALL_ONLY = ["gsn_wrap", "hold_small_drop", "mask_age_saturation"]

# Pairs whose delivered results must be identical
TWINS = [("arrival_jitter_early", "arrival_jitter_late")]
TWIN_KINDS = ("STEP", "MEM", "SPK", "RO", "REC", "TRIG")


def build(cfg_dir, small, jobs, filelist, coverage=False):
    obj = os.path.join(cfg_dir, "obj")
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-j", str(jobs),
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Idv/tb", "--top-module", "tb_cb_snn", "--Mdir", obj, "-o", "Vtb",
        "-f", filelist,
    ] + TB_FILES
    if coverage:
        cmd += ["--coverage-line", "--coverage-user", COVER_FILE]
    if small:
        cmd += ["-GNumPorts=2", "-GChPerPort=8", "-GNumCores=2", "-GCoreLanes=4"]
    os.makedirs(cfg_dir, exist_ok=True)
    with open(os.path.join(cfg_dir, "build.log"), "w") as log:
        result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0, os.path.join(obj, "Vtb")


def sim(binary, test_dir, name, seed, watchdog, pass_no, extra):
    args = [
        binary, f"+test={name}", f"+seed={seed}", f"+pass={pass_no}",
        "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
        f"+watchdog={watchdog}",
        f"+stim={os.path.join(test_dir, 'stim.log')}",
        f"+expect={os.path.join(test_dir, 'expect.log')}",
        f"+obs={os.path.join(test_dir, f'observed{pass_no}.log')}",
    ] + extra
    log_path = os.path.join(test_dir, f"pass{pass_no}.log")
    with open(log_path, "w") as log:
        try:
            subprocess.run(args, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, timeout=900)
        except subprocess.TimeoutExpired:
            log.write("RESULT FAIL wall-clock time-out\n")
    with open(log_path) as log:
        text = log.read()
    return text


def verdict(text):
    for line in text.splitlines():
        if line.startswith("RESULT PASS"):
            return True
    return False


def run_test(binary, cfg_dir, name, seed, watchdog, extra, small, coverage=False):
    test_dir = os.path.join(cfg_dir, f"{name}_s{seed}")
    os.makedirs(test_dir, exist_ok=True)
    for stale in ("stim.log", "expect.log", "observed1.log", "observed2.log", "coverage.dat",
                  "pass1.log", "pass2.log", "model.log"):
        path = os.path.join(test_dir, stale)
        if os.path.exists(path):
            os.remove(path)

    # Only pass 2 keeps its coverage, so every test counts once
    cover = ["+verilator+coverage+file+" + os.devnull] if coverage else []
    sim(binary, test_dir, name, seed, watchdog, 1, extra + cover)
    if not os.path.exists(os.path.join(test_dir, "stim.log")):
        return False, "pass 1 wrote no stim.log"

    model = os.path.join(ROOT, MODEL)
    if not os.path.exists(model):
        return False, f"no model at {MODEL}"
    with open(os.path.join(test_dir, "model.log"), "w") as log:
        command = [sys.executable, model, "stim.log", "expect.log"] + (["--small"] if small else [])
        result = subprocess.run(command, cwd=test_dir, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return False, "model failed, see model.log"
    if not os.path.exists(os.path.join(test_dir, "expect.log")):
        return False, "model wrote no expect.log"

    if coverage:
        cover = ["+verilator+coverage+file+" + os.path.join(test_dir, "coverage.dat")]
    text = sim(binary, test_dir, name, seed, watchdog, 2, extra + cover)
    if verdict(text):
        return True, ""
    first = [l for l in text.splitlines() if l.startswith(("ERROR", "MISMATCH", "RESULT"))]
    return False, first[0] if first else "no result line"


def outputs(path):
    lines = []
    if os.path.exists(path):
        with open(path) as handle:
            lines = [l.strip() for l in handle if l.split(" ", 1)[0] in TWIN_KINDS]
    return lines


def select(args, small):
    # With --both, a named test runs at each size that make test runs it at
    if args.test and args.both:
        sized = SMALL_TESTS if small else [t[0] for t in TESTS if t[0] not in SMALL_ONLY]
        chosen = [t for t in TESTS if t[0] in args.test and t[0] in sized]
    elif args.test:
        chosen = [t for t in TESTS if t[0] in args.test and (small or t[0] not in SMALL_ONLY)]
    elif small:
        chosen = [t for t in TESTS if t[0] in SMALL_TESTS]
    else:
        chosen = [t for t in TESTS if t[0] not in SMALL_ONLY]
    if not args.seed:
        return chosen

    # Every selected test runs once per given seed, with the watchdog of its first entry
    watchdogs = {}
    for name, _, watchdog in chosen:
        watchdogs.setdefault(name, watchdog)
    return [(name, seed, watchdog) for name, watchdog in watchdogs.items() for seed in args.seed]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-t", "--test", action="append", help="test name (repeatable)")
    parser.add_argument("--small", action="store_true", help="two ports of eight channels")
    parser.add_argument("--both", action="store_true",
                        help="full and small size, built side by side and run in one pool")
    parser.add_argument("--seed", type=int, action="append",
                        help="run the selected tests with this seed instead (repeatable)")
    parser.add_argument("--load", help="extra load file of W lines applied after the tables")
    parser.add_argument("--filelist", help="RTL file list (default rtl/cb_snn.f, or "
                        f"{COVERAGE_FILELIST} with --coverage)")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--coverage", action="store_true",
                        help="line and user coverage, one coverage.dat per test")
    parser.add_argument("--build", default="build/tb", help="build folder, relative to the root")
    args = parser.parse_args()
    started = time.time()
    filelist = args.filelist or (COVERAGE_FILELIST if args.coverage else "rtl/cb_snn.f")
    sizes = [False, True] if args.both else [args.small]

    if args.test:
        unknown = set(args.test) - {t[0] for t in TESTS}
        if unknown:
            print("unknown test:", " ".join(sorted(unknown)))
            return 2
        small_only = sorted(set(args.test) & set(SMALL_ONLY)) if sizes == [False] else []
        if small_only:
            print("runs at the small size only, add --small:", " ".join(small_only))
            return 2
        sizes = [small for small in sizes if select(args, small)]
        if not sizes:
            print("no size runs the named tests")
            return 2
    if args.list:
        for small in sizes:
            for name, seed, _ in select(args, small):
                print(name, seed, "small" if small else "full")
        return 0

    # The data of a run counts for make coverage only when it covers the whole selection
    complete = (not args.test and not args.seed and not args.load
                and filelist == COVERAGE_FILELIST)
    digest = source_digest() if args.coverage else None
    folders = {small: os.path.join(ROOT, args.build, "small" if small else "full")
               for small in sizes}
    for small, folder in folders.items():
        os.makedirs(folder, exist_ok=True)
        clear_record(folder)
        for name, seed, _ in select(args, small):
            stale = os.path.join(folder, f"{name}_s{seed}", "coverage.dat")
            if os.path.exists(stale):
                os.remove(stale)
    extra = [f"+load={os.path.abspath(args.load)}"] if args.load else []

    # BUILDS AND TESTS
    # The tests of a size join the pool as soon as its model is built, longest watchdog first,
    # so the long small-size tests run while the full model still compiles.
    threads = max(1, args.jobs // len(sizes))
    results = {}
    futures = {}

    def build_and_queue(small):
        built, binary = build(folders[small], small, threads, filelist, args.coverage)
        print(f"build, {'small' if small else 'full'} size: "
              f"{'done' if built else 'failed'} after {time.time() - started:.0f} s", flush=True)
        for name, seed, watchdog in sorted(select(args, small), key=lambda test: -test[2]):
            if not built:
                results[(small, name, seed)] = (False, "build failed")
                continue
            futures[pool.submit(run_test, binary, folders[small], name, seed, watchdog, extra,
                                small, args.coverage)] = (small, name, seed)
        return built

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = dict(zip(sizes, [pool.submit(build_and_queue, small) for small in sizes]))
        builds = {small: job.result() for small, job in builds.items()}
        for future in concurrent.futures.as_completed(list(futures)):
            results[futures[future]] = future.result()
    for small in sizes:
        if not builds[small]:
            print(f"build failed, see {os.path.relpath(folders[small], ROOT)}/build.log")

    # Twins must deliver the same steps, membranes, records and triggers, model or not
    for small in sizes:
        tests = select(args, small)
        for first, second in TWINS:
            pair = [(n, s) for n, s, _ in tests if n in (first, second)]
            if len(pair) != 2:
                continue
            a = outputs(os.path.join(folders[small], f"{pair[0][0]}_s{pair[0][1]}",
                                     "observed1.log"))
            b = outputs(os.path.join(folders[small], f"{pair[1][0]}_s{pair[1][1]}",
                                     "observed1.log"))
            if not a or a != b:
                ok, reason = results[(small,) + pair[1]]
                note = f"results differ from {first}"
                results[(small,) + pair[1]] = (False, f"{reason}; {note}" if not ok else note)

    # SUMMARY
    total_passed = total_failed = 0
    for small in sizes:
        tests = select(args, small)
        label = " (small)" if small and args.both else ""
        passed = 0
        failed = 0
        known = []
        for name, seed, _ in tests:
            ok, reason = results[(small, name, seed)]
            print(f"{'PASS' if ok else 'FAIL'} {name} seed {seed}{label}" +
                  ("" if ok else f": {reason}"))
            if not ok and (name, "small" if small else "full") in KNOWN_ISSUES:
                known.append(name)
                continue
            passed += ok
            failed += not ok
        for name, seed, _ in tests:
            log_path = os.path.join(folders[small], f"{name}_s{seed}", "pass2.log")
            if os.path.exists(log_path):
                with open(log_path) as log:
                    for line in log:
                        if line.startswith("TARGET "):
                            print(f"{name}{label}: {line[7:].strip()}")
        for name in known:
            print(f"KNOWN ISSUE {name}{label}: "
                  f"{KNOWN_ISSUES[(name, 'small' if small else 'full')]}")
        print(f"{len(known)} known issues")
        summary = f"{passed} passed, {failed} failed"
        print(summary if len(sizes) == 1 else f"{summary}, {'small' if small else 'full'} size")
        total_passed += passed
        total_failed += failed
        if args.coverage:
            data = [os.path.join(folders[small], f"{name}_s{seed}", "coverage.dat")
                    for name, seed, _ in tests]
            write_record(folders[small], digest, complete, summary, failed == 0, data)
    if len(sizes) > 1:
        print(f"run time {time.time() - started:.0f} s")
        print(f"{total_passed} passed, {total_failed} failed")
    return 0 if total_failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
