#!/usr/bin/env python3
"""Rewrites a flat standard-cell netlist as plain assigns and flops from the cells' Liberty functions."""

import argparse
import gzip
import re
import sys

INSTANCE_RE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
PIN_RE = re.compile(r"^\s*\.([A-Za-z_][A-Za-z0-9_]*)\((.*)\),?\s*$")
TOKEN_RE = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_]*)|([!*+()^|&])|([01]))")
EDGE_RE = re.compile(r"^\s*(!?)\s*([A-Za-z_][A-Za-z0-9_]*)\s*$")


class CellError(Exception):
    pass


# LIBERTY
def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def liberty_groups(text):
    """Yields (cell, body) for every cell group of one Liberty file."""
    for match in re.finditer(r"\bcell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{", text):
        depth = 1
        pos = match.end()
        while depth:
            brace = re.compile(r"[{}]").search(text, pos)
            depth += 1 if brace.group() == "{" else -1
            pos = brace.end()
        yield match.group(1), text[match.end():pos - 1]


def attribute(body, name):
    match = re.search(r"\b" + name + r"\s*:\s*\"?([^\";]*)\"?\s*;", body)
    return match.group(1).strip() if match else None


def top_groups(body, kind):
    """Groups of one kind directly in body: (arguments, group body)."""
    out = []
    depth = 0
    pos = 0
    pattern = re.compile(r"\b" + kind + r"\s*\(([^)]*)\)\s*\{|[{}]")
    while True:
        match = pattern.search(body, pos)
        if not match:
            return out
        if match.group(0) == "}":
            depth -= 1
        elif match.group(0) == "{":
            depth += 1
        elif depth == 0:
            start = match.end()
            inner = 1
            scan = start
            while inner:
                brace = re.compile(r"[{}]").search(body, scan)
                inner += 1 if brace.group() == "{" else -1
                scan = brace.end()
            out.append((match.group(1), body[start:scan - 1]))
            pos = scan
            continue
        else:
            depth += 1
        pos = match.end()


def read_cells(paths):
    cells = {}
    for path in paths:
        with open_text(path) as handle:
            text = handle.read()
        for name, body in liberty_groups(text):
            pins = {}
            for arguments, pin_body in top_groups(body, "pin"):
                pins[arguments.strip().strip('"')] = (attribute(pin_body, "direction"),
                                                      attribute(pin_body, "function"))
            flops = top_groups(body, "ff")
            latches = top_groups(body, "latch")
            cell = {"pins": pins, "ff": None}
            if latches:
                cell["error"] = "latch"
            if len(flops) > 1:
                cell["error"] = "more than one ff group"
            if flops:
                arguments, ff_body = flops[0]
                names = [a.strip().strip('"') for a in arguments.split(",")]
                cell["ff"] = {
                    "state": names[0],
                    "inverse": names[1] if len(names) > 1 else None,
                    "clock": attribute(ff_body, "clocked_on"),
                    "next": attribute(ff_body, "next_state"),
                    "clear": attribute(ff_body, "clear"),
                    "preset": attribute(ff_body, "preset"),
                }
            cells[name] = cell
    return cells


# EXPRESSIONS
def to_verilog(function, nets):
    """Liberty function to a Verilog expression; nets maps each name to its text."""
    out = []
    pos = 0
    previous = None
    while pos < len(function):
        match = TOKEN_RE.match(function, pos)
        if not match or match.end() == pos:
            if function[pos:].strip() == "":
                break
            raise CellError(f"cannot read function '{function}'")
        pos = match.end()
        name, operator, constant = match.groups()
        operand = name is not None or constant is not None
        # Juxtaposed operands are an AND in Liberty
        if (operand or operator == "(" or operator == "!") and previous in ("operand", ")"):
            out.append("&")
        if name is not None:
            if name not in nets:
                raise CellError(f"function '{function}' names {name}, which has no net")
            out.append(f"({nets[name]})")
            previous = "operand"
        elif constant is not None:
            out.append("1'b" + constant)
            previous = "operand"
        else:
            out.append({"!": "~", "*": "&", "+": "|", "^": "^", "|": "|", "&": "&"}.get(operator, operator))
            previous = ")" if operator == ")" else "operator"
    return " ".join(part for part in out if part)


def edge(condition, nets):
    match = EDGE_RE.match(condition)
    if not match or match.group(2) not in nets:
        raise CellError(f"asynchronous condition '{condition}' is not a single pin")
    return ("negedge " if match.group(1) else "posedge ") + nets[match.group(2)]


def net_text(text):
    text = text.strip()
    return text + " " if text.startswith("\\") else text


def inactive_value(condition):
    """Pin value that holds an asynchronous condition such as '!SETN' inactive."""
    match = EDGE_RE.match(condition)
    if not match:
        raise CellError(f"asynchronous condition '{condition}' is not a single pin")
    return match.group(2), "1" if match.group(1) else "0"


def tie_value(net, ties):
    net = net.strip()
    if net in ("1'b0", "1'b1"):
        return net[-1]
    return ties.get(net)


def convert(cell_name, instance, connections, cells, counter, ties):
    cell = cells[cell_name]
    if "error" in cell:
        raise CellError(f"{cell_name}: {cell['error']}")
    nets = {}
    for pin, (direction, _) in cell["pins"].items():
        if direction == "input":
            if not connections.get(pin):
                raise CellError(f"{instance}: input {pin} of {cell_name} is not connected")
            nets[pin] = net_text(connections[pin])
    for pin in connections:
        if pin not in cell["pins"]:
            raise CellError(f"{instance}: {cell_name} has no pin {pin}")
    lines = []
    ff = cell["ff"]
    if ff:
        state = f"gl_state_{counter}"
        lines.append(f"  reg {state};  // {instance}")
        nets[ff["state"]] = state
        if ff["inverse"]:
            nets[ff["inverse"]] = f"~{state}"
        clock = edge(ff["clock"], nets)
        if clock.startswith("negedge"):
            raise CellError(f"{cell_name}: falling-edge flop")
        next_value = to_verilog(ff["next"], nets)
        asynchronous = []
        for condition, value in ((ff["clear"], "1'b0"), (ff["preset"], "1'b1")):
            if not condition:
                continue
            pin, inactive = inactive_value(condition)
            if tie_value(connections[pin], ties) != inactive:
                asynchronous.append((condition, value))
        # With clear and preset both live, releasing one while the other is held would be missed here
        if len(asynchronous) == 2:
            raise CellError(f"{instance}: clear and preset of {cell_name} are both driven")
        events = [clock] + [edge(condition, nets) for condition, _ in asynchronous]
        lines.append(f"  always @({' or '.join(events)})")
        keyword = "if"
        for condition, value in asynchronous:
            lines.append(f"    {keyword} ({to_verilog(condition, nets)}) {state} <= {value};")
            keyword = "else if"
        prefix = "    else " if asynchronous else "    "
        lines.append(f"{prefix}{state} <= {next_value};")
    for pin, (direction, function) in cell["pins"].items():
        if direction != "output" or not connections.get(pin):
            continue
        if function is None:
            raise CellError(f"{cell_name}: output {pin} has no function")
        lines.append(f"  assign {net_text(connections[pin])} = {to_verilog(function, nets)};")
    return lines


# NETLIST
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--liberty", action="append", required=True, help="Liberty file of the cells")
    parser.add_argument("--keep", action="append", default=[], help="cell kept as an instance (macro)")
    parser.add_argument("--drop", action="append", default=[], help="cell without pins to leave out")
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    cells = read_cells(args.liberty)
    constants = {name: function for name, cell in cells.items() for pin, (direction, function) in
                 cell["pins"].items() if direction == "output" and function in ("0", "1")}

    # Nets driven by tie cells
    ties = {}
    with open(args.netlist) as source:
        tie_cell = None
        for line in source:
            match = INSTANCE_RE.match(line)
            if match:
                tie_cell = match.group(1) if match.group(1) in constants else None
                continue
            pin = PIN_RE.match(line) if tie_cell else None
            if pin:
                ties[pin.group(2).strip()] = constants[tie_cell]

    counts = {}
    flops = 0
    with open(args.netlist) as source, open(args.output, "w") as out:
        out.write("// Generated by dv/gl/flatten_cells.py from " + args.netlist + "\n")
        lines = iter(source)
        for line in lines:
            match = INSTANCE_RE.match(line)
            if not match or match.group(1) in ("module", "input", "output", "wire", "inout"):
                out.write(line)
                continue
            cell_name, instance = match.groups()
            body = []
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                body.append(pin_line)
            else:
                raise CellError(f"{instance}: no end of instance")
            counts[cell_name] = counts.get(cell_name, 0) + 1
            if cell_name in args.keep:
                out.write(line)
                out.writelines(body)
                out.write("  );\n")
                continue
            if cell_name in args.drop:
                continue
            if cell_name not in cells:
                raise CellError(f"{instance}: cell {cell_name} is in no Liberty file and not kept")
            connections = {}
            for pin_line in body:
                pin = PIN_RE.match(pin_line)
                if not pin:
                    raise CellError(f"{instance}: cannot read '{pin_line.strip()}'")
                connections[pin.group(1)] = pin.group(2)
            if cells[cell_name]["ff"]:
                flops += 1
            out.write("\n".join(convert(cell_name, instance, connections, cells, flops, ties)) + "\n")

    total = sum(counts.values())
    kept = sum(counts.get(name, 0) for name in args.keep)
    print(f"flatten_cells: {total} instances of {len(counts)} cells, {flops} flops, {kept} macros kept")


if __name__ == "__main__":
    try:
        main()
    except CellError as error:
        print(f"flatten_cells: {error}", file=sys.stderr)
        sys.exit(1)
