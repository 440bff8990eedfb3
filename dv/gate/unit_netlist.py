#!/usr/bin/env python3
"""Simulation copies of routed unit netlists behind a wrapper that keeps the RTL for other parameters."""

import argparse
import os
import re
import sys

PARAMETER_LINE = re.compile(r"^\s*parameter\s+(?P<decl>.*?(?P<name>\w+)\s*=\s*(?P<value>.*?))\s*,?\s*(//.*)?$")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\b")


def read_header(rtl_lines, module, rtl_path):
    """Header lines, parameters and port names of the RTL module."""
    start = next((index for index, line in enumerate(rtl_lines)
                  if re.match(rf"^\s*module\s+{module}\b", line)), None)
    if start is None:
        sys.exit(f"unit: {rtl_path} does not define {module}")
    end = next((index for index in range(start, len(rtl_lines))
                if re.match(r"^\s*\)\s*;", rtl_lines[index])), None)
    if end is None:
        sys.exit(f"unit: the port list of {module} in {rtl_path} has no end")
    parameters = []
    ports = []
    for line in rtl_lines[start + 1:end]:
        code = line.split("//", 1)[0]
        if re.match(r"^\s*parameter\s+type\b", code):
            sys.exit(f"unit: {module} has a type parameter, which a netlist cannot follow")
        match = PARAMETER_LINE.match(code)
        if match:
            parameters.append((match.group("name"), match.group("value")))
            continue
        if PORT_LINE.match(code):
            # The name is the last word, ahead of any unpacked dimensions
            code = re.sub(r"(\s*\[[^\]]*\])*\s*,?\s*$", "", code)
            ports.append(re.findall(r"\w+", code)[-1])
    return start, end, parameters, ports


def read_netlist(path, module):
    """Lines of a flat netlist and the names in its port list."""
    with open(path) as netlist:
        lines = netlist.read().splitlines()
    modules = [line for line in lines if re.match(r"^module\s", line)]
    if len(modules) != 1:
        sys.exit(f"unit: {path} defines {len(modules)} modules, expected one flat module")
    start = next((index for index, line in enumerate(lines)
                  if re.match(rf"^module\s+{module}\s*\(", line)), None)
    if start is None:
        sys.exit(f"unit: {path} does not define {module}")
    end = next(index for index in range(start, len(lines)) if lines[index].rstrip().endswith(");"))
    port_text = " ".join(lines[start:end + 1])
    port_text = port_text[port_text.index("(") + 1:port_text.rindex(")")]
    ports = [name.strip().lstrip("\\") for name in port_text.split(",")]
    return lines, start, ports


def connections(ports, indent):
    width = max(len(port) for port in ports)
    lines = []
    for index, port in enumerate(ports):
        comma = "," if index < len(ports) - 1 else ""
        lines.append(f"{indent}.{port.ljust(width)}({port}){comma}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True,
                        help="MODULE[:NAME=VALUE[,NAME=VALUE]]@NETLIST, a routed netlist and its parameters")
    parser.add_argument("--filelist", required=True, help="file list that names every module's RTL file")
    parser.add_argument("--out-dir", required=True)
    args = parser.parse_args()

    with open(args.filelist) as filelist:
        listed = [line.strip() for line in filelist if line.strip()]

    # Group the netlists by module
    modules = {}
    for entry in args.unit:
        spec, _, netlist = entry.partition("@")
        module, _, param_text = spec.partition(":")
        values = dict(item.split("=", 1) for item in param_text.split(",") if item)
        modules.setdefault(module, []).append((spec, values, netlist))

    os.makedirs(args.out_dir, exist_ok=True)
    files = []
    binds = []
    table = []
    for module, variants in modules.items():
        rtl_files = [path for path in listed if os.path.basename(path) == f"{module}.sv"]
        if len(rtl_files) != 1:
            sys.exit(f"unit: {args.filelist} lists {len(rtl_files)} files of {module}")
        rtl_path = rtl_files[0]
        with open(rtl_path) as rtl:
            rtl_lines = rtl.read().splitlines()
        start, end, parameters, ports = read_header(rtl_lines, module, rtl_path)
        names = [name for name, _ in parameters]

        # Write each netlist under a name of its own, and the condition that selects it
        branches = []
        seen = {}
        for index, (spec, values, netlist) in enumerate(variants):
            for name in values:
                if name not in names:
                    sys.exit(f"unit: {module} has no parameter {name}")
            settled = tuple((name, values.get(name, default)) for name, default in parameters)
            if settled in seen:
                sys.exit(f"unit: {spec} and {seen[settled]} name the same parameters")
            seen[settled] = spec
            condition = " && ".join(f"({name} == ({value}))" for name, value in settled) or "1'b1"
            suffix = "".join(f"_{name}{re.sub(r'[^0-9A-Za-z]', '', values[name])}"
                             for name in names if name in values)
            routed_module = f"{module}_routed{suffix}"
            lines, netlist_start, netlist_ports = read_netlist(netlist, module)
            if sorted(netlist_ports) != sorted(ports):
                extra = sorted(set(netlist_ports) ^ set(ports))
                sys.exit(f"unit: the ports of {netlist} differ from those of {module}: {' '.join(extra)}")
            lines[netlist_start] = re.sub(rf"^module\s+{module}\b", f"module {routed_module}",
                                          lines[netlist_start])
            copy = os.path.join(args.out_dir, f"{routed_module}.v")
            with open(copy, "w") as out:
                out.write("\n".join(lines) + "\n")
            scope = f"g_routed_{index}.u_unit"
            branches.append((condition, routed_module, f"g_routed_{index}"))
            binds.append(f'bind {module} hsl_gate_unit_list #(.Unit("{spec}"), .Match({condition})) '
                         f"u_gate_unit_list_{len(binds)} ();")
            table.append(f"{spec}\t{scope}\t{copy}\t{netlist}")
            files.append(copy)
            print(f"unit: {spec} from {netlist} as {routed_module}")

        # Keep the RTL under another name for every other instance
        rtl_module = f"{module}_rtl"
        rtl_copy = list(rtl_lines)
        rtl_copy[start] = re.sub(rf"^(\s*module\s+){module}\b", rf"\g<1>{rtl_module}", rtl_copy[start])
        rtl_copy_path = os.path.join(args.out_dir, f"{rtl_module}.sv")
        with open(rtl_copy_path, "w") as out:
            out.write("\n".join(rtl_copy) + "\n")

        # Wrapper with the RTL module's own header
        body = [f"// {module} with routed netlists for the parameters they were built with", ""]
        body.extend(rtl_lines[start:end + 1])
        body.append("")
        for index, (condition, routed_module, label) in enumerate(branches):
            keyword = "if" if index == 0 else "end else if"
            body.append(f"  {keyword} ({condition}) begin : {label}")
            body.append(f'    initial $display("gate-routed %m {routed_module}");')
            body.append("")
            body.append(f"    {routed_module} u_unit (")
            body.extend(connections(ports, "        "))
            body.append("    );")
        body.append("  end else begin : g_rtl")
        if parameters:
            body.append(f"    {rtl_module} #(")
            body.extend(f"        .{name}({name})" + ("," if index < len(names) - 1 else "")
                        for index, name in enumerate(names))
            body.append("    ) u_unit (")
        else:
            body.append(f"    {rtl_module} u_unit (")
        body.extend(connections(ports, "        "))
        body.append("    );")
        body.append("  end")
        body.append("")
        body.append("endmodule")
        wrapper_path = os.path.join(args.out_dir, f"{module}.sv")
        with open(wrapper_path, "w") as out:
            out.write("\n".join(body) + "\n")
        files.extend([rtl_copy_path, wrapper_path])
        print(f"unit: {module} keeps its RTL as {rtl_module} for other parameters")

    with open(os.path.join(args.out_dir, "units.f"), "w") as out:
        out.write("\n".join(files) + "\n")
    with open(os.path.join(args.out_dir, "hsl_gate_units.sv"), "w") as out:
        out.write("\n".join(binds) + "\n")
    with open(os.path.join(args.out_dir, "units.tsv"), "w") as out:
        out.write("\n".join(table) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
