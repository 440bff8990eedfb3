#!/usr/bin/env python3
"""Simulation copy of a unit's routed netlist that takes the parameters of its RTL module."""

import argparse
import re
import sys

PARAMETER_LINE = re.compile(r"^\s*parameter\s+(?P<decl>.*?(?P<name>\w+)\s*=\s*(?P<value>.*?))\s*,?\s*(//.*)?$")
IMPORT_LINE = re.compile(r"^\s*import\s+\w+::\*\s*;")


def read_header(rtl_path, module):
    """Package imports and parameter declarations of the RTL module's header."""
    with open(rtl_path) as rtl:
        lines = rtl.read().splitlines()
    start = next((index for index, line in enumerate(lines)
                  if re.match(rf"^\s*module\s+{module}\b", line)), None)
    if start is None:
        sys.exit(f"unit: {rtl_path} does not define {module}")
    imports = []
    parameters = []
    for line in lines[start + 1:]:
        if IMPORT_LINE.match(line):
            imports.append(line.strip())
            continue
        match = PARAMETER_LINE.match(line)
        if match:
            parameters.append((match.group("name"), match.group("decl"), match.group("value")))
            continue
        # The header ends at the first port
        if re.match(r"^\s*(input|output|inout)\b", line):
            break
    return imports, parameters


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--param", action="append", default=[],
                        help="NAME=VALUE that the netlist was synthesized with")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    imports, parameters = read_header(args.rtl, args.module)
    synthesized = dict(entry.split("=", 1) for entry in args.param)
    names = {name for name, _, _ in parameters}
    for name in synthesized:
        if name not in names:
            sys.exit(f"unit: {args.module} has no parameter {name}")

    # Declare the parameters after the port list and check that the instance keeps the synthesized values
    added = []
    if parameters:
        added.append(" // Parameters of the RTL module, fixed at the values of the netlist")
        added.extend(f" {line}" for line in imports)
        for name, decl, _ in parameters:
            added.append(f" parameter {decl};")
        added.append(" initial begin")
        for name, _, value in parameters:
            expected = synthesized.get(name, value)
            added.append(f"  if ({name} != ({expected}))")
            added.append(f'   $fatal(1, "gate: %m: {name} is not the value of the netlist ({expected})");')
        added.append(" end")

    with open(args.netlist) as netlist:
        lines = netlist.read().splitlines()
    start = next((index for index, line in enumerate(lines)
                  if re.match(rf"^module\s+{args.module}\s*\(", line)), None)
    if start is None:
        sys.exit(f"unit: {args.netlist} does not define {args.module}")
    modules = [line for line in lines if re.match(r"^module\s", line)]
    if len(modules) != 1:
        sys.exit(f"unit: {args.netlist} defines {len(modules)} modules, expected one flat module")
    end = next(index for index in range(start, len(lines)) if lines[index].rstrip().endswith(");"))
    lines[end + 1:end + 1] = added
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"unit: {args.module} from {args.netlist}, {len(parameters)} parameters checked")
    return 0


if __name__ == "__main__":
    sys.exit(main())
