#!/usr/bin/env python3
import argparse
import json
import os
import re
import subprocess
import sys
from collections import defaultdict

SYN = os.path.dirname(os.path.abspath(__file__))
TOP = "cb_snn"
SCENES = ("slow", "fast")
MISSING = "?"
FIELDS = {"connection": 6, "unmatched": 5, "unused": 5, "pin": 5}


class CrossingError(Exception):
    pass


def read_partitions():
    partitions = {}
    with open(os.path.join(SYN, "units.txt")) as handle:
        for fields in (line.split() for line in handle):
            if fields and not fields[0].startswith("#"):
                with open(os.path.join(SYN, f"config_{fields[0]}.mk")) as config:
                    design = re.findall(r"^export DESIGN_NAME = (\S+)$", config.read(), re.M)
                if len(design) != 1:
                    raise CrossingError(f"config_{fields[0]}.mk has no single DESIGN_NAME")
                partitions[fields[0]] = (design[0], fields[1].split(","))
    return partitions


# ELABORATION
# read_slang cannot blackbox a module with interface ports, so the units of the top level are
# blackboxed after elaboration. Instance caching would name a shared module after one instance.
def elaborate(partitions, build, params):
    wrappers = [design for design, _ in partitions.values()]
    units = [f"*${TOP}." + re.sub(r"[\[\]]", "?", path.replace("#", "*"))
             for _, paths in partitions.values() for path in paths]
    script = os.path.join(build, "connections.ys")
    with open(script, "w") as handle:
        handle.write(
            "read_slang -D SYNTHESIS --keep-hierarchy --disable-instance-caching "
            + " ".join(f"--top {name}" for name in [TOP] + wrappers)
            + "".join(f" -G {param}" for param in params) + " -f rtl/cb_snn.f "
            + " ".join(f"syn/{design}.sv" for design in wrappers) + "\n"
            f"blackbox {' '.join(units)}\nopt_clean\n"
            f"select {' '.join(f'{name} *${name}.*' for name in wrappers)}\n"
            f"write_json -selected {build}/wrappers.json\nselect -clear\n"
            f"hierarchy -top {TOP}\nflatten -noscopeinfo\nopt_clean\n"
            f"write_json {build}/top.json\n")
    if subprocess.run(["yosys", "-q", "-l", f"{build}/connections.log", "-s", script],
                      cwd=os.path.dirname(SYN)).returncode:
        raise CrossingError(f"yosys failed, see {build}/connections.log")
    with open(f"{build}/wrappers.json") as wrapper_file, open(f"{build}/top.json") as top_file:
        return json.load(wrapper_file)["modules"], json.load(top_file)["modules"]


# Input to output paths of every wrapper without a flip-flop, from a flat elaboration with the
# memories mapped to flip-flops, so a combinational read counts and a registered one does not
STATE_CELLS = {"$dff", "$adff", "$sdff", "$sdffe", "$sdffce", "$dffe", "$adffe", "$aldff",
               "$aldffe", "$dffsr", "$dffsre", "$ff", "$dlatch", "$adlatch"}


def through_paths(partitions, build, params):
    paths = {}
    for key, (design, _) in partitions.items():
        script = os.path.join(build, f"through_{key}.ys")
        with open(script, "w") as handle:
            handle.write(f"read_slang -D SYNTHESIS --top {design}"
                         + "".join(f" -G {param}" for param in params)
                         + f" -f rtl/cb_snn.f syn/{design}.sv\nhierarchy -top {design}\n"
                         f"proc\nflatten\nmemory\nopt_clean\nwrite_json {build}/through_{key}.json\n")
        if subprocess.run(["yosys", "-q", "-l", f"{build}/through_{key}.log", "-s", script],
                          cwd=os.path.dirname(SYN)).returncode:
            raise CrossingError(f"yosys failed, see {build}/through_{key}.log")
        with open(f"{build}/through_{key}.json") as handle:
            module = json.load(handle)["modules"][design]
        fanin = defaultdict(list)
        for cell in module["cells"].values():
            if cell["type"] in STATE_CELLS:
                continue
            directions = cell["port_directions"]
            inputs = [bit for port, bits in cell["connections"].items()
                      if directions.get(port) == "input" for bit in bits if isinstance(bit, int)]
            for port, bits in cell["connections"].items():
                if directions.get(port) == "output":
                    for bit in bits:
                        if isinstance(bit, int):
                            fanin[bit] += inputs
        port_of = defaultdict(set)
        for name, info in module["ports"].items():
            if info["direction"] == "input" and name not in ("clk", "rst_n"):
                for bit in info["bits"]:
                    port_of[bit].add(name)
        pairs = set()
        for name, info in module["ports"].items():
            if info["direction"] != "output":
                continue
            seen = {bit for bit in info["bits"] if isinstance(bit, int)}
            stack = list(seen)
            while stack:
                bit = stack.pop()
                pairs |= {(source, name) for source in port_of.get(bit, ())}
                for other in fanin.get(bit, ()):
                    if other not in seen:
                        seen.add(other)
                        stack.append(other)
        paths[key] = pairs
    return paths


def unit_port(cell, port):
    return cell["type"].split("$")[0] + "." + re.sub(r"\[\d+\]", "[#]", port)


# Bits of a module that reach a cell input or an output, followed down the hierarchy
def used_bits(modules, name):
    module = modules[name]
    used = {bit for port in module["ports"].values() if port["direction"] == "output"
            for bit in port["bits"]}
    for cell in module["cells"].values():
        inner = modules.get(cell["type"])
        inner_used = used_bits(modules, cell["type"]) if inner else set()
        for port, bits in cell["connections"].items():
            if inner is None and cell["port_directions"][port] != "output":
                used |= set(bits)
            elif inner and inner["ports"][port]["direction"] == "input":
                used |= {bit for bit, own in zip(bits, inner["ports"][port]["bits"])
                         if own in inner_used}
    return used


# WRAPPER PORTS
# A unit port takes the flat port that shares bits with it. A unit output that only repeats
# another output (the binner's stat.backlog is its desc.backlog) takes that one's port.
def wrapper_ports(design, modules):
    module = modules[design]
    owner = {bit: port for port, info in module["ports"].items() for bit in info["bits"]}
    flat = defaultdict(set)
    unused = set()
    for cell_name, cell in module["cells"].items():
        inner = modules.get(cell["type"])
        if inner is None:
            raise CrossingError(f"{design} has logic outside its units ({cell_name})")
        used = used_bits(modules, cell["type"])
        for port, info in inner["ports"].items():
            name = unit_port(cell, port)
            flat[name] |= {owner[bit] for bit in cell["connections"].get(port, [])
                           if isinstance(bit, int) and bit in owner}
            if info["direction"] == "input" and not used & set(info["bits"]):
                unused.add(name)
        outputs = [(port, info["bits"]) for port, info in inner["ports"].items()
                   if info["direction"] == "output"]
        for port, bits in outputs:
            for other, other_bits in outputs:
                if (other != port and not flat[unit_port(cell, port)]
                        and all(isinstance(bit, int) for bit in bits)
                        and set(bits) <= set(other_bits)):
                    flat[unit_port(cell, port)] = set(flat[unit_port(cell, other)])
    if any(len(ports) > 1 for ports in flat.values()):
        raise CrossingError(f"{design} maps a unit port to several ports")
    for port in set(module["ports"]) - set().union(*flat.values()):
        raise CrossingError(f"{design} port {port} reaches no unit port")
    directions = {port: info["direction"] for port, info in module["ports"].items()}
    return {name: ports.pop() for name, ports in flat.items() if ports}, unused, directions


# TOP LEVEL
def derive(partitions, wrapper_modules, top_modules, through):
    flat, unused, directions = {}, {}, {}
    for key, (design, _) in partitions.items():
        flat[key], unused[key], directions[key] = wrapper_ports(design, wrapper_modules)
    patterns = [(key, re.compile(r"(\d+)".join(map(re.escape, path.split("#"))) + "$"))
                for key, (_, paths) in partitions.items() for path in paths]
    drivers = defaultdict(list)
    loads = defaultdict(list)
    top = top_modules[TOP]
    for name, info in top["ports"].items():
        for bit in info["bits"]:
            (drivers if info["direction"] == "input" else loads)[bit].append(("pin", name))
    for cell_name, cell in top["cells"].items():
        keys = [(key, match.groups()) for key, pattern in patterns
                for match in [pattern.match(cell_name)] if match]
        # The first line of units.txt that matches takes the instance
        if not keys or "blackbox" not in top_modules.get(cell["type"], {}).get(
                "attributes", {}):
            raise CrossingError(f"{cell_name} ({cell['type']}) of the top level is in no "
                                "partition")
        for port, bits in cell["connections"].items():
            name = unit_port(cell, port)
            end = ("unit", keys[0][0], keys[0], name, flat[keys[0][0]].get(name))
            for bit in bits:
                (drivers if cell["port_directions"][port] == "output" else loads)[bit].append(end)

    records = set()
    for bit in set(drivers) | set(loads):
        if len(drivers[bit]) > 1:
            raise CrossingError(f"a net of the top level has several drivers: {drivers[bit]}")
        source = (drivers[bit] or [("open",)])[0]
        for sink in loads[bit]:
            if sink[0] == "pin" and source[0] != "unit":
                raise CrossingError(f"top-level output {sink[1]} is not driven by a unit")
            elif sink[0] == "pin":
                records.add(("pin", source[1], source[4] or "-", sink[1], "output"))
            elif source[0] == "pin":
                records.add(("pin", sink[1], sink[4] or "-", source[1], "input"))
            elif source[0] == "open" or source[2] == sink[2]:
                continue
            elif sink[4] is None and sink[3] not in unused[sink[1]]:
                raise CrossingError(f"{sink[1]} ties {sink[3]}, which its unit reads")
            elif sink[4] is None:
                records.add(("unused", source[1], source[4] or "-", sink[1], sink[3]))
            elif source[4] is None:
                records.add(("unmatched", source[1], source[3], sink[1], sink[4]))
            else:
                records.add(("connection", source[1], source[4], sink[1], sink[4]))

    # Every wrapper port must be on a connection or a pin, so one that is tied or unloaded at
    # the top level fails as well
    covered = {(r[1], r[2]) for r in records if r[0] in ("connection", "unused", "pin")}
    covered |= {(r[3], r[4]) for r in records if r[0] in ("connection", "unmatched")}
    for key, port in sorted({(k, port) for k in partitions for port in directions[k]} - covered):
        raise CrossingError(f"port {port} of {key} is on no connection and no pin")

    # Both ends of every connection must have the same time in the SDC, a crossing time or the
    # port time, and every crossing port of the SDC must be on a connection
    with open(os.path.join(SYN, "constraint.sdc")) as handle:
        sdc = handle.read()
    block = re.search(r"^set crossings \{(.*?)^\}", sdc, re.S | re.M)
    port_time = re.findall(r"^set port_time (\S+)$", sdc, re.M)
    if len(port_time) != 1:
        raise CrossingError("constraint.sdc sets no single port_time")
    keys = {design: key for key, (design, _) in partitions.items()}
    times = {}
    for design, body in re.findall(r"(\S+)\s*\{([^{}]*)\}", block.group(1) if block else ""):
        fields = body.split()
        if len(fields) % 4:
            raise CrossingError(f"constraint.sdc: {design} has an entry without four fields")
        for port, direction, fraction, earliest in zip(*[iter(fields)] * 4):
            if design not in keys or directions[keys[design]].get(port) != direction:
                raise CrossingError(f"constraint.sdc: {design} has no {direction} port {port}")
            times[(keys[design], port)] = (float(fraction), earliest)
    # A path through a partition in one cycle needs a later time at its output than at its input
    default = (float(port_time[0]), "-")
    for key, pairs in sorted(through.items()):
        for source, sink in sorted(pairs):
            start, end = (times.get((key, port), default)[0] for port in (source, sink))
            if end <= start:
                raise CrossingError(f"{key} reaches {sink} from {source} in one cycle, and the "
                                    f"SDC leaves it no time ({start} to {end})")
    result, mismatches = [], []
    for record in sorted(records):
        if record[0] == "connection":
            ends = [times.get((record[1], record[2])), times.get((record[3], record[4]))]
            if (ends[0] or default) != (ends[1] or default):
                mismatches.append(f"{' '.join(record[1:])} at {ends[0] or default} and "
                                  f"{ends[1] or default}")
            record += (str((ends[0] or ends[1] or ("-",))[0]),)
        result.append(record)
    if mismatches:
        raise CrossingError("the SDC times these connections differently at their two ends:\n  "
                            + "\n  ".join(mismatches))
    ends = {(r[i], r[i + 1]) for r in result if r[0] == "connection" for i in (1, 3)}
    if not times or set(times) - ends:
        raise CrossingError(f"SDC crossing ports on no connection: {sorted(set(times) - ends)}")
    return result


# PORT FIGURES
def read_figures(path):
    figures = {"ports": {}, "throughs": defaultdict(list), "slacks": {}}
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    if lines and lines[0][0] == "missing":
        return {"status": " ".join(lines[0][1:]).strip("{}")}
    for fields in lines:
        try:
            values = [None if text == "-" else float(text) for text in fields[4:]]
            if fields[0] in ("design", "netlist", "period") and len(fields) == 2:
                figures[fields[0]] = fields[1]
            elif fields[0] == "slack" and len(fields) == 4 and fields[1] in SCENES:
                figures["slacks"][(fields[1], fields[2])] = float(fields[3])
            elif fields[0] == "port" and len(fields) == 6 and fields[3] in SCENES:
                figures["ports"][tuple(fields[1:4])] = values
            elif fields[0] == "through" and len(fields) == 6 and fields[3] in SCENES:
                figures["throughs"][fields[3]].append(fields[1:3] + values)
            elif fields != ["end"]:
                raise ValueError
        except ValueError:
            raise CrossingError(f"cannot parse '{' '.join(fields)}' in {path}")
    if ["end"] not in lines or len(figures["slacks"]) != 4 or "period" not in figures:
        return {"status": "port figures are incomplete"}
    return dict(figures, status="timed", period=float(figures["period"]))


# PATHS ACROSS PARTITIONS
# A figure is a time, None without a path, or MISSING when a partition on the way was not timed.
# Arrivals at outputs move forward through a partition's through delays, allowed arrivals at
# inputs move back. Setup takes the latest of both and hold the earliest.
class Timing:
    def __init__(self, info, records):
        self.info = info
        self.ends = defaultdict(list)
        for r in records:
            if r[0] in ("connection", "unmatched"):
                self.ends[(True, r[3], r[4])].append((r[1], r[2]) if r[0] == "connection" else None)
            if r[0] == "connection":
                self.ends[(False, r[1], r[2])].append((r[3], r[4]))
        self.missing = set()
        self.active = set()

    def figure(self, key, port, scene, late, forward):
        figures = self.info[key]
        if figures["status"] != "timed":
            self.missing.add(f"{key} missing")
            return MISSING, False
        own = (port, "output" if forward else "input", scene)
        if own not in figures["ports"]:
            raise CrossingError(f"{key} has no figures for {own[1]} {port}")
        result, through = figures["ports"][own][0 if late else 1], False
        later = late == forward
        for source, target, longest, shortest in figures["throughs"][scene]:
            delay = longest if late else shortest
            if (target if forward else source) != port or delay is None:
                continue
            values = [self.follow(end, scene, late, forward)
                      for end in self.ends[(forward, key, source if forward else target)]]
            if MISSING in values + [result]:
                result = MISSING
                continue
            values = [value for value in values if value is not None]
            if values:
                value = (max(values) if later else min(values)) + (delay if forward else -delay)
                if result is None or (value > result if later else value < result):
                    result, through = value, True
        return result, through

    def follow(self, end, scene, late, forward):
        if end is None:
            self.missing.add("a driver that no layout carries")
            return MISSING
        if (end, scene, late, forward) in self.active:
            raise CrossingError(f"combinational loop through {end[0]} {end[1]}")
        self.active.add((end, scene, late, forward))
        value = self.figure(*end, scene, late, forward)[0]
        self.active.discard((end, scene, late, forward))
        return value


# REPORT
def report(records, directory, given):
    keys = sorted({r[i] for r in records if r[0] in ("connection", "unmatched") for i in (1, 3)})
    info = {}
    print("partitions:")
    for key in keys + sorted(set(given) - set(keys)):
        path = os.path.join(directory, f"{key}.txt")
        if key not in given:
            info[key] = {"status": "not given"}
        elif not os.path.exists(path):
            info[key] = {"status": f"timing run failed, see {key}.log"}
        else:
            info[key] = read_figures(path)
        figures = info[key]
        if figures["status"] != "timed":
            print(f"  {key:<7} MISSING  {figures['status']}")
            continue
        slacks = ", ".join(f"{check} {scene} {figures['slacks'][(scene, check)]:+.3f}"
                           for check in ("setup", "hold") for scene in SCENES)
        print(f"  {key:<7} timed    {slacks} ns at {figures['period']:.3f} ns, "
              f"{figures['design']}\n           {figures['netlist']}")
    if len({figures["period"] for figures in info.values() if "period" in figures}) > 1:
        raise CrossingError("the partitions were timed at different periods")

    timing = Timing(info, records)
    counts = defaultdict(int)
    pairs = defaultdict(lambda: {"count": 0, "setup": None, "hold": None})
    print("\nconnections, slack in ns, * through another connection, ? not timed:")
    columns = [f"{check} {scene}" for check in ("setup", "hold") for scene in SCENES]
    print(f"  {'driver':<28} {'receiver':<28} {'SDC':>5} "
          + " ".join(f"{column:>11}" for column in columns) + "  result")
    for r in (r for r in records if r[0] in ("connection", "unmatched")):
        timing.missing = set()
        texts, slacks = [], []
        for late in (True, False):
            for scene in SCENES:
                if r[0] == "unmatched":
                    timing.missing.add(f"no {r[1]} port for {r[2]}")
                    arrival, early = MISSING, False
                else:
                    arrival, early = timing.figure(r[1], r[2], scene, late, True)
                allowed, through = timing.figure(r[3], r[4], scene, late, False)
                if MISSING in (arrival, allowed):
                    slack, text = MISSING, MISSING
                elif None in (arrival, allowed):
                    slack, text = None, "-"
                else:
                    slack = allowed - arrival if late else arrival - allowed
                    text = f"{slack:+.3f}{'*' if early or through else ''}"
                slacks.append(slack)
                texts.append(text)
        if MISSING in slacks:
            result = "not timed, " + ", ".join(sorted(timing.missing))
        elif slacks == [None] * 4:
            result = "no path"
        else:
            result = "FAIL" if min(s for s in slacks if s is not None) < 0 else "fit"
        counts[result.split(",")[0].lower()] += 1
        crossing = r[5] if r[0] == "connection" else "-"
        print(f"  {r[1] + ' ' + r[2]:<28} {r[3] + ' ' + r[4]:<28} {crossing:>5} "
              + " ".join(f"{text:>11}" for text in texts) + f"  {result}")
        pair = pairs[(r[1], r[3])]
        pair["count"] += 1
        for check, values in (("setup", slacks[:2]), ("hold", slacks[2:])):
            for value in values:
                if value not in (None, MISSING) and (not pair[check] or value < pair[check][0]):
                    pair[check] = (value, r[2])

    print("\npartition pairs, worst slack in ns at either corner:")
    for (driver, receiver), pair in sorted(pairs.items()):
        worst = [f"{check} {pair[check][0]:+.3f} ({pair[check][1]})" if pair[check]
                 else f"{check} -" for check in ("setup", "hold")]
        print(f"  {driver + ' to ' + receiver:<18} {pair['count']:>3} connections, "
              + ", ".join(worst))
    kinds = [r[0] for r in records]
    print(f"\nnot timed here: {kinds.count('pin')} top-level pins and {kinds.count('unused')} "
          "connections into unit ports that the wrapper ties off (see connections.txt)\n"
          f"connections: {counts['fit']} fit, "
          f"{counts['fail']} fail, {counts['no path']} with no timing path, "
          f"{counts['not timed']} not timed")
    failed = counts["fail"] or counts["not timed"] or any(
        figures["status"] != "timed" for figures in info.values())
    print("crossing check FAILED" if failed else "crossing check passed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="timing of the connections between partitions")
    parser.add_argument("mode", choices=("connections", "report"))
    parser.add_argument("--connections", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--given", default="")
    parser.add_argument("-G", dest="params", action="append", default=[])
    args = parser.parse_args()
    try:
        if args.mode == "connections":
            build = os.path.abspath(args.dir)
            os.makedirs(build, exist_ok=True)
            partitions = read_partitions()
            records = derive(partitions, *elaborate(partitions, build, args.params),
                             through_paths(partitions, build, args.params))
            with open(args.connections, "w") as handle:
                handle.writelines(" ".join(record) + "\n" for record in records)
            kinds = [r[0] for r in records]
            print(", ".join(f"{kinds.count(kind)} {kind}" for kind in FIELDS))
            return 0
        with open(args.connections) as handle:
            records = [line.split() for line in handle if line.strip()]
        for r in records:
            if len(r) != FIELDS.get(r[0]):
                raise CrossingError(f"cannot parse '{' '.join(r)}' in {args.connections}")
        return report(records, args.dir, args.given.split())
    except (CrossingError, OSError, json.JSONDecodeError) as error:
        print(f"crossing.py: {error}\ncrossing check FAILED")
        return 1


if __name__ == "__main__":
    sys.exit(main())
