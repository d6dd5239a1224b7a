#!/usr/bin/env python3
"""Cell pin activity from a net SAIF"""

# OpenSTA annotates the pins of cells and macros only, and tracing every cell port
# in Verilator takes several times the memory of tracing the nets. The bench traces
# the nets of the netlist, and each cell and macro pin here takes the activity of
# the net connected to it in the same run.

import argparse
import re
import sys

TOKEN = re.compile(r"\\\S+|\d+'[bh][0-9a-fA-FxzXZ_]+|[A-Za-z_][\w$]*(?:\[\d+(?::\d+)?\])?|[{},]")


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def read_netlist(path):
    """Return {module: [(cell type, instance, [(pin, [bits])])]}."""
    modules = {}
    cells = None
    statement = []
    in_header = False
    with open(path) as netlist:
        for line in netlist:
            text = line.strip()
            if text.startswith("module "):
                name = unescape(text[7:].split("(")[0].split()[0])
                cells = []
                ranges = {}
                modules[name] = cells
                in_header = not text.endswith(");")
                continue
            if in_header:
                in_header = not text.endswith(");")
                continue
            if cells is None or not text or text.startswith(("input", "output", "assign")):
                continue
            vector = re.fullmatch(r"wire \[(\d+):(\d+)\] (\S+) ?;", text)
            if vector:
                ranges[unescape(vector[3])] = (int(vector[1]), int(vector[2]))
            if text.startswith("wire"):
                continue
            if text == "endmodule":
                cells = None
                continue
            statement.append(text)
            if text == ");":
                parse_instance(" ".join(statement), cells, ranges)
                statement = []
    return modules


def parse_instance(text, cells, ranges):
    head, _, body = text.partition("(")
    cell_type, instance = (unescape(word) for word in head.split())
    pins = []
    for pin, expression in re.findall(r"\.(\w+)\((.*?)\)\s*(?=,\s*\.|\)\s*;)", body):
        pins.append((pin, expand(expression, ranges)))
    cells.append((cell_type, instance, pins))


def expand(expression, ranges):
    """List the bits of a connection, most significant first."""
    bits = []
    for token in TOKEN.findall(expression):
        if token in "{},":
            continue
        constant = re.fullmatch(r"(\d+)'([bh])([0-9a-fA-F_]+)", token)
        if constant:
            width, base, digits = int(constant[1]), constant[2], constant[3].replace("_", "")
            value = int(digits, 2 if base == "b" else 16)
            bits += [f"'{(value >> i) & 1}" for i in range(width - 1, -1, -1)]
            continue
        part = re.fullmatch(r"([A-Za-z_][\w$]*)\[(\d+):(\d+)\]", token)
        if part:
            high, low = int(part[2]), int(part[3])
            step = -1 if high >= low else 1
            bits += [f"{part[1]}[{i}]" for i in range(high, low + step, step)]
            continue
        name = unescape(token)
        if name in ranges:
            high, low = ranges[name]
            step = -1 if high >= low else 1
            bits += [f"{name}[{i}]" for i in range(high, low + step, step)]
            continue
        bits.append(name)
    return bits


def read_saif(path):
    """Return the header lines and a tree of scopes {name: (nets, children)}."""
    header = []
    root = ({}, {})
    stack = [root]
    in_nets = False
    net = re.compile(r"\((\S+) \(T0 (\d+)\) \(T1 (\d+)\) \(TZ \d+\) \(TX \d+\) \(TB \d+\) \(TC (\d+)\)\)")
    with open(path) as saif:
        for line in saif:
            text = line.strip()
            if text.startswith("(INSTANCE "):
                scope = ({}, {})
                stack[-1][1][text[10:]] = scope
                stack.append(scope)
            elif text == "(NET":
                in_nets = True
            elif text == ")":
                if in_nets:
                    in_nets = False
                elif len(stack) > 1:
                    stack.pop()
            elif in_nets:
                match = net.fullmatch(text)
                if not match:
                    sys.exit(f"saif_cell_pins: cannot read {text!r}")
                stack[-1][0][match[1].replace("\\", "")] = (int(match[3]), int(match[4]))
            elif len(stack) == 1:
                header.append(text)
    return header, root


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("saif")
    parser.add_argument("scope", help="instance path of the top, separated by /")
    parser.add_argument("opened", type=int, help="time at which the dump opened")
    parser.add_argument("output")
    args = parser.parse_args()

    modules = read_netlist(args.netlist)
    header, scope = read_saif(args.saif)
    for name in args.scope.split("/"):
        if name not in scope[1]:
            sys.exit(f"saif_cell_pins: no scope {name} in {args.saif}")
        scope = scope[1][name]

    # Verilator starts the SAIF clock at zero even when the dump opens later.
    # Toggle counts and T1 start at the opening already.
    end = int(next(line for line in header if line.startswith("(DURATION")).split()[1].rstrip(")"))
    duration = end - args.opened
    missing = 0
    lines = []

    def write_scope(module, scope, indent):
        nonlocal missing
        nets, scopes = scope
        pad = " " * indent
        if nets:
            lines.append(pad + "(NET")
            for name, (high, toggles) in nets.items():
                lines.append(f"{pad} ({saif_name(name)} {durations(high, toggles)})")
            lines.append(pad + ")")
        for cell_type, instance, pins in modules[module]:
            if cell_type in modules:
                if instance not in scopes:
                    sys.exit(f"saif_cell_pins: no scope for instance {instance} of {module}")
                lines.append(f"{pad}(INSTANCE {instance}")
                write_scope(cell_type, scopes[instance], indent + 1)
                lines.append(pad + ")")
                continue
            lines.append(f"{pad}(INSTANCE {instance}")
            lines.append(pad + " (NET")
            for pin, bits in pins:
                for index, bit in enumerate(bits):
                    name = f"{pin}[{len(bits) - 1 - index}]" if len(bits) > 1 else pin
                    if bit.startswith("'"):
                        activity = (duration if bit == "'1" else 0, 0)
                    elif bit in nets:
                        activity = nets[bit]
                    else:
                        missing += 1
                        continue
                    lines.append(f"{pad}  ({saif_name(name)} {durations(*activity)})")
            lines.append(pad + " )")
            lines.append(pad + ")")

    def durations(high, toggles):
        return f"(T0 {duration - high}) (T1 {high}) (TZ 0) (TX 0) (TB 0) (TC {toggles})"

    def saif_name(name):
        return name.replace("[", "\\[").replace("]", "\\]")

    write_scope(args.top, scope, len(args.scope.split("/")) + 1)
    with open(args.output, "w") as output:
        for line in header:
            if line.startswith("(DURATION"):
                line = f"(DURATION {duration})"
            output.write(line + "\n")
        path = args.scope.split("/")
        for depth, name in enumerate(path):
            output.write(" " * (depth + 1) + f"(INSTANCE {name}\n")
        output.write("\n".join(lines) + "\n")
        for depth in reversed(range(len(path))):
            output.write(" " * (depth + 1) + ")\n")
        output.write(")\n")
    print(f"saif_cell_pins: {args.top} over {duration} time units, {missing} pins without a net")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
