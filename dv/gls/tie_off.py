#!/usr/bin/env python3
"""Writes stub modules that drive 0 on every output of a netlist's black boxes."""

import argparse
import re
import sys

INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
DECLARATION = re.compile(r"^\s*(?:wire|input|output)\s+\[(\d+):(\d+)\]\s+(\\\S+|[\w$]+)\s*;")
CONSTANT = re.compile(r"^(\d+)'[bhdo][0-9a-fA-FxXzZ_]+$")
SLICE = re.compile(r"^(\\\S+|[\w$]+)\s*\[(\d+):(\d+)\]$")
BIT = re.compile(r"^[\w$]+\s*\[\d+\]$")


def split_elements(text):
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        text = text[1:-1]
    elements = []
    for part in text.split(","):
        part = part.strip()
        if part:
            elements.append(part)
    return elements


def element_width(element, widths):
    match = CONSTANT.match(element)
    if match:
        return int(match.group(1))
    match = SLICE.match(element)
    if match:
        return abs(int(match.group(2)) - int(match.group(3))) + 1
    if BIT.match(element):
        return 1
    return widths.get(element, 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("blackboxes", nargs="*", help="module names as in the RTL")
    args = parser.parse_args()

    with open(args.netlist) as netlist:
        lines = netlist.read().splitlines()

    defined = set()
    widths = {}
    for line in lines:
        if line.startswith("module "):
            defined.add(line.split()[1].split("(")[0])
        match = DECLARATION.match(line)
        if match:
            widths[match.group(3)] = abs(int(match.group(1)) - int(match.group(2))) + 1

    # Ports of every instance of a listed module that the netlist leaves undefined
    stubs = {}
    current = None
    for line in lines:
        match = INSTANCE.match(line)
        if match:
            module = match.group(1)
            base = module.lstrip("\\").split("$")[0]
            current = None
            if module not in defined and base in args.blackboxes:
                current = stubs.setdefault(module, {})
            continue
        if current is None:
            continue
        if line.strip() == ");":
            current = None
            continue
        match = CONNECTION.match(line)
        if match:
            port, text = match.groups()
            width = sum(element_width(e, widths) for e in split_elements(text))
            if current.setdefault(port, width) != width:
                sys.exit(f"tie_off: port {port} has two widths")

    with open(args.output, "w") as output:
        for module, ports in sorted(stubs.items()):
            output.write(f"module {module} (\n")
            declarations = []
            for port, width in sorted(ports.items()):
                if port.endswith("_o"):
                    direction = "output"
                elif port.endswith("_i") or port.endswith("_ni"):
                    direction = "input"
                else:
                    sys.exit(f"tie_off: direction of {module} port {port} unknown")
                declarations.append(f"    {direction} wire [{width - 1}:0] {port}")
            output.write(",\n".join(declarations) + "\n);\n")
            for port in sorted(ports):
                if port.endswith("_o"):
                    output.write(f"  assign {port} = '0;\n")
            output.write("endmodule\n\n")
            print(f"tied off {module}: {len(ports)} ports")
    return 0


if __name__ == "__main__":
    sys.exit(main())
