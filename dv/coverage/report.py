#!/usr/bin/env python3
# Coverage report against the sign-off figures

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

KINDS = ("line", "branch")
SIMULATION_ONLY = "@simulation-only"
FUNCTIONS = "@function:"
NO_POINTS = "@no-points"
DECLARED_COVER = re.compile(r"`HSL_COVER\(\s*(\w+)\s*,")
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVERAGE_OFF = re.compile(r'^coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)-(\d+)\s*$')
COVERAGE_OFF_FILE = re.compile(r'^coverage_off\s+-file\s+"([^"]+)"\s*$')


def fail(message):
    sys.exit(f"coverage: {message}")


def read_points(path):
    points = []
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                fail(f"cannot parse line {number} of {path}")
            pairs = [pair.split("\x02", 1) for pair in match.group(1).split("\x01") if pair]
            if any(len(pair) != 2 for pair in pairs):
                fail(f"cannot parse line {number} of {path}")
            fields = dict(pairs)
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no point")
    return points


def read_exclusions(path):
    rules = []
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            where = f"{path}:{number}"
            if len(parts) != 4 or len(parts[3].split()) < 3:
                fail(f"{where} needs path | type | pattern | reason")
            pattern, kind = parts[2], parts[1]
            if kind not in KINDS + ("any",):
                fail(f"{where} has unknown type {kind}")
            if pattern.startswith("@") and pattern not in (SIMULATION_ONLY, NO_POINTS) and not pattern.startswith(FUNCTIONS):
                fail(f"{where} has unknown selector {pattern}")
            if not pattern.startswith("@"):
                try:
                    re.compile(pattern)
                except re.error:
                    fail(f"{where} has a pattern that is not a regular expression")
            rules.append({"where": where, "glob": parts[0], "kind": kind, "pattern": pattern, "used": 0})
    return rules


class Source:
    """One RTL file with the line sets that the region selectors take."""

    def __init__(self, path):
        try:
            with open(path, encoding="utf-8") as handle:
                self.lines = handle.read().splitlines()
        except OSError as error:
            fail(f"cannot read source {path}: {error.strerror}")
        self.simulation_only = set()
        self.functions = defaultdict(set)
        stack = []
        function = None
        for number, text in enumerate(self.lines, 1):
            words = text.split()
            directive = words[0] if words else ""

            # Track `ifndef SYNTHESIS, and its `else
            if directive in ("`ifdef", "`ifndef"):
                synthesis = len(words) > 1 and words[1] == "SYNTHESIS"
                stack.append([synthesis, synthesis and directive == "`ifndef"])
            elif directive == "`else" and stack:
                stack[-1][1] = stack[-1][0] and not stack[-1][1]
            elif directive == "`endif" and stack:
                stack.pop()
            if any(inside for _, inside in stack):
                self.simulation_only.add(number)

            # Track function bodies by name
            match = re.search(r"\bfunction\b.*?(\w+)\s*\(", text)
            if match:
                function = match.group(1)
            if function:
                self.functions[function].add(number)
            if re.search(r"\bendfunction\b", text):
                function = None

    def text(self, number):
        return self.lines[number - 1] if 1 <= number <= len(self.lines) else ""

    def takes(self, pattern, number):
        if pattern == NO_POINTS:
            return False
        if pattern == SIMULATION_ONLY:
            return number in self.simulation_only
        if pattern.startswith(FUNCTIONS):
            names = pattern[len(FUNCTIONS):].split(",")
            return any(number in self.functions[name.strip()] for name in names)
        return re.search(pattern, self.text(number)) is not None


def check_config(path, rules, sources, prefix):
    """Every line range that the build config turns off must be the body of an excluded function."""
    status = 0
    counted = [str(file) for file in Path(prefix).rglob("*.sv")]
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")
    with handle:
        for number, text in enumerate(handle, 1):
            if not text.strip().startswith("coverage_off"):
                continue
            match = COVERAGE_OFF.match(text.strip())
            if not match:
                # Whole files may be turned off only outside the counted RTL
                whole = COVERAGE_OFF_FILE.match(text.strip())
                if not whole or any(fnmatch.fnmatch(file, whole.group(1)) for file in counted):
                    print(f"coverage: {path}:{number} turns off coverage of the RTL in a form "
                          "that the exclusion list cannot check")
                    status = 1
                continue
            file, first, last = match.group(1), int(match.group(2)), int(match.group(3))
            source = sources.setdefault(file, Source(file))
            span = set(range(first, last + 1))
            rule = next(
                (
                    rule
                    for rule in rules
                    if rule["pattern"].startswith(FUNCTIONS)
                    and fnmatch.fnmatch(file, rule["glob"])
                    and any(
                        source.functions[name.strip()] == span
                        for name in rule["pattern"][len(FUNCTIONS):].split(",")
                    )
                ),
                None,
            )
            if rule:
                rule["used"] += 1
            else:
                print(f"coverage: {path}:{number} turns off lines {first}-{last} of {file}, "
                      "which are not the body of a function in the exclusion list")
                status = 1
    return status


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Coverage report against the sign-off figures")
    parser.add_argument("data", help="merged Verilator coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--prefix", default="rtl/", help="path prefix of the counted files")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--missed", required=True, help="output list of the points not reached")
    parser.add_argument("--covers", required=True, help="output list of the cover points")
    parser.add_argument("--config", required=True, help="Verilator configuration of the coverage build")
    parser.add_argument("--files", action="append", default=[], metavar="PREFIX",
                        help="also list the files under PREFIX with their own subtotal")
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    sources = {}
    config_status = check_config(args.config, rules, sources, args.prefix)

    # Fold instances: a point is reached when any instance reached it
    points = defaultdict(int)
    spans = {}
    covers = defaultdict(int)
    for fields, count in read_points(args.data):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if not path.startswith(args.prefix):
            continue
        if kind in KINDS:
            key = (path, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
            points[key] += count
            spans[key] = fields.get("S", fields["l"])
        elif fields.get("page", "").startswith("v_user/"):
            module = re.sub(r"__\w+$", "", fields["page"].split("/", 1)[1])
            covers[(f"{module}.{fields.get('o', '?')}", f"{path}:{fields.get('l', '?')}")] += count
        else:
            fail(f"unknown point type '{kind}' in {path}")
    if not points:
        fail(f"no line or branch point under {args.prefix}")

    # Apply the exclusions and count per file
    totals = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    for key, count in sorted(points.items()):
        path, number, _, kind, comment = key
        source = sources.setdefault(path, Source(path))
        rule = next(
            (
                rule
                for rule in rules
                if fnmatch.fnmatch(path, rule["glob"])
                and rule["kind"] in (kind, "any")
                and source.takes(rule["pattern"], number)
            ),
            None,
        )
        if rule:
            rule["used"] += 1
            totals[path]["excluded"] += 1
            continue
        totals[path][kind][1] += 1
        if count:
            totals[path][kind][0] += 1
        else:
            missed.append(f"{path}:{number}\t{kind}\t{comment}\t{spans[key]}\t{source.text(number).strip()}")

    # Print the per-file table, a subtotal per folder and the totals
    def add(into, row):
        for kind in KINDS:
            into[kind][0] += row[kind][0]
            into[kind][1] += row[kind][1]
        into["excluded"] += row["excluded"]

    def show(name, row):
        cells = [f"{percent(*row[kind]):5.1f}% {row[kind][0]:>5}/{row[kind][1]:<5}" for kind in KINDS]
        print(f"{name:<{width}}  {cells[0]:>18}  {cells[1]:>18}  {row['excluded']:>8}")

    def empty():
        return {"line": [0, 0], "branch": [0, 0], "excluded": 0}

    width = max(len(path) for path in totals)
    print(f"{'File':<{width}}  {'Lines':<18}  {'Branches':<18}  Excluded")
    folders = defaultdict(empty)
    grand = empty()
    for path in sorted(totals):
        show(path, totals[path])
        add(folders[path.rsplit("/", 1)[0] + "/"], totals[path])
        add(grand, totals[path])
    print()
    for folder in sorted(folders):
        show(folder, folders[folder])
    show("Total", grand)

    # List the chosen files apart, so that one unit's own figures can be read
    status = 0
    for prefix in args.files:
        chosen = [path for path in sorted(totals) if path.startswith(prefix)]
        print()
        if not chosen:
            print(f"coverage: no counted file under {prefix}")
            status = 1
            continue
        subtotal = empty()
        for path in chosen:
            show(path, totals[path])
            add(subtotal, totals[path])
        show(f"Total under {prefix}", subtotal)

    with open(args.missed, "w", encoding="utf-8") as handle:
        handle.writelines(text + "\n" for text in missed)
    print(f"coverage: {len(missed)} points not reached, listed in {args.missed}")

    # A module that no test elaborates has no point, so it would drop out of the totals.
    # A file that holds no statement can be exempted by name, with its reason.
    status |= config_status
    silent = sorted(str(path) for path in Path(args.prefix).rglob("*.sv") if str(path) not in totals)
    for path in silent:
        if path.endswith("_pkg.sv"):
            continue
        rule = next(
            (rule for rule in rules if rule["pattern"] == NO_POINTS and fnmatch.fnmatch(path, rule["glob"])),
            None,
        )
        if rule:
            rule["used"] += 1
            print(f"coverage: {path} has no point and is excluded ({rule['where']})")
        else:
            print(f"coverage: {path} has no point; no test elaborated it")
            status = 1
    for rule in rules:
        if not rule["used"]:
            print(f"coverage: exclusion {rule['where']} takes no point")
            status = 1

    # Every cover property written in the RTL must appear in the data
    for path in sorted(Path(args.prefix).rglob("*.sv")):
        module = path.stem
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                match = DECLARED_COVER.search(text)
                if match and not text.lstrip().startswith("`define"):
                    name = f"{module}.{match.group(1)}"
                    if not any(key[0] == name for key in covers):
                        covers[(name, f"{path}:{number} (no data)")] = 0

    # Check the cover points
    lines = [f"{'hit' if count else 'MISSED':<7}{count:>10}  {name}  {where}" for (name, where), count in sorted(covers.items())]
    with open(args.covers, "w", encoding="utf-8") as handle:
        handle.writelines(text + "\n" for text in lines)
    hit = sum(1 for count in covers.values() if count)
    print(f"cover points: {hit} of {len(covers)} hit")
    for text in lines:
        if text.startswith("MISSED"):
            print(f"  {text}")
    if not covers or hit < len(covers):
        status = 1

    for kind in KINDS:
        figure = percent(*grand[kind])
        if grand[kind][1] == 0:
            print(f"coverage: no {kind} point is counted")
            status = 1
        elif figure < args.threshold:
            print(f"coverage: {kind} coverage {figure:.1f}% is under {args.threshold:.0f}%")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
