#!/usr/bin/env python3
# ============================================================================
# activity.py : net activity of a netlist run moved onto cell pins
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\)\s*;", re.S | re.M)
CONNECTION = re.compile(r"\.([A-Za-z_][\w$]*)\s*\(\s*(.*?)\s*\)\s*(?=,|$)", re.S)
SAIF_NET = re.compile(r"^\((\S+)\s+(\(T0.*\))\)$")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule"}


class ActivityError(Exception):
    pass


# ----------------------------------------------------------------------------
# Names
# ----------------------------------------------------------------------------

def saif_unescape(name):
    return re.sub(r"\\(.)", r"\1", name)


def saif_escape(name):
    return re.sub(r"([^\w])", r"\\\1", name)


def verilog_name(text):
    text = text.strip()
    if text.startswith("\\"):
        return text[1:].strip()
    return text


# ----------------------------------------------------------------------------
# Simulator activity of the top level
# ----------------------------------------------------------------------------

def read_saif(path, scope):
    """Activity of each net directly under scope, keyed by plain name."""
    path_names = []
    in_net = False
    nets = {}
    header = {}
    wanted = scope.split(".")
    for raw in Path(path).read_text().splitlines():
        line = raw.strip()
        match = re.match(r"^\((TIMESCALE|DURATION)\s+(.*)\)$", line)
        if match:
            header[match.group(1)] = match.group(2)
            continue
        if line.startswith("(INSTANCE"):
            path_names.append(saif_unescape(line.split(None, 1)[1]))
            continue
        if line == "(NET":
            in_net = True
            continue
        if line == ")":
            if in_net:
                in_net = False
            elif path_names:
                path_names.pop()
            continue
        if in_net and path_names == wanted:
            match = SAIF_NET.match(line)
            if not match:
                raise ActivityError(f"{path}: cannot parse net line: {line}")
            nets[saif_unescape(match.group(1))] = match.group(2)
    if not nets:
        raise ActivityError(f"{path}: no nets under scope {scope}")
    for key in ("TIMESCALE", "DURATION"):
        if key not in header:
            raise ActivityError(f"{path}: no {key} line")
    return header, nets


# ----------------------------------------------------------------------------
# Netlist connections
# ----------------------------------------------------------------------------

def split_bits(expression, widths):
    """Net names of a connection, most significant bit first."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        if not expression.endswith("}"):
            raise ActivityError(f"cannot parse connection {expression[:80]}")
        bits = []
        for part in split_concatenation(expression[1:-1]):
            bits += split_bits(part, widths)
        return bits
    if re.match(r"^\d+'[bBhHdD]", expression):
        size = int(expression.split("'")[0])
        return [None] * size
    name = verilog_name(expression)
    match = re.match(r"^([A-Za-z_][\w$]*)\[(\d+):(\d+)\]$", name)
    if match:
        base, high, low = match.group(1), int(match.group(2)), int(match.group(3))
        step = -1 if high >= low else 1
        return [f"{base}[{index}]" for index in range(high, low + step, step)]
    if name in widths:
        high, low = widths[name]
        step = -1 if high >= low else 1
        return [f"{name}[{index}]" for index in range(high, low + step, step)]
    return [name]


def split_concatenation(text):
    parts = []
    depth = 0
    current = []
    index = 0
    while index < len(text):
        character = text[index]
        if character == "\\":
            end = index
            while end < len(text) and not text[end].isspace():
                end += 1
            current.append(text[index:end])
            index = end
            continue
        if character == "{":
            depth += 1
        elif character == "}":
            depth -= 1
        if character == "," and depth == 0:
            parts.append("".join(current))
            current = []
        else:
            current.append(character)
        index += 1
    parts.append("".join(current))
    return [part for part in parts if part.strip()]


def read_netlist(path, top):
    text = Path(path).read_text()
    match = re.search(rf"^module\s+{re.escape(top)}\b(.*?)^endmodule", text, re.S | re.M)
    if not match:
        raise ActivityError(f"{path}: no module {top}")
    body = match.group(1)

    # Bus declarations give the bits of a whole-bus connection
    widths = {}
    for declaration in re.finditer(r"^\s*(?:input|output|inout|wire)\s+\[(\d+):(\d+)\]\s+([^;]+);", body, re.M):
        for name in declaration.group(3).split(","):
            widths[verilog_name(name)] = (int(declaration.group(1)), int(declaration.group(2)))

    instances = []
    for instance in INSTANCE.finditer(body):
        cell, name, pins = instance.group(1), instance.group(2), instance.group(3)
        if cell in KEYWORDS:
            continue
        connections = []
        for connection in CONNECTION.finditer(pins.strip()):
            bits = split_bits(connection.group(2), widths)
            pin = connection.group(1)
            if len(bits) == 1:
                connections.append((pin, bits[0]))
            else:
                for offset, bit in enumerate(bits):
                    connections.append((f"{pin}[{len(bits) - 1 - offset}]", bit))
        instances.append((verilog_name(name), connections))
    if not instances:
        raise ActivityError(f"{path}: module {top} holds no cells")
    return instances


# ----------------------------------------------------------------------------
# Pin activity file
# ----------------------------------------------------------------------------

def write_pin_saif(output, top, header, nets, instances):
    annotated = 0
    missing = 0
    with open(output, "w") as handle:
        handle.write("(SAIFILE\n(SAIFVERSION \"2.0\")\n(DIRECTION \"backward\")\n")
        handle.write(f"(DESIGN {top})\n(DIVIDER / )\n")
        handle.write(f"(TIMESCALE {header['TIMESCALE']})\n(DURATION {header['DURATION']})\n")
        handle.write(f"(INSTANCE {saif_escape(top)}\n(NET\n")
        for name, activity in sorted(nets.items()):
            handle.write(f"({saif_escape(name)} {activity})\n")
        handle.write(")\n")
        for name, connections in instances:
            lines = []
            for pin, net in connections:
                if net is None:
                    continue
                activity = nets.get(net)
                if activity is None:
                    missing += 1
                    continue
                lines.append(f"({saif_escape(pin)} {activity})\n")
            if lines:
                annotated += len(lines)
                handle.write(f"(INSTANCE {saif_escape(name)}\n(NET\n{''.join(lines)}))\n")
        handle.write(")\n)\n")
    return annotated, missing


def main():
    parser = argparse.ArgumentParser(description="Move the net activity of a netlist simulation onto cell pins.")
    parser.add_argument("--saif", required=True, type=Path, help="activity file of the simulation")
    parser.add_argument("--scope", required=True, help="instance path of the netlist top in that file")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--output", required=True, type=Path)
    arguments = parser.parse_args()

    try:
        for path in (arguments.saif, arguments.netlist):
            if not path.is_file():
                raise ActivityError(f"missing {path}")
        header, nets = read_saif(arguments.saif, arguments.scope)
        instances = read_netlist(arguments.netlist, arguments.top)
        annotated, missing = write_pin_saif(arguments.output, arguments.top, header, nets, instances)
    except ActivityError as error:
        print(f"activity FAILED: {error}")
        return 1

    # Nets the simulation did not record leave their pins to the default
    # activity, so a large share of them means the names did not match.
    share = missing / max(annotated + missing, 1)
    print(f"activity: {len(nets)} nets, {len(instances)} cells, {annotated} pins annotated, "
          f"{missing} pins on nets without activity")
    if share > 0.05:
        print(f"activity FAILED: {100 * share:.1f}% of the pins have no activity")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
