#!/usr/bin/env python3
"""Gate-level runs of the synthesized netlist: one top-level test in Verilator, a reset check
from X in Icarus, and a check of the cell translation against the PDK's cell models."""

import argparse
import os
import resource
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import run_top  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cells_to_assigns  # noqa: E402

ROOT = run_top.ROOT
PDK = os.environ.get("PDK_ROOT", "")
SRAM_VERILOG = os.path.join(PDK, "ihp-sg13g2/libs.ref/sg13g2_sram/verilog")
STD_VERILOG = os.path.join(PDK, "ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog")
LIBERTY = os.path.join(os.environ.get("FLOW_HOME", ""),
                       "platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib")
FLATTEN = "dv/gls/flatten_netlist.py"
TRANSLATE = "dv/gls/cells_to_assigns.py"

# The C++ compile dominates the build, so the model is compiled without optimization, in four
# units to amortize the class header, which declares every net of the netlist
BUILD_SPEED = [
    "--output-split", "20000", "--output-split-cfuncs", "2000", "--output-groups", "4",
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1",
]

# The bound monitors need the RTL hierarchy, so the netlist run leaves them out
TB_FILES = [
    "dv/tb/cb_tb_pins_if.sv",
    "dv/tb/cb_tb_pkg.sv",
    "dv/tb/cb_tb_tests.sv",
    "dv/tb/tb_cb_snn.sv",
]
RESET_TB = "dv/gls/tb_gls_reset.sv"
CELL_CYCLES = 4000


def sram_models():
    if "CB_SRAMS" not in os.environ:
        raise SystemExit("CB_SRAMS is not set, it comes from syn/srams.mk through make gls")
    names = os.environ["CB_SRAMS"].split()
    files = [os.path.join(SRAM_VERILOG, f"{name}.v") for name in names]
    files += [os.path.join(SRAM_VERILOG, "RM_IHPSG13_1P_core_behavioral_bm_bist.v"),
              os.path.join(SRAM_VERILOG, "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"),
              os.path.join(SRAM_VERILOG, "RM_IHPSG13_2P_core_behavioral_ideal.v")]
    missing = [f for f in files if not os.path.exists(f)]
    if missing:
        raise SystemExit("missing SRAM model: " + " ".join(missing))
    return files


def translate(cfg_dir, netlist):
    """The Verilator build reads the netlist flattened, with short net names, and with every
    standard cell written as its Liberty function. A million small cell instances take more
    memory to elaborate than the same logic as assignments, and the unit hierarchy and its long
    names multiply the C++ that Verilator writes."""
    if not os.path.exists(LIBERTY):
        raise SystemExit(f"missing Liberty file: {LIBERTY}")
    if not os.path.exists(netlist):
        raise SystemExit(f"missing netlist: {netlist}")
    flat = os.path.join(cfg_dir, "cb_snn_flat.v")
    output = os.path.join(cfg_dir, "cb_snn_gl.v")
    with open(os.path.join(cfg_dir, "translate.log"), "w") as log:
        for command in ([FLATTEN, netlist, flat], [TRANSLATE, LIBERTY, flat, output]):
            result = subprocess.run([sys.executable] + command, cwd=ROOT, stdout=log,
                                    stderr=subprocess.STDOUT)
            if result.returncode != 0:
                return False, output
    return True, output


def build_verilator(cfg_dir, gate_netlist, small, jobs, timeout):
    """The netlist has its sizes fixed, but the testbench still takes them as parameters."""
    obj = os.path.join(cfg_dir, "obj")
    sizes = ["-GNumPorts=2", "-GChPerPort=8", "-GNumCores=2", "-GCoreLanes=4"] if small else []
    cmd = [
        "verilator", "--binary", "--timing", "-j", str(jobs),
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
        "-DCB_GLS", "-DFUNCTIONAL", "--x-assign", "unique", "--x-initial", "unique",
    ] + BUILD_SPEED + [
        "-Idv/tb", "--top-module", "tb_cb_snn", "--Mdir", obj, "-o", "Vtb",
        "rtl/pkg/cb_pkg.sv", gate_netlist,
    ] + sram_models() + TB_FILES + sizes
    start = time.monotonic()
    with open(os.path.join(cfg_dir, "build.log"), "w") as log:
        try:
            result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            built = result.returncode == 0
        except subprocess.TimeoutExpired:
            log.write(f"build time-out after {timeout} s\n")
            built = False
    minutes = (time.monotonic() - start) / 60
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1e6
    print(f"Verilator build {'done' if built else 'failed'} in {minutes:.1f} min, "
          f"largest process {peak:.1f} GB")
    return built, os.path.join(obj, "Vtb")


def sim_report(test_dir):
    """Simulated time and wall time of each pass, from Verilator's closing report."""
    for pass_no in (1, 2):
        path = os.path.join(test_dir, f"pass{pass_no}.log")
        if not os.path.exists(path):
            continue
        with open(path) as log:
            lines = [l.strip() for l in log if l.startswith("- Verilator: $finish")]
        report = lines[-1][len("- Verilator: "):] if lines else "no report"
        print(f"{os.path.basename(test_dir)} pass {pass_no}: {report}")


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
        try:
            subprocess.run(["vvp", "-n", binary], cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                           timeout=3600)
        except subprocess.TimeoutExpired:
            return False, "Icarus run time-out"
    with open(log_path) as log:
        text = log.read()
    if run_top.verdict(text):
        return True, ""
    first = [l for l in text.splitlines() if l.startswith(("ERROR", "RESULT"))]
    return False, first[0] if first else "no result line"


def cell_netlist(cells):
    """One instance of every translated cell, inputs on a random bus and clocks on clk."""
    lines = []
    inputs = 0
    outputs = 0
    instances = 0
    for name in sorted(cells):
        cell = cells[name]
        if name.startswith(tuple(f"sg13g2_{p}" for p in cells_to_assigns.PHYSICAL)):
            continue
        pins = []
        for pin, attributes in cell["pins"].items():
            if attributes.get("direction") == "input":
                if pin == "CLK":
                    pins.append((pin, "clk"))
                else:
                    pins.append((pin, f"in_bits[{inputs}]"))
                    inputs += 1
            elif attributes.get("direction") == "output" and "three_state" not in attributes:
                pins.append((pin, f"out_bits[{outputs}]"))
                outputs += 1
        if not any(net.startswith("out_bits") for _, net in pins):
            continue
        instances += 1
        lines.append(f"  {name} u_{name} (")
        lines.append(",\n".join(f"    .{pin}({net})" for pin, net in pins))
        lines.append("  );")
    header = [
        "module cb_gls_cells (clk, in_bits, out_bits);",
        "  input clk;",
        f"  input [{inputs - 1}:0] in_bits;",
        f"  output [{outputs - 1}:0] out_bits;",
    ]
    return "\n".join(header + lines + ["endmodule", ""]), inputs, outputs, instances


def cell_check(cfg_dir):
    """Every cell written as its Liberty function must match the PDK's Verilog model under
    random inputs, so the Verilator run does not rest on the translation alone."""
    work = os.path.join(cfg_dir, "cells")
    os.makedirs(work, exist_ok=True)
    cells = cells_to_assigns.parse(LIBERTY)
    translatable = {}
    translator = cells_to_assigns.Translator(cells)
    for name in cells:
        pins = {p: p for p in cells[name]["pins"]}
        if translator.instance(name, pins, set()) is not None:
            translatable[name] = cells[name]
    text, inputs, outputs, instances = cell_netlist(translatable)
    reference = os.path.join(work, "cells_ref.v")
    translated = os.path.join(work, "cells_gl.v")
    with open(reference, "w") as handle:
        handle.write(text)
    with open(os.path.join(work, "translate.log"), "w") as log:
        result = subprocess.run([sys.executable, TRANSLATE, LIBERTY, reference, translated],
                                cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return False, "cell translation failed, see cells/translate.log"
    with open(translated) as handle:
        body = handle.read().replace("module cb_gls_cells", "module cb_gls_cells_translated")
    with open(translated, "w") as handle:
        handle.write(body)

    bench = os.path.join(work, "tb_cells.v")
    with open(bench, "w") as handle:
        handle.write(CELL_BENCH.format(inputs=inputs, outputs=outputs, cycles=CELL_CYCLES))
    binary = os.path.join(work, "cells.vvp")
    cmd = [
        "iverilog", "-g2012", "-gno-specify", "-o", binary, "-s", "tb_cells",
        os.path.join(STD_VERILOG, "sg13g2_udp.v"), os.path.join(STD_VERILOG, "sg13g2_stdcell.v"),
        reference, translated, bench,
    ]
    with open(os.path.join(work, "build.log"), "w") as log:
        built = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return False, "Icarus build of the cell check failed, see cells/build.log"
    log_path = os.path.join(work, "run.log")
    with open(log_path, "w") as log:
        try:
            subprocess.run(["vvp", "-n", binary], cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                           timeout=600)
        except subprocess.TimeoutExpired:
            return False, "cell check time-out"
    with open(log_path) as log:
        text = log.read()
    if run_top.verdict(text):
        return True, f"{instances} cells"
    first = [l for l in text.splitlines() if l.startswith(("ERROR", "RESULT"))]
    return False, first[0] if first else "no result line"


# Inputs change one at a time while the clock is low, because a latch whose data and enable
# change together is a race in both models. Outputs are compared before each rising edge and
# after it, from the second cycle on and wherever the PDK model's value is known. At time zero
# a translated flop sees no edge on a reset that starts low, while the PDK's table model does.
CELL_BENCH = """`timescale 1ns / 10ps
module tb_cells;
  reg clk = 1'b0;
  reg [{inputs}-1:0] in_bits = '0;
  wire [{outputs}-1:0] reference;
  wire [{outputs}-1:0] translated;
  integer errors = 0;
  integer compared = 0;
  integer cycle;
  integer bit_index;

  cb_gls_cells u_reference (.clk(clk), .in_bits(in_bits), .out_bits(reference));
  cb_gls_cells_translated u_translated (.clk(clk), .in_bits(in_bits), .out_bits(translated));

  task compare(input integer when);
    for (bit_index = 0; bit_index < {outputs}; bit_index = bit_index + 1) begin
      if (reference[bit_index] !== 1'bx && reference[bit_index] !== 1'bz) begin
        compared = compared + 1;
        if (translated[bit_index] !== reference[bit_index]) begin
          errors = errors + 1;
          if (errors <= 10)
            $display("ERROR: output bit %0d is %b, the PDK model gives %b in cycle %0d",
                     bit_index, translated[bit_index], reference[bit_index], when);
        end
      end
    end
  endtask

  initial begin
    for (cycle = 0; cycle < {cycles}; cycle = cycle + 1) begin
      for (bit_index = 0; bit_index < {inputs}; bit_index = bit_index + 1)
        #0.01 in_bits[bit_index] = $random;
      #4 if (cycle > 0) compare(cycle);
      #1 clk = 1'b1;
      #2 if (cycle > 0) compare(cycle);
      #3 clk = 1'b0;
    end
    $display("CELLS %0d output bits compared, %0d mismatches", compared, errors);
    if (errors == 0 && compared > 0) $display("RESULT PASS cell_translation");
    else $display("RESULT FAIL cell_translation");
    $finish;
  end
endmodule
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="synthesized netlist (standard cells)")
    parser.add_argument("--small", action="store_true", help="netlist of the small configuration")
    parser.add_argument("-t", "--test", action="append",
                        help="top-level test, repeatable, by default reset_mid_traffic")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--build", default="build/gls", help="build folder, relative to the root")
    parser.add_argument("--build-timeout", type=int, default=3 * 3600,
                        help="limit of the Verilator build in seconds")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    # The first seed listed for each test
    names = args.test or ["reset_mid_traffic"]
    tests = []
    for name in names:
        listed = [t for t in run_top.TESTS if t[0] == name]
        if not listed:
            print("unknown test:", name)
            return 2
        tests.append(listed[0])
    cfg_dir = os.path.join(ROOT, args.build, "small" if args.small else "full")

    os.makedirs(cfg_dir, exist_ok=True)
    netlist = os.path.abspath(args.netlist)
    results = [("cell translation against the PDK models (Icarus)", cell_check(cfg_dir))]
    translated, gate_netlist = translate(cfg_dir, netlist)
    built = False
    if translated:
        built, binary = build_verilator(cfg_dir, gate_netlist, args.small, args.jobs,
                                        args.build_timeout)
    for name, seed, watchdog in tests:
        if built:
            results.append((f"{name} seed {seed} (Verilator, port results)",
                            run_top.run_test(binary, cfg_dir, name, seed, watchdog,
                                             ["+ports_only"], args.small)))
            sim_report(os.path.join(cfg_dir, f"{name}_s{seed}"))
        else:
            log = "build.log" if translated else "translate.log"
            results.append((f"{name} (Verilator)", (False, f"build failed, see {log}")))
    results.append(("reset from X (Icarus)", reset_check(cfg_dir, netlist, args.small)))

    failed = 0
    for label, (ok, reason) in results:
        print(f"{'PASS' if ok else 'FAIL'} {label}" + ("" if ok else f": {reason}"))
        failed += not ok
    print(f"{len(results) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
