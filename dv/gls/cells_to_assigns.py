#!/usr/bin/env python3
"""Rewrite the standard-cell instances of a netlist as assignments and flop processes."""

import argparse
import re
import sys

GROUP = re.compile(r'^\s*(\w+)\s*\(([^)]*)\)\s*\{')
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')


def parse(path):
    """Cells as dictionaries of pins, flop and latch groups and statetables."""
    cells = {}
    stack = []
    cell = None
    with open(path) as handle:
        for line in handle:
            line = re.sub(r'/\*.*?\*/', '', line)
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                stack.append(kind)
                if kind == "cell":
                    cell = {"pins": {}, "state": [], "statetable": None}
                    cells[name] = cell
                elif cell is not None and kind == "pin" and len(stack) == 3:
                    cell["pins"][name] = {}
                    cell["pin"] = name
                elif cell is not None and kind in ("ff", "latch") and len(stack) == 3:
                    variables = [v.strip() for v in name.split(",")]
                    cell["state"].append({"kind": kind, "vars": variables})
                elif cell is not None and kind == "statetable" and len(stack) == 3:
                    cell["statetable"] = re.findall(r"\w+", name)
                if line.rstrip().endswith("}"):
                    stack.pop()
                continue
            if line.strip().startswith("}"):
                kind = stack.pop() if stack else None
                if kind == "cell":
                    cell = None
                continue
            attribute = ATTRIBUTE.match(line)
            if not attribute or cell is None:
                continue
            key, value = attribute.group(1), attribute.group(2).strip()
            if stack[-1] == "pin" and len(stack) == 3:
                cell["pins"][cell["pin"]][key] = value
            elif stack[-1] in ("ff", "latch") and len(stack) == 3:
                cell["state"][-1][key] = value
    return cells


def expression(text):
    """A Liberty function in Verilog: ! and postfix ' invert, * or a space is AND, + is OR."""
    text = re.sub(r"\s*([*+^])\s*", r"\1", text)
    text = re.sub(r"(\w+)'", r"!\1", text)
    text = re.sub(r"\(([^()]*)\)'", r"!(\1)", text)
    text = re.sub(r"(?<=[\w)])\s+(?=[\w(!])", "*", text.strip())
    text = text.replace("!", "~").replace("*", " & ").replace("+", " | ").replace("^", " ^ ")
    return "1'b0" if text == "0" else "1'b1" if text == "1" else text


def active_low(text):
    """The pin of a clear or preset written as X' or !X, which becomes a negedge event."""
    match = re.fullmatch(r"\s*(?:!\s*(\w+)|(\w+)\s*')\s*", text)
    return (match.group(1) or match.group(2)) if match else None


INSTANCE = re.compile(r'^\s*(\w+)\s+(\\\S+\s|\S+)\s*\($')
CONNECTION = re.compile(r'^\s*\.(\w+)\(([^()]*)\),?\s*$')
WORD = re.compile(r"(?<!')\b[A-Za-z_]\w*\b")

# Cells with neither function nor state leave nothing in the netlist
PHYSICAL = ("antenna", "decap", "fill", "sighold")


def substitute(text, pins):
    """A Liberty expression of the cell's pins, with the connected nets put in."""
    def net(match):
        word = match.group(0)
        if word not in pins:
            raise KeyError(word)
        return f"({pins[word]} )"
    return WORD.sub(net, expression(text))


class Translator:

    def __init__(self, cells):
        self.cells = cells
        self.flops = 0
        self.latches = 0
        self.assigns = 0

    def outputs(self, name, pins, state=None, variable=None):
        """Output assignments, with the cell's state variables renamed to the netlist's."""
        lines = []
        for pin, attributes in self.cells[name]["pins"].items():
            if attributes.get("direction") != "output" or not pins.get(pin):
                continue
            function = attributes.get("function") or attributes.get("state_function")
            if function is None or "three_state" in attributes:
                return None
            if state:
                function = re.sub(rf"\b{state[1]}\b", f"!{variable}", function)
                function = re.sub(rf"\b{state[0]}\b", variable, function)
            pins = dict(pins, **{variable: variable}) if variable else pins
            lines.append(f"  assign {pins[pin]} = {substitute(function, pins)};")
            self.assigns += 1
        return lines

    def storage(self, name, pins, tied_high):
        """Flops and latches keep their clear and preset pins unless a tie cell holds them
        inactive, so most flops become a plain clocked process."""
        state = self.cells[name]["state"][0]
        variable = f"cb_gls_q{self.flops + self.latches}"

        # An edge process misses the clear that is still held when the preset is released, so
        # a cell with both has no translation
        if "clear" in state and "preset" in state:
            return None
        asynchronous = []
        for kind, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if kind in state:
                pin = active_low(state[kind])
                if pin is None:
                    return None
                if pins[pin] not in tied_high:
                    asynchronous.append((pins[pin], value))
        branches = [f"if (!{net} ) {variable} <= {value};" for net, value in asynchronous]
        if state["kind"] == "ff":
            clock = pins[state["clocked_on"]]
            events = [f"posedge {clock} "] + [f"negedge {net} " for net, _ in asynchronous]
            header = f"  always @({' or '.join(events)})"
            branches.append(f"{variable} <= {substitute(state['next_state'], pins)};")
            self.flops += 1
        else:
            header = "  always @*"
            branches = [b.replace("<=", "=") for b in branches]
            branches.append(f"if ({substitute(state['enable'], pins)}) "
                            f"{variable} = {substitute(state['data_in'], pins)};")
            self.latches += 1
        lines = [f"  reg {variable};", header, "    " + "\n    else ".join(branches)]
        outputs = self.outputs(name, pins, state["vars"], variable)
        return None if outputs is None else lines + outputs

    def clock_gate(self, name, pins):
        """The enable is latched while the clock is low."""
        table = self.cells[name]["statetable"]
        if len(table) < 3 or table[0] != "CLK" or table[-1] != "int_GATE":
            return None
        variable = f"cb_gls_q{self.flops + self.latches}"
        enable = " | ".join(f"({pins[p]} )" for p in table[1:-1])
        lines = [f"  reg {variable};", "  always @*",
                 f"    if (!{pins['CLK']} ) {variable} = {enable};"]
        self.latches += 1
        pins = dict(pins, int_GATE=variable)
        outputs = self.outputs(name, pins)
        return None if outputs is None else lines + outputs

    def instance(self, name, pins, tied_high):
        cell = self.cells[name]
        if cell["statetable"]:
            return self.clock_gate(name, pins)
        if len(cell["state"]) > 1:
            return None
        if cell["state"]:
            return self.storage(name, pins, tied_high)
        return self.outputs(name, pins)


def translate(netlist, output, cells):
    """Cells are collected per module and written at its end, once the tie cells are known."""
    translator = Translator(cells)
    physical = tuple(f"sg13g2_{p}" for p in PHYSICAL)
    with open(netlist) as source, open(output, "w") as target:
        target.write("// Generated by dv/gls/cells_to_assigns.py from the synthesized netlist\n")
        block = None
        module = []
        tied_high = set()
        for line in source:
            if block is None:
                match = INSTANCE.match(line)
                if match and match.group(1) in cells:
                    block = (match.group(1), {})
                    continue
                if line.startswith("endmodule"):
                    for item in module:
                        if isinstance(item, str):
                            target.write(item)
                            continue
                        lines = translator.instance(*item, tied_high)
                        if lines is None:
                            raise SystemExit(f"no translation for cell {item[0]}")
                        target.write("\n".join(lines) + "\n")
                    target.write(line)
                    module = []
                    tied_high = set()
                else:
                    module.append(line)
                continue
            if line.strip() == ");":
                name, pins = block
                block = None
                if name.startswith(physical):
                    continue
                if name == "sg13g2_tiehi" and pins.get("L_HI"):
                    tied_high.add(pins["L_HI"])
                module.append((name, pins))
                continue
            connection = CONNECTION.match(line)
            if not connection:
                raise SystemExit(f"unexpected cell connection: {line.strip()}")
            block[1][connection.group(1)] = connection.group(2).strip()
    return translator


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("liberty")
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()
    translator = translate(args.netlist, args.output, parse(args.liberty))
    print(f"{translator.assigns} assignments, {translator.flops} flops, "
          f"{translator.latches} latches")
    return 0


if __name__ == "__main__":
    sys.exit(main())
