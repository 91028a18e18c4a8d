#!/usr/bin/env python3
import argparse
import json
import os
import random
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fme_model as model
import gen_case

BUILD_CONTEXTS = {"small": 4, "large": 8}
BUILD_ENGINES = {"small": 1, "large": 4}

# simulated CTUs a case may hold, so one run stays near a minute on the small build
CTU_BUDGET = 32

# an abort must land while its first picture still has CTUs to start
ABORT_MIN_CTUS = 8

# gradients is left out, because its output changes from one run of ffmpeg to the next
STILLS = [
    "testsrc2=size={w}x{h}:rate=1",
    "testsrc=size={w}x{h}:rate=1",
    "mandelbrot=size={w}x{h}:rate=1:end_pts=1",
    "smptehdbars=size={w}x{h}:rate=1",
    "cellauto=size={w}x{h}:rate=1:seed={seed}",
    "cellauto=size={w}x{h}:rate=1:rule=30:seed={seed}",
    "testsrc2=size={w}x{h}:rate=1,noise=alls=30:allf=t+u:all_seed={seed}",
    "color=c=0x{grey:02x}{grey:02x}{grey:02x}:size={w}x{h}:rate=1",
]
MOVING = [
    "testsrc2=size={w}x{h}:rate=4",
    "life=size={w}x{h}:rate=1:seed={seed}:mold=10",
    "mandelbrot=size={w}x{h}:rate=2",
]

CTX_STATUS = 0x03C
IRQ_STATUS = 0x018


def ctu_count(width, height):
    return -(-width // 64) * -(-height // 64)


class Drawer:
    def __init__(self, seed, build):
        self.rng = random.Random(f"fme-random:{seed}:{build}")
        self.seed = seed
        self.build = build
        self.max_width, self.max_height = gen_case.BUILDS[build]

    def chance(self, share):
        return self.rng.random() < share

    # geometry of at most `cap` CTUs, edges that are and are not multiples of 64
    def size(self, cap, minimum=1):
        cap = max(cap, minimum)
        while True:
            cols = self.rng.randint(1, min(cap, 8))
            rows = self.rng.randint(1, max(1, min(cap // cols, 6)))
            if minimum <= cols * rows <= cap:
                break
        width = 64 * cols if cols == 1 or self.chance(0.5) else 64 * (cols - 1) + 8 * self.rng.randint(1, 8)
        height = 64 * rows if rows == 1 or self.chance(0.5) else 64 * (rows - 1) + 8 * self.rng.randint(1, 8)
        return max(width, 64), max(height, 64)

    def table_row(self):
        if self.chance(0.15):
            return [self.rng.randrange(1 << 16), self.rng.randrange(1 << 16), self.rng.randrange(1 << 16)]
        return [self.rng.randint(65200, 65535), self.rng.randint(65400, 65535),
                self.rng.choice([0, 1, self.rng.randint(16, 0x400), self.rng.randint(0x400, 0x3FFF)])]

    def config(self):
        return {
            "refs": self.rng.choice([0, 1, 1, 2, 2]),
            "range": [4 * self.rng.randint(0, 32), 4 * self.rng.randint(0, 16)],
            "thr_h": self.rng.randint(0, 12) if self.chance(0.8) else self.rng.randint(0, 255),
            "thr_v": self.rng.randint(0, 4) if self.chance(0.8) else self.rng.randint(0, 255),
        }

    def source(self, width, height, pictures, search):
        rng = self.rng
        if self.chance(0.2):
            graph = rng.choice(MOVING).replace("{seed}", str(rng.randint(1, 1000)))
            return {"lavfi": graph}
        graph = rng.choice(STILLS).replace("{seed}", str(rng.randint(1, 1000)))
        graph = graph.replace("{grey:02x}", f"{rng.randint(16, 235):02x}")
        reach_x, reach_y = search[0] + 8, search[1] + 8
        pan = [[0, 0]] + [[rng.randint(-reach_x, reach_x), rng.randint(-reach_y, reach_y)]
                          for _ in range(pictures - 1)]
        return {"lavfi": graph, "pan": pan}

    def qps(self, pictures, rows=None):
        if rows:
            return [self.rng.choice(sorted(rows)) for _ in range(pictures)]
        return [self.rng.randint(0, 51) for _ in range(pictures)]


def draw_context(drawer, ctx, budget, features):
    """Phases of one context and, for each phase, when the host waits for its completions."""
    rng = drawer.rng
    phases = []
    plan = []
    rows = set()
    spent = 0

    def commit_phase(width, height, pictures, config, chain):
        qps = drawer.qps(pictures)
        table = {str(qp): drawer.table_row() for qp in set(qps) if drawer.chance(0.7)}
        extra = [rng.randint(0, 51) for _ in range(rng.randint(0, 2))]
        rows.update(qps)
        rows.update(extra)
        phase = {"width": width, "height": height, "pictures": pictures, "qp": qps, "qp_rows": table,
                 "extra_qps": extra, "chain": chain, "commit": True,
                 "source": drawer.source(width, height, pictures, config["range"])}
        phase.update(config)
        return phase

    def keep_phase(previous, pictures, chain=True):
        phase = {k: previous[k] for k in ("width", "height", "refs", "range", "thr_h", "thr_v", "qp_rows")}
        phase.update({"pictures": pictures, "qp": drawer.qps(pictures, rows), "commit": False, "chain": chain,
                      "extra_qps": [],
                      "source": drawer.source(previous["width"], previous["height"], pictures, previous["range"])})
        return phase

    def add(phase, wait="now", hold=0):
        nonlocal spent
        phases.append(phase)
        plan.append({"wait": wait, "hold": hold})
        spent += phase["pictures"] * ctu_count(phase["width"], phase["height"])

    # first phase, sized for the features that follow on the same geometry
    config = drawer.config()
    if "abort" in features:
        width, height = drawer.size(min(budget // 2, 12), ABORT_MIN_CTUS)
        pictures = 1
    elif "crowd" in features:
        # more pictures than the completion queue holds, left unread for a while
        width, height = 64, 64
        pictures = rng.randint(34, 40)
    elif "replaced" in features:
        width, height = drawer.size(max(4, budget // 4), 4)
        pictures = 3
    else:
        pictures = rng.randint(1, 3)
        width, height = drawer.size(max(1, budget // (2 * pictures)))
    first = commit_phase(width, height, pictures, config, False)
    if drawer.chance(0.3):
        first["first_flags"] = True
    add(first, hold=rng.randint(20000, 50000) if "crowd" in features else 0)

    if "abort" in features:
        abort = keep_phase(first, rng.randint(2, 3))
        abort.update({"abort": True, "flags_mask": 1})
        add(abort)
        spent -= (abort["pictures"] - 1) * ctu_count(width, height)
        if drawer.chance(0.6):
            add(keep_phase(first, 1))
    if "replaced" in features:
        # the replaced picture queues behind the first phase, so both phases leave their waits
        plan[-1]["wait"] = "none"
        replaced = commit_phase(width, height, 1, dict(config, range=drawer.config()["range"]), True)
        replaced["replaced"] = True
        add(replaced, wait="none")
        # the first picture is bound before the replaced commit stages its epoch
        plan[-1]["before"] = [f"notified {ctx} {{first_poc}}"]
        retune = commit_phase(width, height, rng.randint(1, 2), dict(drawer.config(), refs=config["refs"]), True)
        add(retune)

    # retunes, held pictures and error responses within what is left
    while spent < budget and len(phases) < 5 and (drawer.chance(0.75) or "memory_error" in features):
        previous = phases[-1]
        left = budget - spent
        kind = "memory_error" if "memory_error" in features else rng.choice(["keep", "retune", "retune", "geometry"])
        features.discard("memory_error")
        wait = {}
        if kind == "keep":
            phase = keep_phase(previous, rng.randint(1, 3), chain=drawer.chance(0.8))
        elif kind == "retune":
            phase = commit_phase(previous["width"], previous["height"], rng.randint(1, 3),
                                 dict(drawer.config(), refs=previous["refs"] if drawer.chance(0.5)
                                      else drawer.config()["refs"]), drawer.chance(0.8))
        elif kind == "geometry":
            pictures = rng.randint(1, 3)
            width, height = drawer.size(max(1, left // pictures))
            phase = commit_phase(width, height, pictures, drawer.config(), drawer.chance(0.5))
        else:
            # a read error on the source of a CTU before the last, or one write of any CTU
            pictures = rng.randint(1, 3)
            width, height = drawer.size(max(3, left // pictures), 3)
            phase = commit_phase(width, height, pictures, drawer.config(), False)
            failing = rng.randrange(pictures)
            count = ctu_count(width, height)
            if drawer.chance(0.5):
                phase["read_error"] = [failing, rng.randint(1, count - 2)]
                status = "READ_ERROR"
            else:
                phase["write_error"] = [[failing, rng.randrange(count), rng.choice(model.WRITE_REGIONS)]]
                status = "WRITE_ERROR"
            # the co-located field is left out, so a successor's status does not hang on when it was dispatched
            phase["flags_mask"] = 3
            after = "DEPENDENCY" if phase["refs"] >= 1 else "OK"
            phase["expect"] = ["OK"] * failing + [status] + [after] * (pictures - failing - 1)
        if phase["pictures"] * ctu_count(phase["width"], phase["height"]) > left and phases:
            break
        if previous.get("expect") and phase.get("chain"):
            phase["chain"] = False
        hold = rng.choice([0, 0, 0, rng.randint(2000, 30000)])
        if not phase.get("expect") and phase["pictures"] > 1 and drawer.chance(0.35):
            phase["malformed"] = [rng.randrange(phase["pictures"])]
        # the commit of this phase may come while the previous phase runs, when that phase used an
        # epoch already bound
        if (phase["commit"] and not previous["commit"] and plan[-1]["wait"] == "now"
                and not previous.get("abort") and drawer.chance(0.5)):
            plan[-1]["wait"] = rng.choice(["at_commit", "after_submits"])
        add(phase, hold=hold)
        plan[-1].update(wait)

    plan[-1]["wait"] = "now"
    for phase in phases:
        if phase.get("read_error") and phase["read_error"][0] >= phase["pictures"]:
            raise ValueError("read error past the phase")
    return phases, plan


def draw_case(seed, build):
    drawer = Drawer(seed, build)
    rng = drawer.rng
    available = BUILD_CONTEXTS[build]
    count = rng.choice([1, 1, 2, 2, 3, available])
    contexts = sorted(rng.sample(range(available), count))
    share = max(2, CTU_BUDGET // count)
    features = {ctx: set() for ctx in contexts}
    for feature, chance in (("abort", 0.35), ("memory_error", 0.4), ("replaced", 0.25), ("crowd", 0.1)):
        if drawer.chance(chance):
            # big features need a context with room to spare
            candidates = [c for c in contexts if not features[c]] if share >= 16 else []
            if candidates:
                features[rng.choice(candidates)].add(feature)
    entries = []
    plans = {}
    for ctx in contexts:
        phases, plan = draw_context(drawer, ctx, share, features[ctx])
        # a small ring would hold the host back until the abort or the replaced commit came too late
        rings = [64, 4096] if features[ctx] & {"crowd", "abort", "replaced"} else [2, 3, 5, 8, 64, 4096]
        entry = {"ctx": ctx, "ring_size": rng.choice(rings),
                 "first_poc": rng.choice([0, rng.randint(1, 1 << 20), rng.randint(1 << 30, (1 << 31) - 64)]),
                 "supply_all": drawer.chance(0.2), "crafted_colmv": drawer.chance(0.15),
                 "wait_between_phases": False, "phases": phases}
        entries.append(entry)
        plans[ctx] = plan
    base = 0x100000 if drawer.chance(0.5) else 512 * rng.randint(1, (1 << 38) // 512)
    case = {"name": f"random_{seed}_{build}", "build": build, "seed": seed, "base": hex(base),
            "schedule": "parallel" if drawer.chance(0.6) else "sequential", "contexts": entries}
    run = {
        "notify_ready": rng.choice([100, 70, 30, 5, rng.randint(1, 100)]),
        "latency_max": rng.choice([1, 10, 40, 120]),
        "ar_ready": rng.randint(20, 100), "aw_ready": rng.randint(20, 100), "w_ready": rng.randint(20, 100),
        "r_gap": rng.randint(0, 50), "r_switch": rng.randint(0, 60), "b_delay": rng.randint(0, 40),
        "irq": drawer.chance(0.25),
        "rejected_commit": drawer.chance(0.4),
    }
    return case, plans, run, drawer


# host program of one context, waits placed by the plan

def is_submit(line):
    return isinstance(line, str) and line.startswith("submit ")


def arrange(program, ctx, phases, plan, first_poc, rejected):
    phase_of = {}
    poc = first_poc
    for number, phase in enumerate(phases):
        for _ in range(phase["pictures"]):
            phase_of[poc] = number
            poc += 1

    # split the lines by phase: set-up lines go with the next submit, abort lines with the last
    heads = [[] for _ in phases]
    bodies = [[] for _ in phases]
    tails = [[] for _ in phases]
    pending = []
    current = 0
    for line in program:
        if isinstance(line, tuple) or line.startswith("idle "):
            continue
        word = line.split()[0]
        if word == "submit":
            current = phase_of[int(line.split()[2])]
            heads[current].extend(pending)
            pending = []
            bodies[current].append(line)
        elif word in ("notified", "abort", "abort_done"):
            tails[current].append(line)
        else:
            pending.append(line)
    if pending:
        raise ValueError(f"context {ctx}: host lines after the last submit: {pending}")

    waited = set()

    def waits(upto, hold=0):
        lines = [f"idle {hold}"] if hold else []
        for poc_value, number in sorted(phase_of.items()):
            if number <= upto and poc_value not in waited:
                waited.add(poc_value)
                lines.append(("wait", ctx, poc_value))
        return lines

    result = []
    deferred = None
    for number in range(len(phases)):
        head = heads[number]
        if rejected is not None and rejected[0] == number and head:
            result.extend(rejected[1])
        result.extend(line.format(first_poc=first_poc) for line in plan[number].get("before", []))
        if deferred is not None and deferred[0] == "at_commit":
            commit_at = next((k for k, line in enumerate(head) if line.startswith("commit ")), len(head) - 1)
            head = head[:commit_at + 1] + waits(deferred[1]) + head[commit_at + 1:]
        result.extend(head)
        result.extend(bodies[number])
        if deferred is not None and deferred[0] == "after_submits":
            result.extend(waits(deferred[1]))
        deferred = None
        result.extend(tails[number])
        mode = plan[number]["wait"]
        if mode == "now" or tails[number]:
            result.extend(waits(number, plan[number]["hold"]))
        elif mode in ("at_commit", "after_submits"):
            deferred = (mode, number)
    if len(waited) != len(phase_of):
        raise ValueError(f"context {ctx}: pictures left without a wait")
    return result


def rejected_commit(drawer, ctx):
    rng = drawer.rng
    width, height, refs, rx, ry = 128, 64, 1, 16, 8
    fault = rng.choice(["width", "height", "refs", "range_x", "range_y", "large"])
    if fault == "width":
        width = 64 + 8 * rng.randint(0, 20) + rng.randint(1, 7)
    elif fault == "height":
        height = rng.choice([0, 8, 56, 64 + rng.randint(1, 7)])
    elif fault == "refs":
        refs = 3
    elif fault == "range_x":
        rx = rng.choice([132, 252, 4 * rng.randint(1, 31) + rng.randint(1, 3)])
    elif fault == "range_y":
        ry = rng.choice([68, 124, 4 * rng.randint(1, 15) + rng.randint(1, 3)])
    else:
        width, height = drawer.max_width + 8 * rng.randint(1, 4), drawer.max_height
    status = 0x1000 + 0x400 * ctx + CTX_STATUS
    return [f"cfg {ctx} {width} {height} {refs} {rx} {ry} 2 1", f"commit {ctx}",
            f"read 0x{status:x} 0x4 0x4", f"write 0x{status:x} 0x4", f"read 0x{status:x} 0x0 0x4"]


def build(case, plans, run, drawer, out_dir):
    path = os.path.join(out_dir, "case.json")
    os.makedirs(out_dir, exist_ok=True)
    with open(path, "w") as handle:
        json.dump(case, handle, indent=1)
        handle.write("\n")
    loaded, programs = gen_case.load_case(path)
    rng = np.random.default_rng(case["seed"])
    layout = {"cursor": int(str(loaded["base"]), 0), "memory": {}, "fields": {}}
    contexts = [gen_case.context_program(fields, phases, layout, rng, out_dir) for fields, phases in programs]

    # one rejected commit, ahead of a later commit of one context
    rejected_ctx = None
    if run["rejected_commit"]:
        choices = [(entry["ctx"], number) for entry in case["contexts"]
                   for number, phase in enumerate(entry["phases"]) if number > 0 and phase["commit"]]
        if choices:
            rejected_ctx = drawer.rng.choice(choices)
    for program, entry in zip(contexts, case["contexts"]):
        rejected = None
        if rejected_ctx and rejected_ctx[0] == entry["ctx"]:
            rejected = (rejected_ctx[1], rejected_commit(drawer, entry["ctx"]))
        program["program"] = arrange(program["program"], entry["ctx"], entry["phases"], plans[entry["ctx"]],
                                     entry["first_poc"], rejected)

    operations = [op for c in contexts for op in c["operations"]]
    pictures = [p for c in contexts for p in c["pictures"]]
    plane_map = {p["src"]: p["plane"] for p in pictures}
    max_width, max_height = gen_case.BUILDS[case["build"]]
    start = time.time()
    states = {}
    modelled, beats, notify, completions = model.run_jobs(operations, plane_map, layout["fields"],
                                                          max_width=max_width, max_height=max_height,
                                                          contexts=states)
    model_seconds = time.time() - start

    outcome = {(c[0], c[1]): c for c in completions}
    for entry in pictures:
        got = outcome[(entry["ctx"], entry["poc"])]
        wanted = "DESC_ERROR" if entry["bad"] else entry["status"]
        if model.status_codes(got[2]) != model.status_codes(wanted):
            raise ValueError(f"context {entry['ctx']} POC {entry['poc']}: the case expects {wanted}, "
                             f"the model gives status {got[2]}")

    # A read error or abort can come after the last CTU has started, so every CTU may be done
    def resolve(line):
        if isinstance(line, tuple):
            c = outcome[(line[1], line[2])]
            done = model.ctus_exact(c[3])
            return f"wait {c[0]} {c[1]} {model.status_text(c[2])} {'*' if done is None else done}"
        return line

    build_word = BUILD_CONTEXTS[case["build"]] | BUILD_ENGINES[case["build"]] << 8
    host = ["read 0x000 0x464D4531 0xFFFFFFFF", f"read 0x004 0x{build_word:x} 0xFFFF",
            f"read 0x008 0x{max_height << 16 | max_width:x} 0xFFFFFFFF"]
    for program in contexts:
        host.extend(program["setup"])
    host.append("enable")
    if case["schedule"] == "parallel" and len(contexts) > 1:
        host.append("parallel")
        for program in contexts:
            host.append("thread")
            host.extend(resolve(line) for line in program["program"])
        host.append("join")
    else:
        for program in contexts:
            host.extend(resolve(line) for line in program["program"])
    if rejected_ctx:
        host.extend([f"read 0x{IRQ_STATUS:x} 0x8 0x8", f"write 0x{IRQ_STATUS:x} 0x8",
                     f"read 0x{IRQ_STATUS:x} 0x0 0x8"])
    host.extend(gen_case.counter_checks(operations, completions, beats))
    for program in contexts:
        host.extend(gen_case.epoch_checks(program["ctx"], states[program["ctx"]]))
    # a pop of the empty queue is ignored
    host.extend(["write 0x030 0x1", "read 0x020 0x0 0x3F", "read 0x014 0x0 0x3", "end"])

    info = {"case": case["name"], "ctus": sum(p.geometry.count for p in modelled), "pictures": len(pictures),
            "contexts": len(contexts), "expected_beats": len(beats)}
    gen_case.write_files(out_dir, layout["memory"], beats, host, notify, info)
    args = [f"+notify_ready={run['notify_ready']}", f"+latency_max={run['latency_max']}",
            f"+ar_ready={run['ar_ready']}", f"+aw_ready={run['aw_ready']}", f"+w_ready={run['w_ready']}",
            f"+r_gap={run['r_gap']}", f"+r_switch={run['r_switch']}"]
    if run["irq"]:
        args.append("+irq")
    with open(os.path.join(out_dir, "args.txt"), "w") as handle:
        handle.write(" ".join(args) + "\n")
    statuses = {}
    names = {v: k for k, v in model.STATUS.items()}
    for c in completions:
        name = "|".join(names[code] for code in sorted(model.status_codes(c[2])))
        statuses[name] = statuses.get(name, 0) + 1
    print(f"{case['name']}: {len(contexts)} contexts, {len(pictures)} pictures, {info['ctus']} CTUs modelled, "
          f"statuses {', '.join(f'{k} {v}' for k, v in sorted(statuses.items()))}, "
          f"model {model_seconds:.1f} s, run {' '.join(args)}")


def main():
    parser = argparse.ArgumentParser(description="draws a top-level case from a seed and builds its files")
    parser.add_argument("seed", type=int)
    parser.add_argument("--build", choices=sorted(gen_case.BUILDS), required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case, plans, run, drawer = draw_case(args.seed, args.build)
    build(case, plans, run, drawer, args.out)


if __name__ == "__main__":
    main()
