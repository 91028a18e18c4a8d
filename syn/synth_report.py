#!/usr/bin/env python3
"""Summary of a full-design synthesis log, failing on a gap in it or a negative slack."""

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
    """Worst path into one unit as (slack, start, end)."""
    end = start = None
    for line in lines:
        endpoint = re.match(rf"^Endpoint (\S+), slack {NUMBER}", line.strip())
        if endpoint and end is None:
            end, slack = endpoint.group(1), float(endpoint.group(2))
        startpoint = re.match(r"^Startpoint ([^,\s]+)", line.strip())
        if startpoint and start is None:
            start = startpoint.group(1)
    if end is None or start is None:
        raise ValueError(f"no timed path in section '{section}'")
    return slack, start, end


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
    if len(sys.argv) != 3:
        sys.exit("usage: synth_report.py LOG TOP")
    log, top = sys.argv[1], sys.argv[2]
    with open(log, encoding="utf-8", errors="replace") as handle:
        found = sections(handle.read())

    failures = []
    for needed in ("results", "cells", "units", "estimate", "end"):
        if needed not in found:
            failures.append(f"section '{needed}' is missing")
    if failures:
        sys.exit(f"{top}: " + "; ".join(failures))

    results = found["results"]
    cells = int(figure(results, "cells", "results"))
    registers = int(figure(results, "registers", "results"))
    area = figure(results, "area", "results")
    slack = figure(results, "worst slack", "results")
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
    print(f"  macro bits   {macro_bits}")
    print(f"  slack before buffering and repair  {slack:.1f} ps")

    paths = module_paths(found["estimate"])
    if not paths or all(path is None for path in paths.values()):
        failures.append("no path in the estimate")
    for module, path in sorted(paths.items()):
        if path is None:
            continue
        print(f"  worst path with layout estimated  {path[0]:.1f} ps  {path[1]} -> {path[2]}")
        if path[0] < 0:
            failures.append(f"estimated slack {path[0]:.1f} ps in {module}")

    areas = module_areas(found["units"])
    units = [name for name in found if name.startswith("unit ")]
    if not units:
        failures.append("no unit path sections")
    print("  worst path of each unit before repair (area um2, slack ps, start -> end)")
    for name in units:
        _, instance, module = name.split()
        unit_slack, start, end = unit_path(found[name], name)
        area_text = f"{areas[module]:12.1f}" if module in areas else f"{'-':>12}"
        print(f"    {instance:16} {area_text} {unit_slack:8.1f}  {start} -> {end}")
        # Unbuffered nets of high fan-out dominate these figures, so they locate a
        # unit's worst path while the estimate above decides pass or fail.

    if failures:
        sys.exit(f"{top}: FAIL: " + "; ".join(failures))
    print(f"{top}: timing met")


if __name__ == "__main__":
    main()
