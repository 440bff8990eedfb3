#!/usr/bin/env python3
"""Line, branch and cover-point report of a merged Verilator coverage file."""

import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict

LINE_TYPES = ("line", "branch")
COVER_TYPES = ("user", "covergroup")
# Pattern that selects every point inside `ifndef SYNTHESIS
SIMULATION_ONLY = "@simulation-only"
# Pattern that selects the bodies of the named functions
FUNCTION_PREFIX = "@function:"


def parse_points(path):
    """Yield (fields, count) for every point of a coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)\s*$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = pattern.match(text)
            if not match:
                sys.exit(f"coverage: cannot parse line {number} of {path}")
            fields = {}
            for pair in match.group(1).split("\x01"):
                if not pair:
                    continue
                key, _, value = pair.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def read_exclusions(path):
    """Read exclusions: path glob | type | regex | reason."""
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) < 4:
                sys.exit(f"coverage: {path}:{number} needs path | type | pattern | reason")
            glob, kind, reason = parts[0], parts[1], parts[-1]
            regex = "|".join(parts[2:-1])
            if regex.startswith("@") and regex != SIMULATION_ONLY and not regex.startswith(FUNCTION_PREFIX):
                sys.exit(f"coverage: {path}:{number} has unknown selector {regex}")
            if kind not in LINE_TYPES + ("any",):
                sys.exit(f"coverage: {path}:{number} has unknown type {kind}")
            if len(reason.split()) < 3:
                sys.exit(f"coverage: {path}:{number} gives no reason")
            rules.append(
                {
                    "where": f"{path}:{number}",
                    "glob": glob,
                    "kind": kind,
                    "pattern": regex,
                    "regex": None if regex.startswith("@") else re.compile(regex),
                    "reason": reason,
                    "used": 0,
                }
            )
    return rules


class Sources:
    """Source lines by file, read once."""

    def __init__(self):
        self.files = {}
        self.regions = {}

    def line(self, path, number):
        if path not in self.files:
            try:
                with open(path, encoding="utf-8", errors="replace") as handle:
                    self.files[path] = handle.read().splitlines()
            except OSError:
                self.files[path] = []
        lines = self.files[path]
        if 1 <= number <= len(lines):
            return lines[number - 1]
        return ""

    def in_function(self, path, number, names):
        """Tell whether a line lies in the body of one of the named functions."""
        self.line(path, 1)
        inside = False
        for index, text in enumerate(self.files[path], 1):
            match = re.search(r"\bfunction\b.*?(\w+)\s*\(", text)
            if match and match.group(1) in names:
                inside = True
            if inside and index == number:
                return True
            if inside and re.search(r"\bendfunction\b", text):
                inside = False
            if index >= number:
                return False
        return False

    def simulation_only(self, path, number):
        """Tell whether a line lies inside `ifndef SYNTHESIS."""
        if path not in self.regions:
            self.line(path, 1)
            inside = set()
            stack = []
            for index, text in enumerate(self.files[path], 1):
                words = text.split()
                directive = words[0] if words else ""
                if directive in ("`ifdef", "`ifndef"):
                    synthesis = len(words) > 1 and words[1] == "SYNTHESIS"
                    stack.append([synthesis, synthesis and directive == "`ifndef"])
                elif directive == "`else" and stack:
                    stack[-1][1] = stack[-1][0] and not stack[-1][1]
                elif directive == "`endif" and stack:
                    stack.pop()
                if any(entry[1] for entry in stack):
                    inside.add(index)
            self.regions[path] = inside
        return number in self.regions[path]


def matches(rule, sources, path, number, text):
    """Tell whether an exclusion takes the point that starts on a line."""
    pattern = rule["pattern"]
    if pattern == SIMULATION_ONLY:
        return sources.simulation_only(path, number)
    if pattern.startswith(FUNCTION_PREFIX):
        names = set(pattern[len(FUNCTION_PREFIX):].replace(",", " ").split())
        return sources.in_function(path, number, names)
    return bool(rule["regex"].search(text))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--prefix", default="rtl/", help="files counted for line and branch")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--missed", help="file that receives every point not reached")
    parser.add_argument("--covers", help="file that receives every cover point")
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    sources = Sources()

    # Merge instances: a point is reached when any instance reached it
    points = {}
    covers = {}
    for fields, count in parse_points(args.data):
        kind = fields.get("t", "")
        path = fields.get("f", "")
        if kind in LINE_TYPES:
            if not path.startswith(args.prefix):
                continue
            key = (path, int(fields.get("l", 0)), int(fields.get("n", 0)), kind, fields.get("o", ""))
            entry = points.setdefault(key, {"count": 0, "instances": 0})
            entry["count"] += count
            entry["instances"] += 1
        elif kind in COVER_TYPES:
            if kind == "user":
                name = fields.get("h", fields.get("o", "?"))
                # Fold the parameter variants that Verilator names module__Rn
                module = re.sub(r"__[A-Z]\w*$", "", fields.get("page", "").split("/", 1)[-1])
                label = f"{module}.{fields.get('o', '?')}"
            else:
                name = fields.get("h", "?")
                label = name
            key = (kind, label)
            entry = covers.setdefault(
                key, {"count": 0, "instances": 0, "hit_instances": 0, "path": path, "line": fields.get("l", "")}
            )
            entry["count"] += count
            entry["instances"] += 1
            entry["hit_instances"] += 1 if count else 0

    if not points:
        print(f"coverage: no line or branch point of {args.prefix} found in {args.data}")
        return 1

    # Apply exclusions to the line that opens each point
    totals = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    for key, entry in sorted(points.items()):
        path, number, _, kind, comment = key
        text = sources.line(path, number)
        rule = next(
            (
                rule
                for rule in rules
                if fnmatch.fnmatch(path, rule["glob"])
                and rule["kind"] in (kind, "any")
                and matches(rule, sources, path, number, text)
            ),
            None,
        )
        if rule:
            rule["used"] += 1
            totals[path]["excluded"] += 1
            continue
        totals[path][kind][1] += 1
        if entry["count"]:
            totals[path][kind][0] += 1
        else:
            missed.append((path, number, kind, comment, text.strip()))

    # Per-file table
    width = max(len(path) for path in totals)
    header = f"{'File':<{width}}  {'Lines':>15}  {'Branches':>15}  Excluded"
    print(header)
    print("-" * len(header))
    grand = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for path in sorted(totals):
        row = totals[path]
        cells = []
        for kind in LINE_TYPES:
            hit, total = row[kind]
            grand[kind][0] += hit
            grand[kind][1] += total
            cells.append(f"{percent(hit, total):5.1f}% {hit}/{total}")
        grand["excluded"] += row["excluded"]
        print(f"{path:<{width}}  {cells[0]:>15}  {cells[1]:>15}  {row['excluded']:>8}")
    print("-" * len(header))
    line_pct = percent(*grand["line"])
    branch_pct = percent(*grand["branch"])
    cells = [f"{percent(*grand[kind]):5.1f}% {grand[kind][0]}/{grand[kind][1]}" for kind in LINE_TYPES]
    print(f"{'Total':<{width}}  {cells[0]:>15}  {cells[1]:>15}  {grand['excluded']:>8}")

    # Points not reached, for the designers
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for path, number, kind, comment, text in missed:
                handle.write(f"{path}:{number}\t{kind}\t{comment}\t{text}\n")
        print(f"coverage: {len(missed)} points not reached, listed in {args.missed}")

    # Sources that no test elaborated, or that hold no statement
    present = {key[0] for key in points}
    silent = sorted(
        path
        for path in glob.glob(os.path.join(args.prefix, "**", "*.sv"), recursive=True)
        if path not in present
    )
    if silent:
        print(f"coverage: files without any point: {' '.join(silent)}")

    for rule in rules:
        if not rule["used"]:
            print(f"coverage: exclusion {rule['where']} matches no point; remove it")

    # Cover properties and covergroup bins
    status = 0
    hit_covers = sum(1 for entry in covers.values() if entry["count"])
    lines_out = []
    for (kind, label), entry in sorted(covers.items()):
        state = "hit" if entry["count"] else "MISSED"
        lines_out.append(
            f"{state:<6} {kind:<10} {label}  count {entry['count']}, "
            f"{entry['hit_instances']}/{entry['instances']} instances, {entry['path']}:{entry['line']}"
        )
    if args.covers:
        with open(args.covers, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines_out) + ("\n" if lines_out else ""))
    print(f"cover points: {hit_covers} of {len(covers)} hit")
    for text in lines_out:
        if text.startswith("MISSED"):
            print(f"  {text}")
    if not covers:
        print("coverage: no cover point found")
        status = 1
    elif hit_covers < len(covers):
        status = 1

    for kind, value in (("line", line_pct), ("branch", branch_pct)):
        if value < args.threshold:
            print(f"coverage: {kind} coverage {value:.1f}% is under {args.threshold:.0f}%")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
