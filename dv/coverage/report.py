#!/usr/bin/env python3
"""Line, branch and cover point summary of a merged Verilator coverage file."""

import argparse
import fnmatch
import glob
import re
import sys
from collections import defaultdict

BRANCH_ARMS = {"case", "if", "else", "elsif"}


def read_points(path):
    points = []
    with open(path) as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def point_lines(point):
    ranges = point.get("S") or point["l"]
    lines = set()
    for part in ranges.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# lines from a start pattern to its end pattern, inclusive
REGIONS = {
    "assertions": (r"`ifndef SYNTHESIS", r"`endif"),
    "functions": (r"\s*function\b", r"\s*endfunction\b"),
}


def region_lines(path, scope):
    start, end = REGIONS[scope]
    lines = set()
    inside = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if re.match(start, text):
                inside = True
            if inside:
                lines.add(number)
            if inside and re.match(end, text):
                inside = False
    return lines


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for text in handle:
            if text.strip() and not text.startswith("#"):
                glob, scope, reason = text.split(None, 2)
                if scope != "file" and scope not in REGIONS or not reason.strip():
                    sys.exit(f"bad exclusion: {text.strip()}")
                rules.append((glob, scope))
    return rules


def excluded(rules, cache, path, line):
    for glob, scope in rules:
        if fnmatch.fnmatch(path, glob):
            if scope == "file":
                return True
            if (path, scope) not in cache:
                cache[path, scope] = region_lines(path, scope)
            if line in cache[path, scope]:
                return True
    return False


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in groups)


# rtl/<unit>/<file> counts to its folder, and a block in one folder counts per file
def unit_of(path, per_file):
    if not per_file:
        return path.split("/")[1]
    stem = path.rsplit("/", 1)[-1].rsplit(".", 1)[0]
    prefix = per_file + "_"
    return stem[len(prefix):] if stem.startswith(prefix) else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--rtl", default="rtl/", help="path prefix of the files counted")
    parser.add_argument("--cover-file", default="dv/tb/tb_cover.sv")
    parser.add_argument("--per-file", metavar="PREFIX",
                        help="one unit per file, named without PREFIX_")
    parser.add_argument("--title", default="", help="prefix of the summary lines")
    parser.add_argument("--files", help="glob of the block's RTL files, to name those without points")
    args = parser.parse_args()
    title = args.title + " " if args.title else ""

    rules = read_exclusions(args.exclusions)
    cache = {}
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    covers = {}

    # per source line and branch arm, merged over instances
    for point in read_points(args.dat):
        path = point["f"]
        if path == args.cover_file and point["t"] == "user":
            covers[point["o"]] = covers.get(point["o"], 0) + point["count"]
            continue
        if not path.startswith(args.rtl) or point["t"] not in ("line", "branch"):
            continue
        if point["t"] == "branch" or point["o"] in BRANCH_ARMS:
            key = (int(point["l"]), point["n"], point["o"])
            if not excluded(rules, cache, path, key[0]):
                branches[path][key] = branches[path].get(key, 0) + point["count"]
        for line in point_lines(point):
            if not excluded(rules, cache, path, line):
                lines[path][line] = lines[path].get(line, 0) + point["count"]

    # per unit
    units = defaultdict(lambda: [0, 0, 0, 0])
    for path in sorted(set(lines) | set(branches)):
        unit = units[unit_of(path, args.per_file)]
        unit[0] += sum(1 for count in lines[path].values() if count)
        unit[1] += len(lines[path])
        unit[2] += sum(1 for count in branches[path].values() if count)
        unit[3] += len(branches[path])
    total = [sum(unit[i] for unit in units.values()) for i in range(4)]

    print(f"{title}{'unit':<12}{'lines':>16}{'%':>8}{'branches':>16}{'%':>8}")
    for name, unit in sorted(units.items()) + [("total", total)]:
        print(f"{title}{name:<12}{unit[0]:>7} / {unit[1]:<6}{percent(unit[0], unit[1]):>8.1f}"
              f"{unit[2]:>7} / {unit[3]:<6}{percent(unit[2], unit[3]):>8.1f}")

    # a file that Verilator gave no point stays out of the figures, so it is named
    if args.files:
        seen = set(lines) | set(branches)
        unseen = sorted(path for path in glob.glob(args.files)
                        if path not in seen and not excluded(rules, cache, path, 0))
        if unseen:
            print(f"{title}files without coverage points: {' '.join(unseen)}")

    missed = sorted(name for name, count in covers.items() if count == 0)
    print(f"{title}cover points: {len(covers) - len(missed)} of {len(covers)} hit")
    for name in missed:
        print(f"  missed {name}")

    # uncovered lines and branch arms for the test writers
    with open(args.uncovered, "w") as handle:
        for path in sorted(lines):
            dead = [line for line, count in lines[path].items() if not count]
            arms = sorted(f"{line}:{arm}" for (line, _, arm), count in branches[path].items()
                          if not count)
            if dead or arms:
                handle.write(f"{path}\n  lines {ranges(dead)}\n  branches {' '.join(arms)}\n")

    failures = []
    if percent(total[0], total[1]) < args.target:
        failures.append("line coverage")
    if percent(total[2], total[3]) < args.target:
        failures.append("branch coverage")
    if not covers:
        failures.append("no cover points found")
    if missed:
        failures.append(f"{len(missed)} cover points missed")
    if failures:
        print(f"{title}coverage FAIL: {', '.join(failures)} (target {args.target:.0f}%)")
        return 1
    print(f"{title}coverage PASS: target {args.target:.0f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
