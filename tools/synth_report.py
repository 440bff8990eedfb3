#!/usr/bin/env python3
"""Summary of the synthesis and timing reports; fails on a missing or unreadable report."""

import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO_PREFIX = "RM_IHPSG13_"
FLOP_CELL = re.compile(r"^sg13g2_(s?df|dl)")
CLOCK_PORTS = {"clk_i"}
BLOCKS_LISTED = 25
UNCONSTRAINED_NS = 1e20


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path}: missing or empty")
    return path.read_text().splitlines()


def parse_results(path):
    """Figures of the synthesis run."""
    figures = {}
    for line in read_lines(path):
        if not line.strip() or line.startswith("#") or line.startswith("slacks are by"):
            continue
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) "
                         r"(\S+)(?: \w+)?$", line)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line}")
        figures[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    return figures


def parse_cells(path):
    """Cell counts and areas of the flat netlist."""
    cells = {}
    area = None
    sequential = None
    for line in read_lines(path):
        text = line.strip()
        if not text or text.startswith("==="):
            continue
        match = re.match(r"^(\d+)\s+-\s+(ports|port bits)$", text)
        if match:
            continue
        match = re.match(r"^(\d+)\s+([\d.]+)\s+cells$", text)
        if match:
            area = float(match.group(2))
            continue
        match = re.match(r"^(\d+)\s+([\d.]+)\s+(\S+)$", text)
        if match:
            cells[match.group(3)] = (int(match.group(1)), float(match.group(2)))
            continue
        match = re.match(r"^Chip area for module '.*': ([\d.]+)$", text)
        if match:
            continue
        match = re.match(r"^of which used for sequential elements: ([\d.]+) \(([\d.]+)%\)$", text)
        if match:
            sequential = float(match.group(1))
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    if area is None or not cells:
        raise ReportError(f"{path}: no cell table")
    return cells, area, sequential


def parse_settings(path):
    """Top and kept modules of the run, from the settings that synth.sh wrote."""
    settings = {}
    for line in read_lines(path):
        match = re.match(r"^set (\w+) \{(.*)\}$", line)
        if match:
            settings[match.group(1)] = match.group(2).split()
    for key in ("top", "keep_modules"):
        if key not in settings:
            raise ReportError(f"{path}: no '{key}' setting")
    return settings["top"][0], settings["keep_modules"]


def parse_modules(path):
    """Own cells, flops and macros of every module of the hierarchical report."""
    modules = {}
    current = None
    in_hierarchy = False
    in_submodules = False
    for line in read_lines(path):
        text = line.strip()
        if not text:
            continue
        match = re.match(r"^=== (.+) ===$", text)
        if match:
            in_hierarchy = match.group(1) == "design hierarchy"
            current = None if in_hierarchy else match.group(1)
            if current is not None:
                modules[current] = {"cells": None, "flops": 0, "macros": 0, "submodules": {}}
            in_submodules = False
            continue
        # The design totals repeat the flat report, which is read on its own
        if in_hierarchy:
            continue
        if current is None:
            raise ReportError(f"{path}: line before the first module: {line}")
        module = modules[current]
        match = re.match(r"^(\d+)\s+-\s+(ports|port bits)$", text)
        if match:
            continue
        match = re.match(r"^(\d+)\s+-\s+submodules$", text)
        if match:
            in_submodules = True
            continue
        match = re.match(r"^(\d+)\s+-\s+(\S+)$", text)
        if match and in_submodules:
            module["submodules"][match.group(2)] = int(match.group(1))
            continue
        match = re.match(r"^(\d+)\s+([\d.]+)\s+cells$", text)
        if match:
            module["cells"] = int(match.group(1))
            continue
        match = re.match(r"^(\d+)\s+([\d.]+)\s+(\S+)$", text)
        if match:
            if FLOP_CELL.match(match.group(3)):
                module["flops"] += int(match.group(1))
            elif match.group(3).startswith(MACRO_PREFIX):
                module["macros"] += int(match.group(1))
            continue
        if re.match(r"^Chip area for (top )?module '.*': [\d.]+$", text):
            continue
        if re.match(r"^of which used for sequential elements: [\d.]+ \([\d.]+%\)$", text):
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    for name, module in modules.items():
        if module["cells"] is None:
            raise ReportError(f"{path}: module {name} has no cell count")
    if not modules:
        raise ReportError(f"{path}: no module")
    return modules


def base_name(module):
    """Module name of the text, without the suffix of a parameter variant."""
    return re.sub(r"(__[0-9a-f]+|\$v?\d+)+$", "", module.lstrip("\\"))


def unit_table(modules, top, keep_modules, totals):
    """Cells, flops and macros of each kept unit, summed over its copies, and of the rest of the top."""
    # Copies of a module in the whole design: its count in each parent times the parent's copies
    copies = {}

    def copies_of(name, seen=()):
        if name in copies:
            return copies[name]
        if base_name(name) == top:
            return 1
        if name in seen:
            raise ReportError(f"module {name} contains itself")
        total = 0
        for parent_name, parent in modules.items():
            count = parent["submodules"].get(name, 0)
            if count:
                total += count * copies_of(parent_name, seen + (name,))
        copies[name] = total
        return total

    units = {}
    for name, module in modules.items():
        unit = base_name(name)
        if unit not in keep_modules and unit != top:
            raise ReportError(f"module {name} was kept but is neither the top nor a kept unit")
        count = copies_of(name)
        if count == 0:
            raise ReportError(f"module {name} is placed nowhere")
        entry = units.setdefault(unit, {"copies": 0, "cells": 0, "flops": 0, "macros": 0})
        entry["copies"] += count
        for key in ("cells", "flops", "macros"):
            entry[key] += count * module[key]
    summed = {key: sum(entry[key] for entry in units.values()) for key in ("cells", "flops", "macros")}
    if summed != totals:
        raise ReportError(f"units add up to {summed}, the flat netlist has {totals}")
    return units


def print_unit_table(units, top, keep_modules):
    print("synth: by unit, own cells without the kept units below (copies, cells, flops, macros)")
    order = [name for name in keep_modules if name in units] + [top]
    for name in order:
        entry = units[name]
        label = f"{name} (rest)" if name == top and keep_modules else name
        print(f"  {label:28s} {entry['copies']:4d} {entry['cells']:9d} {entry['flops']:8d} {entry['macros']:5d}")


def parse_timing(path):
    """Sections of one corner's timing report."""
    sections = {}
    current = None
    for line in read_lines(path):
        if line.startswith("== "):
            current = line[3:].split()[0]
            sections[current] = []
            continue
        if current is None:
            raise ReportError(f"{path}: line before the first section: {line}")
        sections[current].append(line)
    for name in ("corner", "setup", "hold", "setup_paths", "hold_paths", "units", "blocks", "ports"):
        if name not in sections:
            raise ReportError(f"{path}: no section '{name}'")

    result = {"ports": {"input": [], "output": []}, "setup_paths": [], "hold_paths": [], "units": {},
              "blocks": {}}
    for kind in ("setup", "hold"):
        values = {}
        for line in sections[kind]:
            match = re.match(r"^(worst_slack|total_negative_slack) (-?[\d.]+(?:e[-+]?\d+)?)$", line)
            if not match:
                raise ReportError(f"{path}: unparsed line in {kind}: {line}")
            values[match.group(1)] = float(match.group(2))
        if len(values) != 2:
            raise ReportError(f"{path}: {kind} lacks a figure")
        # The timer gives an infinite slack where no path is constrained
        if not abs(values["worst_slack"]) < UNCONSTRAINED_NS:
            raise ReportError(f"{path}: {kind} has no constrained path")
        result[kind] = values
    for kind in ("setup_paths", "hold_paths"):
        for line in sections[kind]:
            match = re.match(r"^path (-?[\d.]+) (\S+) (\S+)$", line)
            if not match:
                raise ReportError(f"{path}: unparsed line in {kind}: {line}")
            result[kind].append((float(match.group(1)), match.group(2), match.group(3)))
    for line in sections["units"]:
        match = re.match(r"^unit (\S+) (\d+) (\S+) (\d+) (\S+) (\d+)$", line)
        if not match:
            raise ReportError(f"{path}: unparsed line in units: {line}")
        try:
            setup, hold = (float(match.group(index)) for index in (3, 5))
        except ValueError:
            raise ReportError(f"{path}: unparsed slack in units: {line}") from None
        result["units"][match.group(1)] = (int(match.group(2)), setup, int(match.group(4)), hold,
                                           int(match.group(6)))
    if not result["units"]:
        raise ReportError(f"{path}: no unit in units")
    for line in sections["blocks"]:
        match = re.match(r"^block (\S+) (\d+) (\S+) (\d+)$", line)
        if not match:
            raise ReportError(f"{path}: unparsed line in blocks: {line}")
        try:
            setup = float(match.group(3))
        except ValueError:
            raise ReportError(f"{path}: unparsed slack in blocks: {line}") from None
        result["blocks"][match.group(1)] = (int(match.group(2)), setup, int(match.group(4)))
    for line in sections["ports"]:
        match = re.match(r"^(input|output) (\S+)$", line)
        if not match:
            raise ReportError(f"{path}: unparsed line in ports: {line}")
        result["ports"][match.group(1)].append(match.group(2))
    for direction in ("input", "output"):
        if not result["ports"][direction]:
            raise ReportError(f"{path}: no {direction} in ports")
    return result


def check_port_delays(sdc_path, ports):
    """Every input but the clock and every output has a minimum and a maximum delay."""
    delays = defaultdict(set)
    text = "\n".join(read_lines(sdc_path)).replace("\\\n", " ")
    for line in text.splitlines():
        match = re.match(r"^set_(input|output)_delay\s+(.*)\[get_ports \{(.+)\}\]\s*$", line)
        if not match:
            continue
        # The options may stand before or after the delay value
        options = match.group(2)
        limits = {"min", "max"}
        if "-min" in options.split():
            limits = {"min"}
        elif "-max" in options.split():
            limits = {"max"}
        for port in match.group(3).split():
            delays[(match.group(1), port)] |= limits
    missing = []
    for direction in ("input", "output"):
        for port in ports[direction]:
            if port in CLOCK_PORTS:
                continue
            have = delays.get((direction, port), set())
            if have != {"min", "max"}:
                missing.append(f"{port} ({direction}, has {sorted(have) or 'none'})")
    return missing


def unit_of(pin):
    """Top-level instance that holds a path end, with its generate scope, or 'ports'."""
    if "/" not in pin:
        return "ports"
    scope = []
    for part in re.split(r"[./]", pin.rsplit("/", 1)[0]):
        scope.append(part)
        if part.startswith("u_"):
            return ".".join(scope)
    return "top"


def main():
    area_only = len(sys.argv) == 3 and sys.argv[1] == "--area"
    if len(sys.argv) < 3 or (sys.argv[1] == "--area" and not area_only):
        print("usage: synth_report.py OUT_DIR CORNER... | synth_report.py --area OUT_DIR", file=sys.stderr)
        return 2
    out_dir = Path(sys.argv[2] if area_only else sys.argv[1])
    corners = [] if area_only else sys.argv[2:]
    try:
        results = parse_results(out_dir / "results.rpt")
        cells, area, sequential = parse_cells(out_dir / "cells.rpt")
        top, keep_modules = parse_settings(out_dir / "settings.tcl")
        modules = parse_modules(out_dir / "cells_by_module.rpt")
        totals = {
            "cells": int(results["cells"]),
            "flops": sum(count for name, (count, _) in cells.items() if FLOP_CELL.match(name)),
            "macros": sum(count for name, (count, _) in cells.items() if name.startswith(MACRO_PREFIX)),
        }
        units = unit_table(modules, top, keep_modules, totals)
        timing = {corner: parse_timing(out_dir / f"timing_{corner}.rpt") for corner in corners}
        missing = {corner: check_port_delays(out_dir / f"timing_{corner}.sdc", timing[corner]["ports"])
                   for corner in corners}
    except ReportError as error:
        print(f"synth: FAILED: {error}")
        return 1

    flops = sum(count for name, (count, _) in cells.items() if FLOP_CELL.match(name))
    macros = sum(count for name, (count, _) in cells.items() if name.startswith(MACRO_PREFIX))
    macro_area = sum(cell_area for name, (_, cell_area) in cells.items() if name.startswith(MACRO_PREFIX))
    if sequential is None and flops:
        print(f"synth: FAILED: {out_dir / 'cells.rpt'}: no area of sequential elements")
        return 1
    print(f"synth: cells {results['cells']}, area {area:.0f} um2 "
          f"({macro_area:.0f} um2 in macros, {sequential or 0:.0f} um2 in flops)")
    print(f"synth: flops {flops}, macros {macros}")
    print(f"synth: estimate at the mapping corner: worst slack {results['worst slack']} ns, "
          f"total negative slack {results['total negative slack']} ns")
    print_unit_table(units, top, keep_modules)

    status = 0
    for corner in corners:
        setup = timing[corner]["setup"]
        hold = timing[corner]["hold"]
        print(f"timing {corner}: setup worst {setup['worst_slack']:.3f} ns, "
              f"total {setup['total_negative_slack']:.3f} ns; hold worst {hold['worst_slack']:.3f} ns, "
              f"total {hold['total_negative_slack']:.3f} ns")
        if missing[corner]:
            status = 1
            print(f"timing {corner}: FAILED: {len(missing[corner])} ports lack a minimum or maximum delay")
            for port in missing[corner][:10]:
                print(f"timing {corner}:   {port}")

    # Worst slack by unit at each corner, with the worst path of the unit where it is listed
    for corner in corners:
        print(f"timing {corner}: by unit (ends, worst setup, failing setup ends, worst hold, failing hold ends)")
        units = timing[corner]["units"]
        for unit, (ends, setup, setup_fail, hold, hold_fail) in sorted(units.items(),
                                                                         key=lambda item: item[1][1]):
            print(f"  {unit:34s} {ends:7d} {setup:9.3f} {setup_fail:7d} {hold:9.3f} {hold_fail:7d}")
        blocks = sorted(timing[corner]["blocks"].items(), key=lambda item: item[1][1])
        print(f"timing {corner}: worst blocks (ends, worst setup, failing setup ends)")
        for block, (ends, setup, setup_fail) in blocks[:BLOCKS_LISTED]:
            print(f"  {block:60s} {ends:7d} {setup:9.3f} {setup_fail:7d}")
        for kind in ("setup_paths", "hold_paths"):
            worst = {}
            for slack, start, end in timing[corner][kind]:
                unit = unit_of(end)
                if slack < 0 and (unit not in worst or slack < worst[unit][0]):
                    worst[unit] = (slack, start, end)
            for unit, (slack, start, end) in sorted(worst.items(), key=lambda item: item[1][0]):
                print(f"timing {corner}: worst {kind.split('_')[0]} path of {unit}: {slack:.3f} ns, "
                      f"{start} -> {end}")

    for corner in corners:
        setup = timing[corner]["setup"]["worst_slack"]
        hold = timing[corner]["hold"]["worst_slack"]
        verdict = "met" if setup >= 0 and hold >= 0 else "NOT met"
        print(f"timing {corner}: 96 MHz {verdict} before placement")
    return status


if __name__ == "__main__":
    sys.exit(main())
