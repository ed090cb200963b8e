#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

RECORD = re.compile(r"^C '(.*)' (\d+)$")
HEADER = "# SystemC::Coverage-3"
CODE_TYPES = ("line", "branch")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


# DATA FILES
def collect_data(data_dir, runs):
    files = []
    problems = []
    for run in runs:
        data = os.path.join(data_dir, f"{run}.dat")
        if os.path.isfile(os.path.join(data_dir, f"{run}.known")):
            print(f"no coverage data from {run}, a listed known failure")
        elif os.path.isfile(os.path.join(data_dir, f"{run}.failed")):
            problems.append(f"{run} failed, so it gave no coverage data")
        elif os.path.isfile(data) and os.path.getsize(data) > 0:
            files.append(data)
        else:
            problems.append(f"{data} is missing")
    if not files:
        fail("no coverage data at all")
    return files, problems


def run_tool(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"{' '.join(command[:2])} failed:\n{result.stdout}{result.stderr}")
    return result.stdout


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().splitlines()
    if not lines or lines[0] != HEADER:
        fail(f"{path}: first line is not '{HEADER}'")
    for number, text in enumerate(lines[1:], start=2):
        match = RECORD.match(text)
        if not match:
            fail(f"{path}:{number}: cannot parse '{text[:80]}'")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                fail(f"{path}:{number}: field '{item}' has no value")
            fields[key] = value
        for key in ("f", "l", "t", "h"):
            if key not in fields:
                fail(f"{path}:{number}: no '{key}' field")
        if not fields["l"].isdigit():
            fail(f"{path}:{number}: line '{fields['l']}' is not a number")
        fields["count"] = int(match.group(2))
        fields["f"] = os.path.normpath(fields["f"])
        fields["l"] = int(fields["l"])
        points.append(fields)
    return points


# WAIVERS
def directive_ranges(lines, macro):
    ranges = []
    depth = 0
    start = None
    for number, text in enumerate(lines, start=1):
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if not directive:
            continue
        kind, name = directive.groups()
        if kind in ("ifdef", "ifndef"):
            depth += 1
            if start is None and kind == "ifndef" and name == macro:
                start = (number, depth)
        elif start is not None and depth == start[1] and kind in ("elsif", "else", "endif"):
            ranges.append((start[0], number))
            start = None
        if kind == "endif":
            depth -= 1
    if start is not None:
        fail(f"`ifndef {macro} at line {start[0]} is never closed")
    return ranges


def function_ranges(lines, name):
    ranges = []
    start = None
    for number, text in enumerate(lines, start=1):
        if start is None and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
            start = number
        elif start is not None and re.search(r"\bendfunction\b", text):
            ranges.append((start, number))
            start = None
    return ranges


def match_ranges(lines, pattern):
    expression = re.compile(pattern)
    return [(n, n) for n, text in enumerate(lines, start=1) if expression.search(text)]


def read_waivers(path, rtl_files):
    waivers = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                fail(f"{path}:{number}: expected a file pattern, a selector and a reason")
            pattern, selector, reason = parts
            kind, _, argument = selector.partition(":")
            # Selectors ifndef:MACRO, function:NAME and match:REGEX
            finders = {"ifndef": directive_ranges, "function": function_ranges, "match": match_ranges}
            if kind not in finders or not argument:
                fail(f"{path}:{number}: unknown selector '{selector}'")
            ranges = {}
            for source in fnmatch.filter(rtl_files, pattern):
                with open(source, encoding="utf-8") as handle:
                    found = finders[kind](handle.read().splitlines(), argument)
                if found:
                    ranges[source] = found
            if not ranges:
                fail(f"{path}:{number}: '{selector}' selects no line of {pattern}")
            waivers.append({"where": f"{path}:{number}", "selector": f"{pattern} {selector}",
                            "reason": reason, "ranges": ranges, "points": set()})
    return waivers


def waiver_for(point, waivers):
    for waiver in waivers:
        for first, last in waiver["ranges"].get(point["f"], ()):
            if first <= point["l"] <= last:
                return waiver
    return None


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    rtl_files = sorted(os.path.normpath(name) for name in glob.glob("rtl/*.sv"))
    if not rtl_files:
        fail("run from the repository root, rtl/*.sv not found")
    waivers = read_waivers(args.waivers, rtl_files)

    # Merge
    merged = os.path.join(args.output, "merged.dat")
    files, problems = collect_data(args.data, args.runs)
    run_tool(["verilator_coverage", "--write", merged] + files)
    points = read_points(merged)

    # Sum over instances and tests
    code = defaultdict(int)
    covers = defaultdict(lambda: [0, 0])
    kept_records = []
    for point in points:
        if point["f"] not in rtl_files:
            continue
        if point["t"] == "user":
            entry = covers[(point["f"], point["l"], point.get("o", "?"))]
            entry[0 if point["h"].startswith("tb_top") else 1] += point["count"]
            continue
        if point["t"] not in CODE_TYPES:
            fail(f"unexpected coverage type '{point['t']}' at {point['f']}:{point['l']}")
        key = (point["f"], point["l"], point.get("n", ""), point["t"], point.get("o", ""))
        waiver = waiver_for(point, waivers)
        if waiver:
            waiver["points"].add(key)
            continue
        kept_records.append(point)
        code[key] += point["count"]

    for waiver in waivers:
        if not waiver["points"]:
            problems.append(f"{waiver['where']}: '{waiver['selector']}' excludes no coverage point")

    # Per file
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for (source, line, column, kind, comment), count in sorted(code.items()):
        table[source][kind][1] += 1
        if count > 0:
            table[source][kind][0] += 1
        else:
            missed.append(f"{source}:{line}:{column} {kind} {comment}")

    print()
    print(f"{'RTL file':28} {'lines':>11} {'branches':>11} {'line+branch':>12}")
    total_hit = total_all = 0
    for source in rtl_files:
        if source not in table:
            print(f"{source:28} {'no code points':>36}")
            continue
        line_hit, line_all = table[source]["line"]
        branch_hit, branch_all = table[source]["branch"]
        hit, every = line_hit + branch_hit, line_all + branch_all
        total_hit += hit
        total_all += every
        print(f"{source:28} {line_hit:>5}/{line_all:<5} {branch_hit:>5}/{branch_all:<5} "
              f"{percent(hit, every):>11.1f}%")
    total = percent(total_hit, total_all)
    print(f"{'total':28} {'':11} {'':11} {total:>11.1f}%   ({total_hit} of {total_all} points)")
    print()
    for waiver in waivers:
        print(f"waived {len(waiver['points']):4} points: {waiver['selector']}")

    # Cover properties
    print()
    print(f"{'cover property':60} {'top':>9} {'units':>9}")
    never = []
    for (source, line, name), (top, unit) in sorted(covers.items()):
        print(f"{source + ':' + str(line) + ' ' + name:60} {top:>9} {unit:>9}")
        if top + unit == 0:
            never.append(f"{source}:{line} {name}")
    for source in rtl_files:
        with open(source, encoding="utf-8") as handle:
            for line, text in enumerate(handle, start=1):
                declared = re.match(r"\s*`PLT_COVER\(\s*(\w+)", text)
                if declared and (source, line, declared.group(1)) not in covers:
                    problems.append(f"{source}:{line} cover {declared.group(1)} has no data")

    # Annotated sources of the counted points
    filtered = os.path.join(args.output, "rtl.dat")
    with open(filtered, "w", encoding="utf-8") as data:
        data.write(HEADER + "\n")
        for point in kept_records:
            fields = "".join(f"\x01{key}\x02{value}" for key, value in point.items()
                             if key != "count")
            data.write(f"C '{fields}' {point['count']}\n")
    annotated = os.path.join(args.output, "annotated")
    run_tool(["verilator_coverage", "--annotate", annotated, "--annotate-all", "--annotate-min", "1",
              filtered])
    uncovered = os.path.join(args.output, "uncovered.txt")
    with open(uncovered, "w", encoding="utf-8") as listing:
        listing.write("".join(f"{entry}\n" for entry in missed))

    print()
    print(f"{len(missed)} line and branch points never hit, listed in {uncovered}")
    print(f"annotated sources in {annotated}")
    for entry in never:
        print(f"cover point never hit: {entry}")
        problems.append(f"cover point {entry} never hit")
    print(f"RTL line and branch coverage {total:.1f} % (goal {args.goal:g} %)")
    if total < args.goal:
        problems.append(f"coverage {total:.1f} % is below the goal of {args.goal:g} %")
    if problems:
        fail("the figures above cannot be used:\n  " + "\n  ".join(problems))


if __name__ == "__main__":
    main()
