#!/usr/bin/env python3
"""Pass or fail one routed block from the flow's reports and the corner timing log."""
import json
import re
import sys
from pathlib import Path


CHECKS = ("setup", "hold", "recovery", "removal")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def load_json(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return json.loads(path.read_text())


def metric(report, key, path):
    if key not in report:
        fail(f"no {key} in {path}")
    return report[key]


def unrouted_nets(def_path):
    if not def_path.is_file():
        fail(f"missing layout {def_path}")
    text = def_path.read_text()
    match = re.search(r"^NETS (\d+) ;(.*?)^END NETS", text, re.S | re.M)
    if not match:
        fail(f"no NETS section in {def_path}")
    unrouted = []
    nets = [net.strip() for net in match.group(2).split(";") if net.strip()]
    for net in nets:
        if not net.startswith("-"):
            fail(f"unparsed entry in the NETS section of {def_path}: {net[:60]}")
    if len(nets) != int(match.group(1)):
        fail(f"{len(nets)} nets read of {match.group(1)} in {def_path}")
    for net in nets:
        pins = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net.split("+")[0]))
        if pins > 1 and "ROUTED" not in net:
            unrouted.append(net.split()[1])
    return unrouted


def hold_buffers(netlist_path):
    if not netlist_path.is_file():
        fail(f"missing netlist {netlist_path}")
    text = netlist_path.read_text()
    return len(re.findall(r"^\s*\S+\s+hold[0-9]+\s*\(", text, re.M))


def corner_slacks(log_path):
    if not log_path.is_file():
        fail(f"missing timing log {log_path}")
    slacks = {}
    trees = {}
    input_holds = {}
    for line in log_path.read_text().splitlines():
        if line.startswith("tree "):
            match = re.fullmatch(r"tree (WC|BC) ([0-9]+\.[0-9]+) ([0-9]+\.[0-9]+)", line.strip())
            if not match or match.group(1) in trees:
                fail(f"unparsed or repeated line in {log_path}: {line}")
            trees[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        if line.startswith("worst hold from an input port "):
            match = re.fullmatch(r"worst hold from an input port at (WC|BC): (-?[0-9]+\.[0-9]) ps, (\S+) to (\S+)",
                                 line.strip())
            if not match or match.group(1) in input_holds:
                fail(f"unparsed or repeated line in {log_path}: {line}")
            input_holds[match.group(1)] = (float(match.group(2)), match.group(3), match.group(4))
            continue
        if not line.startswith("corner "):
            continue
        match = re.fullmatch(r"corner (WC|BC) (setup|hold|recovery|removal) (-?[0-9]+\.[0-9])", line.strip())
        if not match:
            fail(f"unparsed line in {log_path}: {line}")
        key = (match.group(1), match.group(2))
        if key in slacks:
            fail(f"second {key[1]} slack at {key[0]} in {log_path}")
        if key[0] not in trees:
            fail(f"{key[1]} slack at {key[0]} before its clock tree in {log_path}")
        slacks[key] = float(match.group(3))
    for corner in ("WC", "BC"):
        for check in CHECKS:
            if (corner, check) not in slacks:
                fail(f"no {check} slack at {corner} in {log_path}")
        if corner not in input_holds:
            fail(f"no worst hold from an input port at {corner} in {log_path}")
    return slacks, trees, input_holds


def main():
    if len(sys.argv) != 4:
        fail("usage: check_layout.py WORK_DIR DESIGN TIMING_LOG")
    work, design, timing_log = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    logs = work / "logs" / "asap7" / design / "base"
    results = work / "results" / "asap7" / design / "base"

    route_path = logs / "5_2_route.json"
    route = load_json(route_path)
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    finish_path = logs / "6_report.json"
    finish = load_json(finish_path)
    area = metric(finish, "finish__design__instance__area", finish_path)
    macros = metric(finish, "finish__design__instance__count__macros", finish_path)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path)
    unrouted = unrouted_nets(results / "6_final.def")
    holds = hold_buffers(results / "6_final.v")
    slacks, trees, input_holds = corner_slacks(timing_log)

    print(f"{design}: cells {cells}, hold buffers {holds}, area {area:.1f} um2, macros {macros}, "
          f"drc {drc}, unrouted nets {len(unrouted)}, "
          + ", ".join(f"{c} {k} {slacks[(c, k)]:.1f} ps" for c in ("WC", "BC") for k in CHECKS)
          + ", " + ", ".join(f"{c} hold from an input port {v:.1f} ps ({start} to {end})"
                             for c, (v, start, end) in sorted(input_holds.items()))
          + ", " + ", ".join(f"tree {c} {a:.1f} to {b:.1f} ps" for c, (a, b) in sorted(trees.items())))
    problems = []
    if drc != 0:
        problems.append(f"{drc} routing DRC violations")
    if unrouted:
        problems.append(f"{len(unrouted)} unrouted nets, first {unrouted[0]}")
    problems += [f"{k} slack {v:.1f} ps at {c}" for (c, k), v in slacks.items() if v < 0]
    if problems:
        fail(f"{design}: " + "; ".join(problems))
    print(f"PASS {design}")


if __name__ == "__main__":
    main()
