#!/usr/bin/env python3
"""Gate-level runs of the synthesized netlist: one top-level test in Verilator and a reset
check from X in Icarus."""

import argparse
import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import run_top  # noqa: E402

ROOT = run_top.ROOT
PDK = os.environ.get("PDK_ROOT", "")
SRAM_VERILOG = os.path.join(PDK, "ihp-sg13g2/libs.ref/sg13g2_sram/verilog")
STD_VERILOG = os.path.join(PDK, "ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog")

# The bound monitors need the RTL hierarchy, so the netlist run leaves them out
TB_FILES = [
    "dv/tb/cb_tb_pins_if.sv",
    "dv/tb/cb_tb_pkg.sv",
    "dv/tb/cb_tb_tests.sv",
    "dv/tb/tb_cb_snn.sv",
]
RESET_TB = "dv/gls/tb_gls_reset.sv"


def sram_models():
    names = os.environ["CB_SRAMS"].split()
    files = [os.path.join(SRAM_VERILOG, f"{name}.v") for name in names]
    files += [os.path.join(SRAM_VERILOG, "RM_IHPSG13_1P_core_behavioral_bm_bist.v"),
              os.path.join(SRAM_VERILOG, "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"),
              os.path.join(SRAM_VERILOG, "RM_IHPSG13_2P_core_behavioral_ideal.v")]
    missing = [f for f in files if not os.path.exists(f)]
    if missing:
        raise SystemExit("missing SRAM model: " + " ".join(missing))
    return files


def build_verilator(cfg_dir, flat_netlist, jobs):
    obj = os.path.join(cfg_dir, "obj")
    cmd = [
        "verilator", "--binary", "--timing", "-j", str(jobs),
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
        "-DCB_GLS", "-DFUNCTIONAL",
        "--top-module", "tb_cb_snn", "--Mdir", obj, "-o", "Vtb",
        "rtl/pkg/cb_pkg.sv", flat_netlist,
    ] + sram_models() + TB_FILES
    os.makedirs(cfg_dir, exist_ok=True)
    with open(os.path.join(cfg_dir, "build.log"), "w") as log:
        result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0, os.path.join(obj, "Vtb")


def reset_check(cfg_dir, netlist, small):
    """Icarus starts every net at X; the control outputs must be known once reset is low."""
    os.makedirs(cfg_dir, exist_ok=True)
    binary = os.path.join(cfg_dir, "reset.vvp")
    cmd = [
        "iverilog", "-g2012", "-gno-specify", "-DFUNCTIONAL", "-o", binary,
        "-s", "tb_gls_reset",
        os.path.join(STD_VERILOG, "sg13g2_udp.v"), os.path.join(STD_VERILOG, "sg13g2_stdcell.v"),
        netlist, RESET_TB,
    ] + sram_models()
    if small:
        cmd.insert(1, "-Ptb_gls_reset.NumPorts=2")
    with open(os.path.join(cfg_dir, "reset_build.log"), "w") as log:
        built = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return False, "Icarus build failed, see reset_build.log"
    log_path = os.path.join(cfg_dir, "reset.log")
    with open(log_path, "w") as log:
        subprocess.run(["vvp", "-n", binary], cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                       timeout=3600)
    with open(log_path) as log:
        text = log.read()
    if run_top.verdict(text):
        return True, ""
    first = [l for l in text.splitlines() if l.startswith(("ERROR", "RESULT"))]
    return False, first[0] if first else "no result line"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="synthesized netlist (standard cells)")
    parser.add_argument("--flat", required=True, help="the netlist flattened with cell functions")
    parser.add_argument("--small", action="store_true", help="netlist of the small configuration")
    parser.add_argument("-t", "--test", default="reset_mid_traffic")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--build", default="build/gls", help="build folder, relative to the root")
    args = parser.parse_args()

    tests = [t for t in run_top.TESTS if t[0] == args.test]
    if not tests:
        print("unknown test:", args.test)
        return 2
    name, seed, watchdog = tests[0]
    cfg_dir = os.path.join(ROOT, args.build, "small" if args.small else "full")

    results = []
    built, binary = build_verilator(cfg_dir, os.path.abspath(args.flat), args.jobs)
    if built:
        results.append((f"{name} seed {seed} (Verilator, port results)",
                        run_top.run_test(binary, cfg_dir, name, seed, watchdog, ["+ports_only"],
                                         args.small)))
    else:
        results.append((f"{name} (Verilator)", (False, "build failed, see build.log")))
    results.append(("reset from X (Icarus)",
                    reset_check(cfg_dir, os.path.abspath(args.netlist), args.small)))

    failed = 0
    for label, (ok, reason) in results:
        print(f"{'PASS' if ok else 'FAIL'} {label}" + ("" if ok else f": {reason}"))
        failed += not ok
    print(f"{len(results) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
