#!/usr/bin/env python3
# ============================================================================
# gl_cells.py : netlist with its cells written from Liberty functions
# ============================================================================

import gzip
import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"
INSTANCE = re.compile(r"^\s*(\w+" + CELL_SUFFIX + r")\s+\S+\s*\(", re.MULTILINE)
GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
NAME = re.compile(r"[A-Za-z_]\w*")


# ----------------------------------------------------------------------------
# Liberty reading
# ----------------------------------------------------------------------------


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_cells(paths, wanted):
    """Pins, functions and state groups of the wanted cells."""
    cells = {}
    for path in paths:
        with open_text(path) as handle:
            stack = []
            cell = None
            for line in handle:
                group = GROUP.match(line)
                if group:
                    kind, argument = group.group(1), group.group(2).strip()
                    stack.append((kind, argument))
                    if kind == "cell" and argument in wanted:
                        cell = {"pins": {}, "state": None}
                        cells[argument] = cell
                    elif cell is not None and len(stack) == 3:
                        if kind == "pin":
                            cell["pins"][argument] = {}
                        elif kind in ("ff", "latch", "statetable", "bus", "bundle",
                                      "clock_gating_integrated_cell"):
                            cell["state"] = {"kind": kind, "vars": argument}
                    closing = line.count("}") - line.count("{") + 1
                else:
                    closing = line.count("}") - line.count("{")
                    attribute = ATTRIBUTE.match(line)
                    if attribute and cell is not None and len(stack) == 3:
                        kind, argument = stack[-1]
                        key, value = attribute.group(1), attribute.group(2).strip()
                        if kind == "pin":
                            cell["pins"][argument][key] = value
                        elif cell["state"] is not None and kind == cell["state"]["kind"]:
                            cell["state"][key] = value
                for _ in range(max(closing, 0)):
                    kind, _argument = stack.pop()
                    if kind == "cell":
                        cell = None
    return cells


# ----------------------------------------------------------------------------
# Cell statements
# ----------------------------------------------------------------------------


def expression(function, names):
    """A Liberty function as a Verilog expression over known names."""
    if re.search(r"[^\w\s!*+^()|&]", function):
        raise ValueError(f"unsupported operator in '{function}'")
    for name in NAME.findall(function):
        if name not in names:
            raise ValueError(f"unknown name {name} in '{function}'")
    if function.strip() in ("0", "1"):
        return "1'b" + function.strip()
    text = function.replace("!", "~").replace("*", "&").replace("+", "|")
    if re.search(r"\w\s+[\w(~]", text) or re.search(r"\)\s*[\w(~]", text):
        raise ValueError(f"implicit AND in '{function}'")
    return text


def edge(condition, names):
    """Sensitivity and test of a single-pin Liberty condition."""
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", condition)
    if not match or match.group(2) not in names:
        raise ValueError(f"unsupported condition '{condition}'")
    negated, pin = match.group(1) == "!", match.group(2)
    return ("negedge " if negated else "posedge ") + pin, ("!" if negated else "") + pin


def flop_body(state, inputs):
    """always_ff block of an edge-triggered state group."""
    variable, _inverse = [part.strip() for part in state["vars"].split(",")]
    clock, _test = edge(state["clocked_on"], inputs)
    events = [clock]
    branches = []
    clear = state.get("clear")
    preset = state.get("preset")
    if clear and preset:
        both = state.get("clear_preset_var1")
        if both not in ("L", "H"):
            raise ValueError(f"clear_preset_var1 {both} is not modelled")
        order = [("clear", "1'b0"), ("preset", "1'b1")]
        if both == "H":
            order.reverse()
    else:
        order = [("clear", "1'b0")] if clear else [("preset", "1'b1")] if preset else []
    for key, value in order:
        event, test = edge(state[key], inputs)
        events.append(event)
        branches.append((test, value))

    next_state = expression(state["next_state"], inputs)
    lines = [f"  always_ff @({' or '.join(events)}) begin"]
    if not branches:
        lines.append(f"    {variable} <= {next_state};")
        lines.append("  end")
        return lines
    opening = "    if"
    for test, value in branches:
        lines.append(f"{opening} ({test}) begin")
        lines.append(f"      {variable} <= {value};")
        opening = "    end else if"
    lines.append("    end else begin")
    lines.append(f"      {variable} <= {next_state};")
    lines.append("    end")
    lines.append("  end")
    return lines


def latch_body(state, inputs):
    """always_latch block of a level-sensitive state group."""
    variable, _inverse = [part.strip() for part in state["vars"].split(",")]
    if state.get("clear") or state.get("preset"):
        raise ValueError("latch with clear or preset is not modelled")
    _event, test = edge(state["enable"], inputs)
    return [
        "  always_latch begin",
        f"    if ({test}) begin",
        f"      {variable} = {expression(state['data_in'], inputs)};",
        "    end",
        "  end",
    ]


def cell_body(cell):
    """Ports, state variables and statements of one cell."""
    pins = cell["pins"]
    inputs = sorted(pin for pin, attrs in pins.items() if attrs.get("direction") == "input")
    outputs = sorted(pin for pin, attrs in pins.items() if attrs.get("direction") == "output")
    if not outputs or any(pins[pin].get("direction") not in ("input", "output") for pin in pins):
        raise ValueError("only plain input and output pins are modelled")

    state = cell["state"]
    body = []
    internal = []
    known = set(inputs)
    if state is not None:
        if state["kind"] not in ("ff", "latch"):
            raise ValueError(f"{state['kind']} group is not modelled")
        variable, inverse = [part.strip() for part in state["vars"].split(",")]
        functions = " ".join(pins[pin].get("function", "") for pin in outputs)
        internal = [variable]
        if re.search(rf"\b{inverse}\b", functions):
            internal.append(inverse)
        known |= set(internal)
        body += flop_body(state, inputs) if state["kind"] == "ff" else latch_body(state, inputs)
        body.append("")
        if len(internal) > 1:
            body.append(f"  assign {inverse} = ~{variable};")
    for pin in outputs:
        body.append(f"  assign {pin} = {expression(pins[pin]['function'], known)};")
    return inputs, outputs, internal, body


# ----------------------------------------------------------------------------
# Netlist with the cells written in place
# ----------------------------------------------------------------------------

CELL_START = re.compile(r"^\s*(\w+" + CELL_SUFFIX + r")\s+(.+?)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
ATTRIBUTE_LINE = re.compile(r"^\s*\(\*.*\*\)\s*$")
TOKEN = re.compile(r"(posedge |negedge |assign )?\b([A-Za-z_]\w*)\b")


def instance_text(statements, names, internal, instance):
    """Statements of one cell with its pins replaced by the connected nets."""
    lines = []
    for line in statements:
        if not line:
            continue

        def replace(match):
            prefix, token = match.group(1) or "", match.group(2)
            if token not in names:
                return match.group(0)
            connection = names[token]
            if prefix in ("posedge ", "negedge ") and re.fullmatch(r"\d+'\w+", connection.strip()):
                raise ValueError(f"{instance}: constant on the edge pin {token}")
            bare = prefix or token in internal
            return prefix + (connection if bare else f"({connection})")

        text = line
        if text.lstrip().startswith("assign "):
            target = re.match(r"\s*assign (\w+) =", text).group(1)
            if not names.get(target, "").strip():
                continue
        lines.append(TOKEN.sub(replace, text))
    return lines


def write_inline(netlist, output, cells):
    """Copies the netlist and replaces every cell instance by its statements."""
    templates = {name: cell_body(cell) for name, cell in cells.items()}
    count = 0
    with open(netlist) as source, open(output, "w") as target:
        target.write("// Generated by syn/gl/gl_cells.py from the flow netlist, with every\n")
        target.write("// standard cell written in place from its Liberty function.\n\n")
        lines = iter(source)
        for line in lines:
            if ATTRIBUTE_LINE.match(line):
                continue
            start = CELL_START.match(line)
            if not start or start.group(1) not in templates:
                target.write(line)
                continue

            cell, instance = start.group(1), start.group(2)
            inputs, _outputs, internal, statements = templates[cell]
            connections = {}
            for pin_line in lines:
                if re.match(r"^\s*\);", pin_line):
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    raise ValueError(f"{instance}: unexpected line {pin_line.strip()}")
                connections[pin.group(1)] = pin.group(2)
            for pin in inputs:
                if not connections.get(pin, "").strip():
                    raise ValueError(f"{instance}: input {pin} is not connected")

            names = dict(connections)
            for variable in internal:
                names[variable] = f"gl_state_{count}_{variable}"
            if internal:
                target.write(f"  logic {', '.join(names[v] for v in internal)};\n")
            for text in instance_text(statements, names, internal, instance):
                target.write(text + "\n")
            count += 1
    return count


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    if len(sys.argv) < 4:
        print("usage: gl_cells.py NETLIST OUTPUT LIBERTY...", file=sys.stderr)
        return 2
    netlist, output, liberties = sys.argv[1], sys.argv[2], sys.argv[3:]
    with open(netlist) as handle:
        used = set(INSTANCE.findall(handle.read()))
    cells = read_cells(liberties, used)

    missing = sorted(used - set(cells))
    if missing:
        print(f"gl_cells: no Liberty cell for {' '.join(missing)}", file=sys.stderr)
        return 1

    try:
        count = write_inline(netlist, output, cells)
    except ValueError as error:
        print(f"gl_cells: {error}", file=sys.stderr)
        return 1
    print(f"gl_cells: {count} instances of {len(used)} cell types written in place")
    return 0


if __name__ == "__main__":
    sys.exit(main())
