#!/usr/bin/env python3
"""Draw RTL lines with shuf and write one planted fault per line into the mutant table."""

import argparse
import csv
import hashlib
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
RETIRED = os.path.join(ROOT, "dv", "mutants", "retired.tsv")
NOTICE = ("# Deliberate test faults. Each row plants one fault in a copy of the RTL under the "
          "build folder, never in the product.\n")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new"]
SEED = "cobourg-snn mutants"

# Unit folders and the testbench that runs each of them
UNITS = {
    "hit": "unit:hit_port",
    "bin": "unit:binner",
    "seq": "unit:seq",
    "core": "unit:core",
    "out": "unit:out",
    "regs": "unit:regs",
}

SKIP_START = re.compile(
    r"^(module|endmodule|import|package|endpackage|parameter|localparam|typedef|input|output|"
    r"inout|logic|wire|reg|bit|int|integer|genvar|for|function|endfunction|task|endtask|return|"
    r"unique|priority|case|endcase|assert|assume|cover|initial|always|generate|endgenerate|`)\b")
CONTROL_WORDS = {
    "valid", "ready", "state", "busy", "en", "enable", "req", "ack", "grant", "full", "empty",
    "ptr", "count", "cnt", "done", "start", "stall", "pending", "last", "first", "push", "pop",
    "idle", "clear", "clr", "load", "wait", "error", "err", "sel", "hold", "active", "take",
    "fire", "emit", "shed", "decode", "complete", "we", "re", "lock", "flag", "left",
    "remaining", "occ", "seal", "init", "run", "paused", "cycles", "rd", "wr", "late",
    "irq", "set", "drop", "cancel", "tag",
}
CONSTANT = re.compile(r"\s*(('[01])|(\d+'[bdh][0-9a-f_]+)|\d+|\w+'\(\d+\)|[A-Z]\w*)\s*")
OPEN = "([{"
CLOSE = ")]}"


# LINE PARSER
def strip_comment(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    return text.split("//", 1)[0].rstrip()


def depth_map(text):
    """Bracket depth before each character."""
    depth, result = 0, []
    for char in text:
        if char in CLOSE:
            depth -= 1
        result.append(depth)
        if char in OPEN:
            depth += 1
    return result


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] in OPEN:
            depth += 1
        elif text[index] in CLOSE:
            depth -= 1
            if depth == 0:
                return index
    return -1


def parse(text):
    """Split a statement line into its condition and right-hand side spans and find where the
    statement after the condition starts."""
    position = 0
    # A case label may be a cast of a constant
    label = r"\w+('\(\w+\))?"
    for pattern in (r"end\s+", r"assign\s+", rf"({label}\s*,\s*)*{label}\s*:(?!:)\s*", r"else\s+"):
        match = re.match(pattern, text[position:])
        if match:
            position += match.end()

    cond = None
    match = re.match(r"if\s*\(", text[position:])
    if match:
        open_at = position + match.end() - 1
        close_at = closing(text, open_at)
        if close_at < 0:
            return None
        cond = (open_at + 1, close_at)
        position = close_at + 1

    body = text[position:].strip()
    if body in ("", "begin"):
        return {"cond": cond, "rhs": None, "lhs": "", "body": position} if cond else None
    if not text.endswith(";"):
        return None

    # Assignment operator: the first '=' or '<=' outside brackets
    depths = depth_map(text)
    for index in range(position, len(text)):
        if depths[index] or text[index] != "=":
            continue
        before = text[index - 1]
        after = text[index + 1] if index + 1 < len(text) else ""
        if after == "=" or before in "=!>":
            break
        lhs_end = index - 1 if before in "<|&^+-*" else index
        lhs = text[position:lhs_end].strip()
        if not re.match(r"^[\w.\[\]:+\-*/ ()'{},]+$", lhs):
            return None
        return {"cond": cond, "rhs": (index + 1, len(text) - 1), "lhs": lhs, "body": position}
    return None


def spans(parsed):
    return [span for span in (parsed["cond"], parsed["rhs"]) if span]


# FAULT OPERATORS
def invert_condition(text, parsed):
    if not parsed["cond"]:
        return None
    start, end = parsed["cond"]
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


LOGIC_OP = re.compile(r"&&|\|\|"
                      r"|(?<![&|^~!(\s])\s*[&|](?![&|=])"
                      r"|(?<=[\w)\]}'])\s+[&|](?![&|=])")


def swap_and_or(text, parsed):
    for start, end in spans(parsed):
        for match in LOGIC_OP.finditer(text[start:end]):
            token = match.group().strip()
            at = start + match.end() - len(token)
            swapped = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[token]
            return text[:at] + swapped + text[at + len(token):]
    return None


COMPARE = {"==": "!=", "!=": "==", "<=": "<", ">=": ">", "<": "<=", ">": ">="}


def change_comparison(text, parsed):
    for start, end in spans(parsed):
        for match in re.finditer(r"===|!==|==|!=|<<<|>>>|<<|>>|<=|>=|->|<|>", text[start:end]):
            if match.group() in COMPARE:
                at = start + match.start()
                return text[:at] + COMPARE[match.group()] + text[at + len(match.group()):]
    return None


LITERAL = re.compile(r"(?<![\w'$])(?:(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)|(\d+))(?![\w'(])")


def in_width(text, at):
    """True inside a bit select or the width of a cast."""
    stack = []
    for index, char in enumerate(text[:at]):
        if char in OPEN:
            stack.append(index)
        elif char in CLOSE and stack:
            stack.pop()
    for index in stack:
        if text[index] == "[":
            return True
        end = closing(text, index)
        if text[index] == "(" and text[end + 1:end + 2] == "'":
            return True
    return False


def off_by_one(text, parsed):
    for start, end in spans(parsed):
        for match in LITERAL.finditer(text, start, end):
            at = match.start()
            if in_width(text, at):
                continue
            if match.group(5):
                return text[:at] + str(int(match.group(5)) + 1) + text[match.end():]
            width, signed, base, digits = match.group(1, 2, 3, 4)
            radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
            value = int(digits.replace("_", ""), radix)
            value = value + 1 if value + 1 < (1 << int(width)) else value - 1
            shown = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}
            return text[:at] + f"{width}'{signed}{base}{shown[base.lower()]}" + text[match.end():]
    return None


def swap_mux(text, parsed):
    if not parsed["rhs"]:
        return None
    start, end = parsed["rhs"]
    depths = depth_map(text)
    marks = [i for i in range(start, end) if text[i] == "?" and depths[i] == depths[start]]
    colons = [i for i in range(start, end) if text[i] == ":" and depths[i] == depths[start]]
    if len(marks) != 1 or len(colons) != 1 or colons[0] < marks[0]:
        return None
    first = text[marks[0] + 1:colons[0]].strip()
    second = text[colons[0] + 1:end].strip()
    return text[:marks[0] + 1] + f" {second} : {first}" + text[end:]


def drop_term(text, parsed):
    if not parsed["rhs"]:
        return None
    start, end = parsed["rhs"]
    depths = depth_map(text)
    level = depths[start]
    top = "".join(char if depths[i] == level else " " for i, char in
                  enumerate(text[start:end], start))
    if re.search(r"[?&|^<>=!~]", top):
        return None
    for index in range(end - 1, start, -1):
        if top[index - start] in "+-" and re.search(r"[\w)\]}']\s*$", text[start:index]):
            return text[:index].rstrip() + text[end:]
    return None


def stick(text, parsed):
    target = parsed.get("target")
    if not parsed["rhs"] or "state" in parsed["lhs"] or not target:
        return None
    start, end = parsed["rhs"]
    value = text[start:end].strip()
    stuck = "'1" if re.fullmatch(r"'0|(\d+'[bdh])?0+", value) else "'0"
    if target != "integral":
        stuck = f"{target}'({stuck})"
    return text[:start] + " " + stuck + text[end:]


OPERATORS = [
    ("invert_condition", invert_condition),
    ("swap_and_or", swap_and_or),
    ("change_comparison", change_comparison),
    ("off_by_one", off_by_one),
    ("swap_mux", swap_mux),
    ("drop_term", drop_term),
    ("stick", stick),
]


# TARGET TYPES
# An enum target refuses '0, so stick needs the type of every target. slang elaborates the chip
# at both sizes and its AST gives the type of the first assignment on each line.
SIZES = {
    "full": [],
    "small": ["-GNumPorts=2", "-GChPerPort=8", "-GNumCores=2", "-GCoreLanes=4"],
}
NAMED = re.compile(r"(\d+) ([\w:.$]+?)((\[[^\]]*\])*)")
INTEGRAL = re.compile(r"(logic|bit|reg|int|integer|byte|shortint|longint)( signed| unsigned)?(\[[^\]]*\])*")


def walk(node, found):
    if isinstance(node, dict):
        found.append(node)
        for value in node.values():
            walk(value, found)
    elif isinstance(node, list):
        for value in node:
            walk(value, found)


def resolve(type_text, symbols):
    """'integral' for a target that takes '0, the name of an enum type to cast to, or None."""
    match = NAMED.fullmatch(type_text)
    if not match:
        if "$[" in type_text or type_text.startswith(("enum", "struct{", "union{")):
            return None
        if INTEGRAL.fullmatch(type_text) or type_text.startswith(("struct packed", "union packed")):
            return "integral"
        sys.exit(f"slang type text not understood: {type_text}")
    name, dims = match.group(2), match.group(3)
    node = symbols.get(int(match.group(1)))
    kind = None
    if node and node["kind"] == "TypeAlias" and isinstance(node["target"], str):
        kind = resolve(node["target"], symbols)
    elif node and node["kind"] == "EnumType":
        kind = "enum"
    elif node and node["kind"].startswith("Packed"):
        kind = "integral"

    # Package types keep their package, and a module's own type is named as it is declared.
    # A packed array of an enum has no name that a cast could use.
    if kind in (None, "integral"):
        return kind
    return None if dims else name if "::" in name else name.split(".")[-1]


def target_types(build):
    """Map of (file, line) to the resolved type of the first assignment target on that line."""
    os.makedirs(build, exist_ok=True)
    types = {}
    for size, params in SIZES.items():
        dump = os.path.join(build, f"ast_{size}.json")
        command = ["slang", "-q", "--top", "cb_snn", "-f", "rtl/cb_snn.f", "--ast-json", dump,
                   "--ast-json-source-info"] + params
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode:
            sys.exit(f"slang did not elaborate the {size} RTL\n{result.stdout}{result.stderr}")
        with open(dump) as handle:
            nodes = []
            walk(json.load(handle), nodes)
        symbols = {node["addr"]: node for node in nodes if "addr" in node and "kind" in node}

        first = {}
        for node in nodes:
            if node.get("kind") != "Assignment" or "source_file_start" not in node:
                continue
            key = (os.path.normpath(node["source_file_start"]), node["source_line_start"])
            if key not in first or node["source_column_start"] < first[key][0]:
                first[key] = (node["source_column_start"], node["left"]["type"])

        # A line whose target resolves differently at the two sizes gets no stuck value
        for key, (_, type_text) in first.items():
            kind = resolve(type_text, symbols)
            types[key] = kind if types.get(key, kind) == kind else None
    return types


# CANDIDATE LINES
def classify(parsed, text):
    if parsed["cond"]:
        return "control"
    base = re.split(r"[\[.]", parsed["lhs"])[-1 if "." in parsed["lhs"] else 0]
    words = set(re.sub(r"_(q|d|n)$", "", base).split("_"))
    rhs = text[parsed["rhs"][0]:parsed["rhs"][1]]
    if words & CONTROL_WORDS or re.search(r"&&|\|\||==|!=|(?<!<)<(?!<)|(?<!>)>(?!>)", rhs):
        return "control"
    return "data"


def candidates(types, only=None):
    found = []
    for folder in UNITS:
        directory = os.path.join(ROOT, "rtl", folder)
        for name in sorted(os.listdir(directory)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            path = f"rtl/{folder}/{name}"
            if only is not None and path not in only:
                continue
            with open(os.path.join(ROOT, path)) as handle:
                for number, raw in enumerate(handle, 1):
                    text = strip_comment(raw).strip()
                    if not text or SKIP_START.match(text):
                        continue
                    parsed = parse(text)
                    if not parsed:
                        continue
                    parsed["target"] = types.get((path, number))

                    # Reset values, defaults and testbench hooks are left out
                    if not parsed["cond"] and CONSTANT.fullmatch(text[slice(*parsed["rhs"])]):
                        continue
                    if re.match(r"(assign\s+)?(mon|chk)_", text) or "rst_n" in text:
                        continue
                    if any(operator(text, parsed) for _, operator in OPERATORS):
                        found.append((path, number, raw.strip(), text, parsed))
    return found


def random_source(build, seed):
    """Fixed byte stream for shuf, so the draw repeats exactly."""
    os.makedirs(build, exist_ok=True)
    path = os.path.join(build, "random_source")
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}/{block}".encode()).digest())
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mut"))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="append to an existing table")
    parser.add_argument("--min-per-unit", type=int, default=0,
                        help="rows go first to units with fewer live rows than this")
    parser.add_argument("--files", nargs="+", metavar="PATH",
                        help="draw only from these RTL files, given from the repository root")
    parser.add_argument("--min-per-file", type=int, default=0,
                        help="rows go first to named files with fewer live rows than this")
    args = parser.parse_args()

    only = None
    if args.files:
        only = {os.path.normpath(path) for path in args.files}
        for path in sorted(only):
            if not os.path.isfile(os.path.join(ROOT, path)):
                sys.exit(f"{path} is not a file of the repository")
            if path.split("/")[:1] != ["rtl"] or path.split("/")[1] not in UNITS:
                sys.exit(f"{path} is not in a unit folder")
    elif args.min_per_file:
        sys.exit("--min-per-file needs --files")

    # The first draw is kept; later draws may only add rows
    existing = []
    if os.path.exists(args.table):
        if not args.add:
            sys.exit(f"{args.table} exists; use --add to draw more rows")
        with open(args.table, newline="") as handle:
            body = [line for line in handle if not line.startswith("#")]
            existing = list(csv.DictReader(body, delimiter="\t"))
    taken = {(row["file"], row["old"]) for row in existing}

    # Retired ids are never reused
    used = [row["id"] for row in existing]
    if existing and os.path.exists(RETIRED):
        with open(RETIRED, newline="") as handle:
            used += [row["id"] for row in csv.DictReader(handle, delimiter="\t")]
    first = max((int(name[1:]) for name in used), default=0)

    lines = candidates(target_types(args.build), only)
    keyed = {f"{path}:{number}": (path, number, source_text, text, parsed)
             for path, number, source_text, text, parsed in lines}
    source = random_source(args.build, f"{SEED}/{first}")
    order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keyed) + "\n",
                           capture_output=True, text=True, check=True).stdout.split()

    # Half the rows of the whole table go to control logic
    total = len(existing) + args.count
    control = sum(1 for row in existing if row["class"] == "control")
    quota = {"control": max(0, (total + 1) // 2 - control),
             "data": max(0, total // 2 - (len(existing) - control))}
    # Units short of their minimum are served first, in the same shuffled order. Rows proved
    # equivalent do not count, because no test has to catch them.
    live = {unit: sum(1 for row in existing
                      if row["unit"] == unit and not row["test"].startswith("eqy:"))
            for unit in UNITS}
    short = {unit for unit, count in live.items() if count < args.min_per_unit}
    # Named files are served the same way, counted apart from their unit
    live_files = {path: sum(1 for row in existing
                            if row["file"] == path and not row["test"].startswith("eqy:"))
                  for path in (only or ())}
    short |= {path for path, count in live_files.items() if count < args.min_per_file}
    rows = []
    first_pass = [key for key in order
                  if key.split("/")[1] in short or key.split(":")[0] in short]

    # A short file or unit with lines of one class only goes first, so that the quota of that
    # class cannot run out before it gets its row
    classes = {}
    for key in first_pass:
        path, _, _, text, parsed = keyed[key]
        kind = classify(parsed, text)
        for group in (path, path.split("/")[1]):
            classes.setdefault(group, set()).add(kind)
    single = {group for group, kinds in classes.items() if group in short and len(kinds) == 1}
    first_pass = [(key, True) for key in sorted(
        first_pass, key=lambda key: not ({key.split(":")[0], key.split("/")[1]} & single))]
    for key, for_short in first_pass + [(key, False) for key in order]:
        path, number, source_text, text, parsed = keyed[key]
        unit = path.split("/")[1]
        kind = classify(parsed, text)
        if quota[kind] == 0 or (path, source_text) in taken:
            continue
        if for_short and unit not in short and path not in short:
            continue
        # Operators take turns; a stuck net is used only where no other operator applies
        ordinal = first + len(rows)
        turns = len(OPERATORS) - 1
        for step in range(len(OPERATORS)):
            name, operator = OPERATORS[(ordinal + step) % turns if step < turns else turns]
            new = operator(text, parsed)
            if new and new != text:
                break
        quota[kind] -= 1
        taken.add((path, source_text))
        live[unit] += 1
        if live[unit] >= args.min_per_unit:
            short.discard(unit)
        if path in live_files:
            live_files[path] += 1
            if live_files[path] >= args.min_per_file:
                short.discard(path)
        rows.append({
            "id": f"m{ordinal + 1:02d}",
            "unit": unit,
            "file": path,
            "line": number,
            "class": kind,
            "operator": name,
            "test": UNITS[unit],
            "old": source_text,
            "new": new,
        })
        if not any(quota.values()):
            break

    with open(args.table, "a" if existing else "w", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n")
        if not existing:
            handle.write(NOTICE)
            writer.writeheader()
        writer.writerows(rows)
    print(f"{len(lines)} candidate lines, {len(rows)} rows drawn")


if __name__ == "__main__":
    main()
