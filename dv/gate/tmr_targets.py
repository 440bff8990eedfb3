#!/usr/bin/env python3
"""Triplicated flops of a netlist against the RTL, and upsets chosen among them."""

import argparse
import random
import re
import sys

COPY_PATTERN = re.compile(r"^(?P<path>.*)\.copy(?P<copy>[012])_q(?:\[(?P<bit>\d+)\])?(?P<tail>.*)$")
INSTANCE_PATTERN = re.compile(r"^\s*(?P<cell>sg13g2_\w+)\s+(?P<name>\\\S+|\w+)\s*\(")
FLOP_CELL = re.compile(r"^sg13g2_(s?df|dl[hl])")
PIN_PATTERN = re.compile(r"\.(?P<pin>\w+)\s*\(\s*(?P<net>\\\S+\s|[^()\s]+)\s*\)")


def read_rtl_registers(log_path, prefix):
    """Triplicated registers that the RTL simulation listed, as path to width."""
    registers = {}
    with open(log_path) as log:
        for line in log:
            if not line.startswith("tmr-register "):
                continue
            _, path, width = line.split()
            path = path.removesuffix(".u_gate_tmr_list")
            if not path.startswith(prefix):
                sys.exit(f"tmr: {path} is outside {prefix}")
            registers[path[len(prefix):]] = int(width)
    if not registers:
        sys.exit(f"tmr: {log_path} lists no triplicated register")
    return registers


def read_netlist_flops(netlist_path):
    """Flip-flops of the netlist: instance name to cell and Q net, read line by line."""
    flops = {}
    current = None
    with open(netlist_path) as netlist:
        for line in netlist:
            if current is None:
                match = INSTANCE_PATTERN.match(line)
                if match and FLOP_CELL.match(match.group("cell")):
                    name = match.group("name").lstrip("\\")
                    current = [name, match.group("cell"), None]
                continue
            pin = PIN_PATTERN.search(line)
            if pin and pin.group("pin") == "Q":
                current[2] = pin.group("net").strip()
            if ");" in line:
                flops[current[0]] = (current[1], current[2])
                current = None
    return flops


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist")
    parser.add_argument("--rtl-log", required=True)
    parser.add_argument("--prefix", default="tb.u_dut.")
    parser.add_argument("--upsets", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--last", type=int, default=0)
    parser.add_argument("--dut", default="u_dut")
    parser.add_argument("--unit", action="append", default=[],
                        help="PATH[:SCOPE]=NETLIST: the netlist of one instance, placed at SCOPE below "
                             "the instance in the replay, the rest being RTL")
    parser.add_argument("--out")
    args = parser.parse_args()
    if bool(args.netlist) == bool(args.unit):
        sys.exit("tmr: give either --netlist or --unit")

    registers = read_rtl_registers(args.rtl_log, args.prefix)

    # Read the whole netlist, or each unit's netlist with the scope of its instance
    flops = {}
    if args.netlist:
        for name, (cell, q_net) in read_netlist_flops(args.netlist).items():
            flops[name] = (cell, q_net, "")
    else:
        scopes = []
        for entry in args.unit:
            place, netlist = entry.split("=", 1)
            path, _, inner = place.partition(":")
            scopes.append(path + ".")
            unit_flops = read_netlist_flops(netlist)
            unit_registers = [name for name in registers if name.startswith(path + ".")]
            print(f"tmr: {path}: {len(unit_registers)} triplicated registers, {len(unit_flops)} flops in {netlist}")
            if not unit_registers:
                sys.exit(f"tmr: the RTL lists no triplicated register in {path}")
            # The RTL run names registers from the instance, the replay reaches the flops through the wrapper
            replay_scope = f"{path}.{inner}." if inner else f"{path}."
            for name, (cell, q_net) in unit_flops.items():
                flops[f"{path}.{name}"] = (cell, q_net, replay_scope)
        registers = {name: width for name, width in registers.items()
                     if any(name.startswith(scope) for scope in scopes)}
    print(f"tmr: {len(registers)} triplicated registers in the RTL, {len(flops)} flops in the netlist")

    # Pair every copy bit of the RTL with its netlist flop
    found = {}
    for name, (cell, q_net, scope) in flops.items():
        # Units that synthesis built apart are joined to their path by a slash
        match = COPY_PATTERN.match(name.replace("/", "."))
        if not match:
            continue
        path = match.group("path")
        if path not in registers:
            continue
        bit = int(match.group("bit") or 0)
        found[(path, int(match.group("copy")), bit)] = (name, q_net, scope)

    expected = 3 * sum(registers.values())
    missing = [(path, copy, bit) for path, width in sorted(registers.items())
               for copy in range(3) for bit in range(width) if (path, copy, bit) not in found]
    unconnected = [key for key, (_, q_net, _) in found.items() if q_net is None]
    print(f"tmr: {expected} copy bits in the RTL, {len(found)} copy flops in the netlist")
    for path, copy, bit in missing[:20]:
        print(f"tmr: MISSING {path}.copy{copy}_q[{bit}]")
    for path, copy, bit in unconnected[:20]:
        print(f"tmr: NO Q NET {path}.copy{copy}_q[{bit}]")
    if missing or unconnected or len(found) != expected:
        print(f"tmr: FAILED, {len(missing)} copy bits have no flop of their own")
        return 1
    print("tmr: every copy bit has a flop of its own")

    # Pick upsets: one copy bit each, forced inverted on its Q net for one cycle
    if args.upsets:
        if not args.out or args.last <= args.first:
            sys.exit("tmr: upsets need --out and a cycle range")
        draw = random.Random(args.seed)
        keys = sorted(found)
        cycles = sorted(draw.sample(range(args.first, args.last), args.upsets))
        with open(args.out, "w") as out:
            out.write("// Upsets drawn from the netlist flops\n")
            out.write("reg upset_value;\n\ninitial begin\n")
            for index, cycle in enumerate(cycles):
                path, copy, bit = draw.choice(keys)
                _, net, scope = found[(path, copy, bit)]
                if net.startswith("\\"):
                    net = net + " "
                target = f"{args.dut}.{scope}{net}"
                out.write(f"  // {path}.copy{copy}_q[{bit}]\n")
                out.write(f"  wait_cycle({cycle});\n")
                out.write(f"  upset_value = ~{target};\n")
                out.write(f"  force {target} = upset_value;\n")
                out.write("  @(negedge clk);\n")
                out.write(f"  release {target};\n")
                out.write("  upsets_done = upsets_done + 1;\n")
            out.write("end\n")
        print(f"tmr: {args.upsets} upsets between cycles {args.first} and {args.last} in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
