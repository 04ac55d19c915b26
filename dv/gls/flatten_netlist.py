#!/usr/bin/env python3
"""Flatten the unit hierarchy of a synthesized netlist, keeping cells and macros as instances."""

import argparse
import re
import sys
import tempfile

MODULE = re.compile(r'^module\s+(\\\S+|\w+)\s*\((.*)\);\s*$')
DECLARATION = re.compile(r'^\s*(input|output|inout|wire|reg)\s*(?:\[(\d+):(\d+)\])?\s*'
                         r'(\\\S+|[A-Za-z_][\w$]*)\s*;\s*$')
INSTANCE = re.compile(r'^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$')
CONNECTION = re.compile(r'^\s*\.(\\\S+|\w+)\s*\((.*)\),?\s*$')
ASSIGN = re.compile(r'^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;\s*$')
TOKEN = re.compile(r"\s*(\d+'[bhdBHD][0-9a-fA-FxXzZ_]+|\\\S+|[A-Za-z_][\w$]*|\[\d+(?::\d+)?\]"
                   r"|[{},])")


def plain(name):
    return name[1:] if name.startswith("\\") else name


class Module:

    def __init__(self, name, ports):
        self.name = name
        self.ports = [plain(p.strip()) for p in ports.split(",") if p.strip()]
        self.ranges = {}  # name to (msb, lsb), or None for a single bit
        self.directions = {}
        self.cells = []  # type, {pin: expression}
        self.assigns = []


def parse(path):
    modules = {}
    module = None
    block = None
    header = ""
    with open(path) as handle:
        for line in handle:
            stripped = line.strip()
            if not stripped or stripped.startswith(("(*", "/*", "//")):
                continue

            # Long port lists of a module header are split over lines
            if module is None:
                if stripped.startswith("module ") or header:
                    header += " " + stripped
                if header.endswith(");"):
                    match = MODULE.match(header.strip())
                    if not match:
                        raise SystemExit(f"cannot read module header: {header[:80]}")
                    module = Module(plain(match.group(1)), match.group(2))
                    modules[module.name] = module
                    header = ""
                continue
            if block is not None:
                if stripped == ");":
                    module.cells.append(block)
                    block = None
                    continue
                match = CONNECTION.match(line)
                if not match:
                    raise SystemExit(f"unexpected connection in {module.name}: {stripped}")
                block[1][plain(match.group(1))] = match.group(2).strip()
                continue
            if stripped == "endmodule":
                module = None
                continue
            match = DECLARATION.match(line)
            if match:
                kind, msb, lsb, name = match.groups()
                name = plain(name)
                module.ranges[name] = (int(msb), int(lsb)) if msb is not None else None
                if kind != "wire" and kind != "reg":
                    module.directions[name] = kind
                continue
            match = ASSIGN.match(line)
            if match:
                module.assigns.append((match.group(1), match.group(2)))
                continue
            match = INSTANCE.match(line)
            if match:
                block = (plain(match.group(1)), {})
                continue
            raise SystemExit(f"unexpected line in {module.name}: {stripped}")
    return modules


def bits_of(range_):
    """Bit indices from the most significant down."""
    if range_ is None:
        return [None]
    msb, lsb = range_
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def constant(token):
    width, value = token.split("'")
    base = {"b": 2, "h": 16, "d": 10}[value[0].lower()]
    digits = value[1:].replace("_", "")
    width = int(width)
    if base == 10 or not re.search(r"[xXzZ]", digits):
        number = int(digits, base)
        return ["1'b1" if number >> i & 1 else "1'b0" for i in reversed(range(width))]
    per_digit = 1 if base == 2 else 4
    bits = []
    for digit in digits:
        if digit in "xXzZ":
            bits += [f"1'b{digit.lower()}"] * per_digit
        else:
            bits += ["1'b1" if int(digit, base) >> i & 1 else "1'b0"
                     for i in reversed(range(per_digit))]
    return (["1'b0"] * width + bits)[-width:]


class Flattener:

    def __init__(self, modules):
        self.modules = modules
        self.count = 0
        self.declarations = []
        self.cells = 0

    def net(self, range_):
        """A new global net shaped like a local one, as its bits from the most significant."""
        name = f"cb_n{self.count}"
        self.count += 1
        if range_ is None:
            self.declarations.append(f"  wire {name};\n")
            return [name]
        self.declarations.append(f"  wire [{range_[0]}:{range_[1]}] {name};\n")
        return [f"{name}[{i}]" for i in bits_of(range_)]

    def resolve(self, text, module, nets):
        """Global bits, most significant first, of a local expression."""
        tokens = TOKEN.findall(text)
        if "".join(tokens).replace(" ", "") != re.sub(r"\s+", "", text):
            raise SystemExit(f"cannot read expression in {module.name}: {text}")
        bits = []
        index = 0
        while index < len(tokens):
            token = tokens[index]
            index += 1
            if token in "{},":
                continue
            if "'" in token:
                bits += constant(token)
                continue
            name = plain(token)
            if name not in nets:
                raise SystemExit(f"undeclared net {name} in {module.name}")
            local = nets[name]
            if index < len(tokens) and tokens[index].startswith("["):
                select = [int(v) for v in tokens[index][1:-1].split(":")]
                index += 1
                order = bits_of(module.ranges[name])
                if len(select) == 1:
                    bits.append(local[order.index(select[0])])
                else:
                    first, last = order.index(select[0]), order.index(select[1])
                    bits += local[first:last + 1]
            else:
                bits += local
        return bits

    def flatten(self, module, nets, body):
        for name, range_ in module.ranges.items():
            if name not in nets:
                nets[name] = self.net(range_)
        for kind, pins in module.cells:
            child = self.modules.get(kind)
            if child is None:
                self.cell(kind, pins, module, nets, body)
                continue
            child_nets = {}
            for port in child.ports:
                width = len(bits_of(child.ranges[port]))
                text = pins.get(port, "")
                bits = self.resolve(text, module, nets) if text else self.net(child.ranges[port])
                if len(bits) != width:
                    raise SystemExit(f"{kind}: port {port} has {width} bits, "
                                     f"{len(bits)} connected in {module.name}")
                child_nets[port] = bits
            self.flatten(child, child_nets, body)
        for left, right in module.assigns:
            targets = self.resolve(left, module, nets)
            sources = self.resolve(right, module, nets)
            if len(targets) != len(sources):
                raise SystemExit(f"assignment of unequal widths in {module.name}: {left}")
            for target, source in zip(targets, sources):
                body.write(f"  assign {target} = {source};\n")

    def cell(self, kind, pins, module, nets, body):
        """Standard cells and macros, with one connection per line as the synthesis writes
        them."""
        body.write(f"  {kind} cb_i{self.cells} (\n")
        self.cells += 1
        connections = []
        for pin, text in pins.items():
            if not text:
                connections.append(f"    .{pin}()")
                continue
            bits = self.resolve(text, module, nets)
            value = bits[0] if len(bits) == 1 else "{ " + ", ".join(bits) + " }"
            connections.append(f"    .{pin}({value})")
        body.write(",\n".join(connections) + "\n  );\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", default="cb_snn")
    args = parser.parse_args()

    modules = parse(args.netlist)
    if args.top not in modules:
        raise SystemExit(f"no module {args.top} in {args.netlist}")
    top = modules[args.top]
    flattener = Flattener(modules)

    # The top keeps its port names, every other net is renumbered
    nets = {}
    ports = []
    for port in top.ports:
        range_ = top.ranges[port]
        width = f"[{range_[0]}:{range_[1]}] " if range_ else ""
        ports.append(f"  {top.directions[port]} {width}{port};\n")
        nets[port] = [port] if range_ is None else [f"{port}[{i}]" for i in bits_of(range_)]
    with tempfile.TemporaryFile("w+") as body:
        flattener.flatten(top, nets, body)
        body.seek(0)
        with open(args.output, "w") as target:
            target.write("// Generated by dv/gls/flatten_netlist.py from the synthesized netlist\n")
            target.write(f"module {args.top} ({', '.join(top.ports)});\n")
            target.writelines(ports)
            target.writelines(flattener.declarations)
            for line in body:
                target.write(line)
            target.write("endmodule\n")
    print(f"{len(modules)} modules, {flattener.cells} instances, {flattener.count} nets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
