#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the cover points of the test plan.

usage: coverage_report.py MERGED.dat STEPS.txt TEST_PLAN.rst [BUILD=POINTS.dat ...]

Exits 1 when lines or branches fall under the target, or when a cover point of the
plan was not hit at a build it names and the plan does not list it as a known gap.
"""

import glob
import os
import re
import sys
from collections import defaultdict

ENTRY = re.compile(r"^C '(.*)' (\d+)$")
TARGET = 90.0


def fields(key):
    result = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        result[name] = value
    return result


def in_scope(path):
    return path.startswith("rtl/") and not path.startswith("rtl/checkers/")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def span(point):
    text = point.get("S", "")
    if not text:
        return [int(point["l"])]
    numbers = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        numbers.extend(range(int(low), int(high or low) + 1))
    return numbers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# cover points of fme_cover_points.sv and fme_cover_timing.sv, and those of the job checker
POINT_NAME = r"cov_\w+|job_\w+_c"
POINT_ROW = re.compile(rf"^``({POINT_NAME})``\s+(both|large|small)(?:\s|$)")
GAP_ROW = re.compile(rf"^``({POINT_NAME})``\s+(\S.*)$")


def plan_points(path):
    """Points of the plan's cover point table, with their builds, and its known gaps."""
    points = {}
    gaps = {}
    section = ""
    with open(path) as handle:
        lines = handle.read().splitlines()
    for index, text in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[index + 1]):
            section = text.strip().lower()
        if section == "cover points":
            match = POINT_ROW.match(text)
            if match:
                builds = match.group(2)
                points[match.group(1)] = ["large", "small"] if builds == "both" else [builds]
        elif section == "known gaps":
            match = GAP_ROW.match(text)
            if match:
                gaps[match.group(1)] = match.group(2).strip()
    return points, gaps


def user_points(path):
    """Hit counts of the named cover points in one coverage file, summed over instances."""
    counts = defaultdict(int)
    with open(path) as handle:
        for text in handle:
            match = ENTRY.match(text.strip())
            if not match:
                continue
            point = fields(match.group(1))
            if point.get("t") == "user" and re.fullmatch(POINT_NAME, point.get("o", "")):
                counts[point["o"]] += int(match.group(2))
    return counts


def report_points(plan, builds):
    points, gaps = plan_points(plan)
    counts = {build: user_points(path) for build, path in builds.items()}
    print("cover points of the test plan, hits at each build:")
    failures = [] if points else ["the test plan lists no cover points"]
    hit = 0
    for name in sorted(points):
        cells = []
        missed = []
        for build in points[name]:
            if build not in counts:
                cells.append(f"{build} no data")
                missed.append(build)
                continue
            hits = counts[build].get(name)
            cells.append(f"{build} {'absent' if hits is None else hits}")
            if not hits:
                missed.append(build)
        if not missed:
            verdict = "hit"
            hit += 1
        elif name in gaps:
            verdict = f"not hit, known gap: {gaps[name]}"
        else:
            verdict = "NOT HIT"
            failures.append(name)
        print(f"  {name:<38} {', '.join(cells):<28} {verdict}")
    for name in sorted(set(gaps) - set(points)):
        print(f"  {name:<38} listed as a known gap but not in the cover point table")
        failures.append(name)
    print(f"cover points: {len(points)} listed, {hit} hit, {len(failures)} not hit and not known")
    print()
    return failures


def main():
    if len(sys.argv) < 4:
        print(__doc__, file=sys.stderr)
        return 2
    merged, steps, plan = sys.argv[1:4]
    builds = dict(argument.split("=", 1) for argument in sys.argv[4:])

    # points merged over instances, hit when any instance ran them
    branches = defaultdict(int)
    lines = defaultdict(int)
    with open(merged) as handle:
        for text in handle:
            match = ENTRY.match(text.strip())
            if not match:
                continue
            point = fields(match.group(1))
            path = os.path.normpath(point.get("f", ""))
            if not in_scope(path):
                continue
            count = int(match.group(2))
            kind = point.get("t", "")
            if kind not in ("line", "branch"):
                continue
            if kind == "branch":
                key = (path, point["l"], point.get("n", ""), point.get("o", ""))
                branches[key] = max(branches[key], count)
            for number in span(point):
                lines[(path, number)] = max(lines[(path, number)], count)

    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        row = totals[unit_of(path)]
        row[0] += 1
        row[1] += count > 0
    for (path, *_), count in branches.items():
        row = totals[unit_of(path)]
        row[2] += 1
        row[3] += count > 0

    measured = {path for path, _ in lines} | {key[0] for key in branches}
    unmeasured = sorted(path for path in glob.glob("rtl/**/*.sv", recursive=True)
                        if in_scope(path) and path not in measured
                        and not path.endswith("_pkg.sv"))

    print("Line and branch coverage of rtl/ (checkers excluded), Verilator counters")
    print(f"target {TARGET:.0f}% of lines and of branches")
    print()
    print(f"{'unit':<10} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    line_total = line_hit = branch_total = branch_hit = 0
    for unit in sorted(totals):
        lt, lh, bt, bh = totals[unit]
        line_total += lt
        line_hit += lh
        branch_total += bt
        branch_hit += bh
        print(f"{unit:<10} {lh:>7}/{lt:<7} {percent(lh, lt):>7.1f} {bh:>7}/{bt:<7} {percent(bh, bt):>8.1f}")
    print(f"{'total':<10} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):>7.1f} "
          f"{branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):>8.1f}")
    print()

    if unmeasured:
        print("files without coverage points (built by no testbench, or without procedural code):")
        for path in unmeasured:
            print(f"  {path}")
        print()

    missed = sorted({(path, int(line), arm) for (path, line, _, arm), count in branches.items()
                     if count == 0})
    missed_lines = defaultdict(list)
    for (path, number), count in sorted(lines.items()):
        if count == 0:
            missed_lines[path].append(number)
    if missed or missed_lines:
        print("not covered:")
        for path in sorted(missed_lines):
            print(f"  {path} lines {', '.join(str(number) for number in missed_lines[path])}")
        for path, line, arm in missed:
            print(f"  {path}:{line} branch {arm}")
        print()

    point_failures = report_points(plan, builds)

    print("steps:")
    with open(steps) as handle:
        for text in handle:
            print(f"  {text.rstrip()}")
    print()

    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)
    misses = [name for name, figure in (("lines", line_figure), ("branches", branch_figure))
              if figure < TARGET]
    if misses:
        print(f"below the {TARGET:.0f}% target: {', '.join(misses)}")
    if point_failures:
        print(f"cover points not hit: {', '.join(point_failures)}")
    print(f"coverage: lines={line_figure:.1f}% branches={branch_figure:.1f}%")
    return 0 if line_total and branch_total and not misses and not point_failures else 1


if __name__ == "__main__":
    sys.exit(main())
