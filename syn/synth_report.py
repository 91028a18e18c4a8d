#!/usr/bin/env python3
"""Summary of a full-design synthesis and of its netlist's timing with buffer trees built,
failing on a gap in either log or on a negative slack."""

import re
import sys

MACRO_CELL = re.compile(r"^(fakeram7|fakeregfile)_(\d+)x(\d+)$")
NUMBER = r"(-?\d+(?:\.\d+)?)"


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        heading = re.match(r"^== (.+)$", line)
        if heading:
            name = heading.group(1).strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def figure(lines, key, section):
    for line in lines:
        match = re.match(rf"^{key}\s+{NUMBER}\s*$", line.strip())
        if match:
            return float(match.group(1))
    raise ValueError(f"no figure '{key}' in section '{section}'")


def macros(lines):
    counts = {}
    for line in lines:
        fields = line.split()
        if len(fields) == 3 and MACRO_CELL.match(fields[2]):
            counts[fields[2]] = counts.get(fields[2], 0) + int(fields[0])
    return counts


def module_areas(lines):
    areas = {}
    for line in lines:
        match = re.match(rf"^\s*Chip area for (?:top )?module '\\?([^']+)': {NUMBER}", line)
        if match:
            areas[match.group(1)] = float(match.group(2))
    return areas


def unit_path(lines, section):
    """Worst of the paths in one section of the netlist's timing, one a path group,
    as (slack, start, end), or None where no path ends there."""
    worst = None
    start = end = None
    for line in lines:
        text = line.strip()
        if text == "No paths found.":
            return None
        startpoint = re.match(r"^Startpoint: (\S+)", text)
        if startpoint:
            start, end = startpoint.group(1), None
            continue
        endpoint = re.match(r"^Endpoint: (\S+)", text)
        if endpoint:
            end = endpoint.group(1)
            continue
        figure_line = re.match(rf"^{NUMBER}\s+slack \((MET|VIOLATED)\)$", text)
        if figure_line:
            if start is None or end is None:
                raise ValueError(f"slack without its path in section '{section}'")
            slack = float(figure_line.group(1))
            if worst is None or slack < worst[0]:
                worst = (slack, start, end)
            start = end = None
    if worst is None:
        raise ValueError(f"no timed path in section '{section}'")
    return worst


def module_paths(lines):
    """Worst path of each module in the estimate, as (slack, start, end)."""
    worst = {}
    module = None
    for line in lines:
        heading = re.match(r"^Module (\S+?):", line)
        if heading:
            module = heading.group(1)
            worst.setdefault(module, None)
            continue
        path = re.match(rf"^Path from (\S+) to (\S+): .*slack {NUMBER}\s*$", line)
        if path:
            if module is None:
                raise ValueError(f"path outside a module: {line.strip()}")
            slack = float(path.group(3))
            if worst[module] is None or slack < worst[module][0]:
                worst[module] = (slack, path.group(1), path.group(2))
        elif line.startswith("Path from"):
            raise ValueError(f"unread path line: {line.strip()}")
    return worst


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: synth_report.py SYNTH_LOG TIMING_LOG TOP")
    log, timing_log, top = sys.argv[1], sys.argv[2], sys.argv[3]
    with open(log, encoding="utf-8", errors="replace") as handle:
        found = sections(handle.read())
    with open(timing_log, encoding="utf-8", errors="replace") as handle:
        timed = sections(handle.read())

    failures = []
    for needed in ("results", "cells", "units", "estimate", "end"):
        if needed not in found:
            failures.append(f"section '{needed}' is missing from the synthesis log")
    for needed in ("synthesized", "buffered", "outputs", "end"):
        if needed not in timed:
            failures.append(f"section '{needed}' is missing from the timing log")
    if failures:
        sys.exit(f"{top}: " + "; ".join(failures))

    results = found["results"]
    cells = int(figure(results, "cells", "results"))
    registers = int(figure(results, "registers", "results"))
    area = figure(results, "area", "results")
    macro_counts = macros(found["cells"])
    if not macro_counts:
        failures.append("no RAM macro in the cell report")
    macro_bits = sum(
        count * int(MACRO_CELL.match(cell).group(2)) * int(MACRO_CELL.match(cell).group(3))
        for cell, count in macro_counts.items()
    )

    print(f"{top}")
    print(f"  cells        {cells}")
    print(f"  area         {area:.1f} um2")
    print(f"  flops        {registers}")
    for cell, count in sorted(macro_counts.items()):
        print(f"  macro        {count} x {cell}")
    print(f"  macros       {sum(macro_counts.values())}")
    print(f"  macro bits   {macro_bits}")

    paths = module_paths(found["estimate"])
    if not paths or all(path is None for path in paths.values()):
        failures.append("no path in the estimate")
    for module, path in sorted(paths.items()):
        if path is None:
            continue
        print(f"  worst path with layout estimated  {path[0]:.1f} ps  {path[1]} -> {path[2]}")
        if path[0] < 0:
            failures.append(f"estimated slack {path[0]:.1f} ps in {module}")

    for step in ("synthesized", "buffered"):
        step_slack = figure(timed[step], "worst slack max", step)
        print(f"  worst path of the netlist as {step:11}  {step_slack:.1f} ps")

    areas = module_areas(found["units"])
    units = [name for name in timed if name.startswith("unit ")]
    if not units:
        failures.append("no unit sections in the timing log")
    print("  worst path ending in each unit, buffered netlist (area um2, slack ps, start -> end)")
    for name in units + ["outputs"]:
        if name == "outputs":
            instance = module = "outputs"
        else:
            fields = name.split()
            instance = fields[1].split("/")[-1]
            module = "fme_" + instance[len("u_"):]
            if len(fields) != 4 or fields[2] == "0":
                failures.append(f"no cells found for {name}")
                continue
        area_text = f"{areas[module]:12.1f}" if module in areas else f"{'-':>12}"
        path = unit_path(timed[name], name)
        if path is None:
            print(f"    {instance:16} {area_text} {'none':>8}  no timed path ends here")
            continue
        unit_slack, start, end = path
        print(f"    {instance:16} {area_text} {unit_slack:8.1f}  {start} -> {end}")
        if unit_slack < 0:
            failures.append(f"slack {unit_slack:.1f} ps at {end}")

    kinds = [name for name in timed if name.startswith("macro ")]
    if not kinds:
        failures.append("no macro sections in the timing log")
    print("  worst path out of or into each kind of macro, buffered netlist (slack ps, start -> end)")
    for name in kinds:
        master = name.split()[1]
        if master not in macro_counts:
            failures.append(f"{master} timed but not in the cell report")
        path = unit_path(timed[name], name)
        if path is None:
            failures.append(f"no timed path through {master}")
            continue
        macro_slack, start, end = path
        print(f"    {master:20} {macro_slack:8.1f}  {start} -> {end}")
        if macro_slack < 0:
            failures.append(f"slack {macro_slack:.1f} ps at {end}")
    timed_masters = {name.split()[1] for name in kinds}
    for master in macro_counts:
        if master not in timed_masters:
            failures.append(f"{master} has no timing section")

    if failures:
        sys.exit(f"{top}: FAIL: " + "; ".join(failures))
    print(f"{top}: timing met")


if __name__ == "__main__":
    main()
