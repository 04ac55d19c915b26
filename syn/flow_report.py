#!/usr/bin/env python3
"""Figures read from the flow's reports: unit area from a hierarchical synthesis statistic
(area) and the layout figures of flow work folders (layout). A missing report, section or
line that cannot be parsed is an error."""

import argparse
import glob
import json
import os
import re
import sys


class ReportError(Exception):
    pass


# AREA
UNIT_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "units.txt")


def read_units():
    """Area rows from the unit list: module patterns of index 0 of every instance path."""
    units = []
    with open(UNIT_FILE) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) < 3:
                raise ReportError(f"units.txt: cannot parse '{line.strip()}'")
            paths = fields[1].split(",")
            units.append((" ".join(fields[2:]),
                          [r"\." + re.escape(p.replace("#", "0")) + "$" for p in paths]))
    if not units:
        raise ReportError("units.txt lists no unit")
    return units + [("whole design", [r"^cb_snn$"])]


ITEM = re.compile(r"^\s+(\d+)\s+(\S+)\s{3}(\S+)$")


def read_stat(path):
    modules = {}
    name = None
    group = None
    with open(path) as handle:
        for line in handle:
            header = re.match(r"^=== (.+) ===$", line.strip())
            if header:
                name = header.group(1)
                group = None
                if name != "design hierarchy":
                    modules[name] = {"cells": {}, "submodules": {}}
                else:
                    name = None
                continue
            if name is None:
                continue
            fields = line.split()
            if len(fields) == 3 and fields[2] in ("cells", "submodules"):
                group = fields[2]
                continue
            item = ITEM.match(line)
            if item and group:
                modules[name][group][item.group(3)] = (int(item.group(1)), item.group(2))
            elif item:
                raise ReportError(f"{os.path.basename(path)}: item outside a group: {line.strip()}")
    if not modules:
        raise ReportError(f"{os.path.basename(path)} has no module section")
    return modules


def cell_areas():
    """The statistic rounds areas to three digits, so areas come from the Liberty files."""
    libs = [os.path.join(os.environ["FLOW_HOME"], "platforms", "ihp-sg13g2", "lib",
                         "sg13g2_stdcell_typ_1p20V_25C.lib")]
    sram = os.path.join(os.environ["PDK_ROOT"], "ihp-sg13g2", "libs.ref", "sg13g2_sram", "lib")
    libs += [os.path.join(sram, f"{m}_typ_1p20V_25C.lib") for m in os.environ["CB_SRAMS"].split()]
    areas = {}
    for lib in libs:
        with open(lib) as handle:
            text = handle.read()
        pattern = r'\bcell\s*\(\s*"?(\w+)"?\s*\)'
        starts = [(m.start(), m.group(1)) for m in re.finditer(pattern, text)]
        for index, (start, cell) in enumerate(starts):
            end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
            match = re.search(r"\barea\s*:\s*([0-9.]+)", text[start:end])
            if match:
                areas[cell] = float(match.group(1))
    return areas


def totals(modules, name, memo, areas):
    if name in memo:
        return memo[name]
    if name not in modules:
        raise ReportError(f"no statistic for module {name}")
    result = {"cells": 0, "buffers": 0, "flops": 0, "area": 0.0, "macros": 0, "macro_area": 0.0}
    for cell, (count, _) in modules[name]["cells"].items():
        if cell not in areas:
            raise ReportError(f"no Liberty area for {cell}")
        area = count * areas[cell]
        if cell.startswith("RM_IHPSG13_"):
            result["macros"] += count
            result["macro_area"] += area
        elif cell.startswith("sg13g2_"):
            result["cells"] += count
            result["area"] += area
            if re.match(r"sg13g2_s?df", cell):
                result["flops"] += count
            elif cell.startswith("sg13g2_buf_"):
                result["buffers"] += count
        else:
            raise ReportError(f"unknown cell type {cell} in {name}")
    for sub, (count, _) in modules[name]["submodules"].items():
        part = totals(modules, sub, memo, areas)
        for key in result:
            result[key] += count * part[key]
    memo[name] = result
    return result


def area(args):
    modules = read_stat(args.stat)
    memo = {}
    areas = cell_areas()
    rows = []
    for unit, patterns in read_units():
        names = [m for m in modules for p in patterns if re.search(p, m.replace("\\", ""))]
        if len(names) != len(patterns):
            raise ReportError(f"{unit}: expected {len(patterns)} kept modules, found {names}")
        parts = [totals(modules, n, memo, areas) for n in names]
        rows.append((unit, {k: sum(p[k] for p in parts) for k in parts[0]}))
    print(f"{'unit':<26} {'cells':>8} {'buffers':>8} {'flops':>7} {'cell um2':>11} "
          f"{'macros':>6} {'macro um2':>10}")
    for unit, row in rows:
        print(f"{unit:<26} {row['cells']:>8} {row['buffers']:>8} {row['flops']:>7} "
              f"{row['area']:>11.0f} {row['macros']:>6} {row['macro_area']:>10.0f}")
    return 0


# LAYOUT
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")


def sdc_period():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "constraint.sdc")
    with open(path) as handle:
        match = re.search(r"^set clk_period ([0-9.]+)$", handle.read(), re.MULTILINE)
    if not match:
        raise ReportError("constraint.sdc sets no clk_period")
    return float(match.group(1))


def read_json(path):
    if not os.path.isfile(path):
        raise ReportError(f"no {os.path.basename(path)}")
    with open(path) as handle:
        return json.load(handle)


def metric(data, name, key):
    if key not in data:
        raise ReportError(f"{name} has no {key}")
    return data[key]


def corner_slack(path, period):
    if not os.path.isfile(path):
        raise ReportError("no 6_corner_slack.rpt, so the final timing was not reported")
    periods = {}
    slack = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if len(fields) >= 3 and fields[2] == "ERROR":
                raise ReportError(f"6_corner_slack.rpt: {line.strip()}")
            try:
                if len(fields) != 3:
                    raise ValueError
                if fields[0] == "period":
                    periods[fields[1]] = float(fields[2])
                elif fields[0] in CHECKS and fields[1] in CORNERS:
                    slack[(fields[0], fields[1])] = float(fields[2])
                else:
                    raise ValueError
            except ValueError:
                raise ReportError(f"6_corner_slack.rpt: cannot parse '{line.strip()}'")
    if not periods or any(abs(value - period) > 1e-6 for value in periods.values()):
        raise ReportError(f"6_corner_slack.rpt: clock periods {periods}, expected {period} ns")
    for check in CHECKS:
        for corner in CORNERS:
            if (check, corner) not in slack:
                raise ReportError(f"6_corner_slack.rpt has no {check} slack at {corner}")
    return slack


def drc_count(path):
    """Violations listed in the detailed router's final report, one 'violation type' each."""
    if not os.path.isfile(path):
        raise ReportError("no 5_route_drc.rpt")
    with open(path) as handle:
        return sum(1 for line in handle if line.strip().startswith("violation type"))


def log_errors(path):
    """The flow stops on an unrouted or open net with an error in the stage log."""
    if not os.path.isfile(path):
        raise ReportError(f"no {os.path.basename(path)}")
    with open(path, errors="replace") as handle:
        text = handle.read()
    errors = [line for line in text.splitlines() if line.startswith(("[ERROR", "Error"))]
    if errors:
        raise ReportError(f"{os.path.basename(path)}: {errors[0].strip()}")
    return text


# PORT DELAYS
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(-?\d+):(-?\d+)\]\s*)?(\\?\S+?)\s*;$")
COMMANDS = {"input": ("set_input_delay",), "output": ("set_output_delay",),
            "inout": ("set_input_delay", "set_output_delay")}


def netlist_ports(path, design):
    """Port bits and their direction from the header of the top module."""
    if not os.path.isfile(path):
        raise ReportError(f"no {os.path.basename(path)}")
    ports = {}
    found = False
    with open(path, errors="replace") as handle:
        for line in handle:
            if not found:
                found = re.match(rf"^module {re.escape(design)}\s*\(", line) is not None
                continue
            match = DECLARATION.match(line)
            if match:
                direction, left, right, name = match.groups()
                name = name.lstrip("\\")
                if left is None:
                    ports[name] = direction
                    continue
                low, high = sorted((int(left), int(right)))
                ports.update({f"{name}[{bit}]": direction for bit in range(low, high + 1)})
            elif re.match(r"^\s*(input|output|inout)\b", line):
                raise ReportError(f"{os.path.basename(path)}: cannot parse '{line.strip()}'")
            elif ports or line.startswith("endmodule"):
                break
    if not ports:
        raise ReportError(f"{os.path.basename(path)} declares no port of {design}")
    return ports


def port_delays(results, period):
    """Every port but the clock needs its own -min and -max delay in the layout's SDC."""
    path = os.path.join(results, "6_final.sdc")
    if not os.path.isfile(path):
        raise ReportError("no 6_final.sdc")
    with open(path) as handle:
        lines = handle.read().replace("\\\n", " ").splitlines()
    design = None
    clocks = set()
    delays = {}
    for line in lines:
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        ports = [name for group in re.findall(r"get_ports \{([^}]*)\}", line)
                 for name in group.split()]
        if fields[0] == "current_design" and len(fields) == 2:
            design = fields[1]
        elif fields[0] == "create_clock":
            match = re.search(r" -period ([0-9.]+)(\s|$)", line)
            if not match:
                raise ReportError(f"6_final.sdc: cannot parse '{line.strip()}'")
            if abs(float(match.group(1)) - period) > 1e-6:
                raise ReportError(f"6_final.sdc: clock period {match.group(1)} ns, "
                                  f"expected {period} ns")
            clocks.update(ports)
        elif fields[0] in ("set_input_delay", "set_output_delay"):
            if not ports:
                raise ReportError(f"6_final.sdc: cannot parse '{line.strip()}'")
            for port in ports:
                delays.setdefault((fields[0], port), set()).update(
                    bound for bound in ("min", "max") if f"-{bound}" in fields)
    if design is None:
        raise ReportError("6_final.sdc has no current_design")
    if not clocks:
        raise ReportError("6_final.sdc has no clock on a port")

    missing = []
    for port, direction in netlist_ports(os.path.join(results, "6_final.v"), design).items():
        if port in clocks:
            continue
        for command in COMMANDS[direction]:
            for bound in ("min", "max"):
                if bound not in delays.get((command, port), set()):
                    missing.append(f"{port} ({command} -{bound})")
    if missing:
        raise ReportError(f"6_final.sdc lacks {len(missing)} port delays, "
                          f"{' '.join(missing[:5])}{' ...' if len(missing) > 5 else ''}")


def last_stage(work):
    logs = sorted(glob.glob(os.path.join(work, "logs", "*", "*", "base", "[0-9]_*.log")))
    if not logs:
        return "did not run, no stage log"
    return f"did not finish, the last stage log is {os.path.basename(logs[-1])}"


def design(work, period):
    finals = glob.glob(os.path.join(work, "logs", "*", "*", "base", "6_report.json"))
    if not finals:
        raise ReportError(last_stage(work))
    if len(finals) != 1:
        raise ReportError(f"{len(finals)} final reports")
    logs = os.path.dirname(finals[0])
    platform, name = logs.split(os.sep)[-3:-1]
    reports = os.path.join(work, "reports", platform, name, "base")
    results = os.path.join(work, "results", platform, name, "base")

    log_errors(os.path.join(logs, "5_2_route.log"))
    if "Falling back to global route-based estimates" in log_errors(
            os.path.join(logs, "6_report.log")):
        raise ReportError("final timing used global-route estimates, not extraction")
    if not os.path.isfile(os.path.join(results, "6_final.spef")):
        raise ReportError("no 6_final.spef, so the final timing has no extracted parasitics")
    if not os.path.isfile(os.path.join(results, "6_final.gds")):
        raise ReportError("no 6_final.gds, so the run stopped after the final report")
    port_delays(results, period)

    final = read_json(finals[0])
    route = read_json(os.path.join(logs, "5_2_route.json"))
    drc = int(metric(route, "5_2_route.json", "detailedroute__route__drc_errors"))
    listed = drc_count(os.path.join(reports, "5_route_drc.rpt"))
    if listed != drc:
        raise ReportError(f"5_route_drc.rpt lists {listed} violations, 5_2_route.json {drc}")
    row = {
        "design": name,
        "cells": int(metric(final, "6_report.json", "finish__design__instance__count__stdcell")),
        "core_area": float(metric(final, "6_report.json", "finish__design__core__area")),
        "utilization": float(metric(final, "6_report.json",
                                    "finish__design__instance__utilization")),
        "drc": drc,
        "antenna": int(metric(route, "5_2_route.json",
                              "detailedroute__antenna__violating__nets")),
    }
    row.update(corner_slack(os.path.join(reports, "6_corner_slack.rpt"), period))

    # The corner report takes the first path group's worst path, so it is checked against the
    # worst slack of all groups
    for check in CHECKS:
        worst = float(metric(final, "6_report.json", f"finish__timing__{check}__ws"))
        corners = min(row[(check, corner)] for corner in CORNERS)
        if worst < corners - 0.001:
            raise ReportError(f"worst {check} slack {worst:.3f} ns in 6_report.json, "
                              f"{corners:.3f} ns in 6_corner_slack.rpt")
    return row


def signed_off(row):
    slack = [row[(check, corner)] for check in CHECKS for corner in CORNERS]
    return row["drc"] == 0 and row["antenna"] == 0 and min(slack) >= 0


def layout(args):
    period = args.period if args.period else sdc_period()
    rows = []
    failed = False
    for work in args.work:
        try:
            rows.append(design(work, period))
        except (ReportError, OSError, ValueError) as error:
            print(f"FAIL {work}: {error}")
            failed = True
    print(f"{'design':<22} {'cells':>7} {'core um2':>9} {'util':>6} {'setup slow':>10} "
          f"{'hold slow':>9} {'setup fast':>10} {'hold fast':>9} {'DRC':>5} {'antenna':>7} sign-off")
    for row in rows:
        print(f"{row['design']:<22} {row['cells']:>7} {row['core_area']:>9.0f} "
              f"{row['utilization'] * 100:>5.1f}% {row[('setup', 'slow')]:>10.3f} "
              f"{row[('hold', 'slow')]:>9.3f} {row[('setup', 'fast')]:>10.3f} "
              f"{row[('hold', 'fast')]:>9.3f} {row['drc']:>5} {row['antenna']:>7} "
              f"{'met' if signed_off(row) else 'not met'}")
    print(f"clock period {period} ns, slack in ns after extraction, DRC and antenna nets left "
          f"after detailed routing")
    missed = [row["design"] for row in rows if not signed_off(row)]
    if missed:
        print(f"FAIL not met: {' '.join(missed)}")
    return 1 if failed or missed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    stat = sub.add_parser("area", help="area per unit from a hierarchical synth_stat.txt")
    stat.add_argument("stat")
    work = sub.add_parser("layout", help="layout figures of flow work folders")
    work.add_argument("--period", type=float, help="clock period in ns, from the SDC if not given")
    work.add_argument("work", nargs="+")
    args = parser.parse_args()
    try:
        return area(args) if args.command == "area" else layout(args)
    except (ReportError, OSError) as error:
        print(f"error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
