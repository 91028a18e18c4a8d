#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys
import time
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fme_model as model

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
BUILDS = {"small": (1920, 1080), "large": (3840, 2160)}
DEFAULTS = {
    "ctx": 0, "refs": 1, "range": [64, 32], "qp": 30, "thr_h": 4, "thr_v": 1,
    "thr_homogeneous": 65470, "thr_flat": 65523, "lambda": 0x1E0,
    "base": "0x100000", "build": "small", "ring_size": 64, "colmv": True,
    "first_flags": False, "check_ctus": None, "seed": 1, "chain": False, "flags_mask": 7,
    "crafted_colmv": False, "qp_rows": {}, "malformed": [], "supply_all": False,
    "doorbell": "together", "commit": True, "replaced": False, "abort": False, "expect": None,
    "read_error": None, "hold_completions": 0, "fill_completions": False,
    "descriptor_error": [], "window_error": None, "write_error": None, "rejected_commit": None,
    "dummy_commit": False, "steer": [], "steer_last": None, "doorbell_in_abort": False, "after_notify": False,
    "commit_pair": None, "wait_notified": None, "before_enable": False, "recommits": 0, "counters": False,
    "order": None, "reference_pictures": {},
}

CASE_FIELDS = {"name", "source", "width", "height", "pictures", "phases", "wait_between_phases", "extra_qps",
               "same_as", "first_poc", "retune", "host_lines", "note"}
PHASE_FIELDS = set()


COMPLETION_DEPTH = 32
CTX_STATUS = 0x03C
EPOCH = 0x034
SUBMIT_EPOCH = 0x040
IRQ_STATUS = 0x018
CNT_CTUS = 0x050
CNT_WR_BEATS = 0x044


def align(value, step=512):
    return (value + step - 1) // step * step


# clip generation

def run_ffmpeg(graph, width, height, frames, scratch):
    path = os.path.join(scratch, "clip.yuv")
    command = ["ffmpeg", "-nostdin", "-loglevel", "error", "-y", "-f", "lavfi", "-i", graph,
               "-frames:v", str(frames), "-pix_fmt", "yuv420p10le", "-f", "rawvideo", path]
    subprocess.run(command, check=True)
    data = np.fromfile(path, dtype="<u2")
    os.remove(path)
    frame = width * height * 3 // 2
    if data.size < frame * frames:
        raise RuntimeError(f"ffmpeg produced {data.size} samples, expected {frame * frames}")
    return [data[k * frame:k * frame + width * height].reshape(height, width).astype(np.int64)
            for k in range(frames)]


def make_pictures(phase, scratch):
    width, height, count = phase["width"], phase["height"], phase["pictures"]
    source = phase["source"]
    if "pan" in source:
        offsets = source["pan"][:count]
        if len(offsets) < count:
            raise ValueError("pan list shorter than the picture count")
        xs = [o[0] for o in offsets]
        ys = [o[1] for o in offsets]
        big_width = align(width + max(xs) - min(xs), 8)
        big_height = align(height + max(ys) - min(ys), 8)
        graph = source["lavfi"].format(w=big_width, h=big_height)
        still = run_ffmpeg(graph, big_width, big_height, 1, scratch)[0]
        planes = []
        for x, y in offsets:
            left, top = x - min(xs), y - min(ys)
            planes.append(still[top:top + height, left:left + width].copy())
        return planes, [tuple(o) for o in offsets]
    graph = source["lavfi"].format(w=width, h=height)
    return run_ffmpeg(graph, width, height, count, scratch), [None] * count


# memory images

def tiled_plane(plane, rng):
    height, width = plane.shape
    cols, rows = -(-width // 64), -(-height // 64)
    tiles = rng.integers(0, 1 << 16, size=(rows * 64, cols * 64), dtype=np.uint16)
    tiles[:height, :width] = plane
    data = tiles.reshape(rows, 64, cols, 64).transpose(0, 2, 1, 3)
    return data.astype("<u2").tobytes()


def hex_line(address, chunk):
    return f"{address:010x} {chunk[::-1].hex()}"


def write_beats(path, beats):
    with open(path, "w") as handle:
        for address in sorted(beats):
            handle.write(hex_line(address, beats[address]) + "\n")


def add_region(beats, address, data):
    if address % 32 or len(data) % 32:
        raise ValueError("unaligned region")
    for k in range(0, len(data), 32):
        beats[address + k] = data[k:k + 32]


# case expansion

def expand_phases(fields, path):
    phases = fields.get("phases") or [{}]
    known = set(DEFAULTS) | CASE_FIELDS | PHASE_FIELDS
    for part in [fields] + phases:
        unknown = set(part) - known
        if unknown:
            raise ValueError(f"{path}: unknown case fields {sorted(unknown)}")
    expanded = []
    for phase in phases:
        merged = {k: v for k, v in fields.items() if k not in ("phases", "contexts")}
        merged.update(phase)
        expanded.append(merged)
    return expanded


def load_case(name):
    path = name if name.endswith(".json") else os.path.join(CASE_DIR, name + ".json")
    with open(path) as handle:
        case = json.load(handle)
    case.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    for key, value in DEFAULTS.items():
        case.setdefault(key, value)
    unknown = set(case) - set(DEFAULTS) - CASE_FIELDS - PHASE_FIELDS - {"contexts", "schedule"}
    if unknown:
        raise ValueError(f"{path}: unknown case fields {sorted(unknown)}")
    programs = []
    for number, entry in enumerate(case.get("contexts") or [{}]):
        fields = {k: v for k, v in case.items() if k not in ("contexts", "schedule", "name")}
        if "phases" in entry:
            fields.pop("phases", None)
        fields.update(entry)
        if case.get("contexts") and "ctx" not in entry:
            fields["ctx"] = number
        programs.append((fields, expand_phases(fields, path)))
    return case, programs


def qp_list(phase):
    qp = phase["qp"]
    return qp if isinstance(qp, list) else [qp] * phase["pictures"]


def expected_status(phase, k):
    """Status a case expects of picture k of a phase, several names joined by "|" where timing
    decides which event reaches the picture first."""
    expect = phase["expect"]
    if isinstance(expect, list) and k < len(expect) and expect[k]:
        return expect[k]
    if phase["abort"]:
        return "ABORTED"
    if phase["replaced"]:
        return "EPOCH_ERROR"
    if isinstance(expect, list):
        return "OK"
    return expect or "OK"


# Orders of events that a phase fixes by holding one source read of a picture back. The read
# orders hold its failed source read, the abort orders a read of its first picture.
READ_ORDERS = ("write_then_read", "started_then_read")
ABORT_ORDERS = ("write_then_abort", "started_then_abort")


def source_burst(src, geometry, ctu, last=False):
    """First and last byte of the first or the last source burst of a CTU."""
    cy = ctu // geometry.cols
    rows = min(64, geometry.height - 64 * cy)
    start = src + 8192 * ctu + (512 * (rows // 4 - 1) if last else 0)
    return start, start + 511


# statuses of descriptors that may never have run
NOT_RUN = {model.STATUS[name] for name in ("EPOCH_ERROR", "ABORTED", "DESC_READ")}


def context_program(fields, phases, layout, rng, scratch):
    """Memory, host lines and model operations of one context.

    Host lines may hold ("wait", ctx, poc) placeholders, filled in once the model has run.
    """
    ctx = fields["ctx"]
    ring_base = layout["cursor"]
    cursor = align(ring_base + 64 * fields["ring_size"])
    setup = [f"ring {ctx} 0x{ring_base:x} {fields['ring_size']}"]
    program = []
    operations = []
    pictures = []
    first_index = 0
    poc = fields.get("first_poc", 0)
    doorbell = fields["doorbell"]
    replaced_pending = False
    abort_kept_pending = False
    previous_phase = []
    commits = 0
    for number, phase in enumerate(phases):
        planes, motion = make_pictures(phase, scratch)
        width, height = phase["width"], phase["height"]
        geometry = model.Geometry(width, height)
        rx, ry = phase["range"]
        lines = setup if number == 0 else program
        order = phase["order"]
        if order is not None and order not in READ_ORDERS + ABORT_ORDERS:
            raise ValueError(f"unknown order {order}")
        if order in READ_ORDERS and not phase["read_error"]:
            raise ValueError(f"{order} needs a read_error")
        if order in ABORT_ORDERS and (not phase["abort"] or phase["doorbell_in_abort"]):
            raise ValueError(f"{order} needs an abort that waits for abort done")
        if phase["after_notify"] and previous_phase:
            # the retune is staged once the previous epoch is bound
            program.append(f"notified {ctx} {previous_phase[0]['poc']}")
        if phase["wait_notified"]:
            # another context's picture has its first record in memory, so it runs while this phase commits
            program.append("notified {} {}".format(*phase["wait_notified"]))
        if phase["before_enable"] and number > 0:
            raise ValueError("only the first phase can submit before the enable")
        if phase["rejected_commit"]:
            lines.extend(rejected_commit(ctx, phase, operations))
        if number == 0 or phase["commit"]:
            cfg = {"width": width, "height": height, "refs": phase["refs"], "range_x": rx, "range_y": ry,
                   "thr_h": phase["thr_h"], "thr_v": phase["thr_v"]}
            lines.append(f"cfg {ctx} {width} {height} {phase['refs']} {rx} {ry} {phase['thr_h']} {phase['thr_v']}")
            operations.append({"op": "cfg", "ctx": ctx, "cfg": cfg})
            rows = {}
            for qp in sorted(set(qp_list(phase)) | set(phase.get("extra_qps", []))):
                rows[qp] = tuple(phase["qp_rows"].get(str(qp),
                                 (phase["thr_homogeneous"], phase["thr_flat"], phase["lambda"])))
            for qp, row in sorted(rows.items()):
                lines.append(f"qp {ctx} {qp} {row[0]} {row[1]} 0x{row[2]:x}")
                operations.append({"op": "qp", "ctx": ctx, "qp": qp, "row": row})
            if phase["dummy_commit"]:
                # same register traffic as a commit, to an unmapped context offset
                lines.append(f"write 0x{0x1000 + 0x400 * ctx + 0x2C:x} 0x1")
            elif phase["steer"]:
                # commits and table writes timed against the previous phase's pictures
                qp, row = sorted(rows.items())[0]
                for k, offset in enumerate(phase["steer"]):
                    lines.append(f"steer_commit {ctx} {previous_phase[k]['poc']} {offset} 1")
                    operations.append({"op": "commit", "ctx": ctx})
                    commits += 1
            elif phase["commit_pair"] is not None:
                # the second commit lands during the first one's table copy and is rejected
                lines.append(f"commit_pair {ctx} {phase['commit_pair']}")
                operations.append({"op": "commit", "ctx": ctx})
                operations.append({"op": "commit", "ctx": ctx, "during_copy": True})
                commits += 1
            else:
                lines.append(f"commit {ctx}")
                operations.append({"op": "commit", "ctx": ctx})
                commits += 1
        if replaced_pending:
            # the replaced epoch's pictures reach dispatch only after this commit
            operations.append({"op": "dispatch", "ctx": ctx})
            replaced_pending = False
        if not (phase["chain"] and pictures):
            first_index = len(pictures)
        if phase["before_enable"] and doorbell == "after_completion":
            raise ValueError("pictures submitted before the enable cannot wait for their completions one by one")
        phase_start = len(program)
        phase_pictures = []
        for k, plane in enumerate(planes):
            src = cursor
            luma = tiled_plane(plane, rng)
            add_region(layout["memory"], src, luma)
            cursor = align(cursor + len(luma))
            out = cursor
            cursor = align(cursor + 3584 * geometry.count)
            status = expected_status(phase, k)
            write_faults = [fault for fault in write_errors(phase, geometry.count) if fault[0] == k]
            entry = {"ctx": ctx, "poc": poc, "src": src, "out": out, "plane": plane, "geometry": geometry,
                     "motion": motion[k], "qp": qp_list(phase)[k], "phase": number,
                     "bad": k in phase["malformed"], "status": status}
            pictures.append(entry)
            phase_pictures.append(entry)
            # Pictures that may never have run serve no later picture. A failed write shows that
            # the picture ran, whatever else ended it.
            entry["ran"] = (bool(write_faults) or not model.status_codes(status) & NOT_RUN
                            or (k == 0 and phase["order"] == "started_then_abort"))
            good = [p for p in pictures[first_index:-1] if not p["bad"] and p["ran"]]
            previous = [good[-1 - d] if len(good) > d else None for d in (0, 1)]
            field_of = previous[0]
            chosen = phase["reference_pictures"].get(str(len(pictures) - 1))
            if chosen is not None:
                # reference 0, reference 1 and field named by picture number within the context
                if max(chosen) >= len(pictures) - 1:
                    raise ValueError(f"picture {len(pictures) - 1} names a later picture as its reference")
                previous = [pictures[number] for number in chosen[:2]]
                field_of = pictures[chosen[2]]
            entry["reference"] = previous[0]
            flags = 0
            refs = [0, 0]
            decs = [0, 0]
            colmv = 0
            for r in range(2):
                if (r < phase["refs"] or phase["supply_all"]) and previous[r] is not None:
                    flags |= 1 << r
                    refs[r] = previous[r]["src"]
                    decs[r] = previous[r]["out"] + 3072 * previous[r]["geometry"].count
            if phase["colmv"] and field_of is not None:
                flags |= 4
                colmv = field_of["out"] + 2560 * field_of["geometry"].count
                if phase["crafted_colmv"]:
                    # full 16-bit range, so the saturation to 10 bits is exercised
                    colmv = cursor
                    raw = rng.integers(-32768, 32768, size=(geometry.count, 64, 4)).astype("<i2")
                    small = rng.integers(-40, 40, size=raw.shape).astype("<i2")
                    raw = np.where(rng.random(raw.shape) < 0.5, raw, small).astype("<i2")
                    add_region(layout["memory"], colmv, raw.tobytes())
                    layout["fields"][colmv] = [model.parse_motion_field(raw[i].tobytes())
                                               for i in range(geometry.count)]
                    cursor = align(cursor + raw.nbytes)
            flags &= phase["flags_mask"]
            if entry["bad"]:
                # QP 52 is past the table, so the descriptor is retired as malformed
                entry["qp"] = 52
            if k == 0 and phase["first_flags"]:
                # never searched, so these point at memory the testbench fills with junk
                junk = cursor
                cursor = align(cursor + 4 * 3584 * geometry.count)
                flags = 7 if phase["refs"] >= 2 else 5
                refs = [junk, junk + 3584 * geometry.count]
                decs = [junk + 2 * 3584 * geometry.count, junk + 3 * 3584 * geometry.count]
                colmv = junk
            # injected error responses, each read range failing once
            faults = {}
            held_release = []
            if phase["read_error"] and phase["read_error"][0] == k:
                ctu = phase["read_error"][1]
                if not 0 <= ctu < geometry.count:
                    raise ValueError("read_error names a CTU outside the picture")
                first, last = source_burst(src, geometry, ctu)
                beat = phase["read_error"][2] if len(phase["read_error"]) > 2 else None
                if beat is not None and (phase["order"] is not None or not 0 <= beat < 16):
                    raise ValueError("a failed beat needs no order and a beat number from 0 to 15")
                if phase["order"] == "write_then_read":
                    if not write_faults or min(fault[1] for fault in write_faults) >= ctu:
                        raise ValueError("write_then_read needs a failed write of a CTU before the failed read")
                    program.append(f"rhold 0x{first:x} 0x{last:x}")
                    held_release = ["write_error_quiet 64", "rrelease"]
                    faults["write_first"] = True
                elif phase["order"] == "started_then_read":
                    # the last burst, so the CTU's other bursts leave room for the next CTU's reads
                    if ctu + 1 >= geometry.count:
                        raise ValueError("started_then_read needs a CTU after the failed read")
                    first, last = source_burst(src, geometry, ctu, last=True)
                    following = source_burst(src, geometry, ctu + 1)
                    program.append(f"rhold 0x{first:x} 0x{last:x}")
                    held_release = [f"read_issued 0x{following[0]:x} 0x{following[1]:x}", "rrelease"]
                    faults["source_fault_late"] = True
                if beat is None:
                    program.append(f"slverr_once 0x{first:x} 0x{last:x}")
                else:
                    program.append(f"slverr_beat_once 0x{first + 32 * beat:x}")
                faults["source_fault"] = ctu
            if k == 0 and phase["order"] in ABORT_ORDERS:
                if phase["order"] == "write_then_abort":
                    if not write_faults:
                        raise ValueError("write_then_abort needs a failed write in the first picture")
                    held = min(fault[1] for fault in write_faults) + 1
                    faults["write_first"] = True
                else:
                    held = geometry.count - 1
                    faults["dispatched"] = True
                    faults["abort_after"] = held
                if held >= geometry.count:
                    raise ValueError(f"{phase['order']} holds CTU {held} of a picture of {geometry.count} CTUs")
                first, last = source_burst(src, geometry, held)
                program.append(f"rhold 0x{first:x} 0x{last:x}")
            if phase["steer_last"] and phase["steer_last"][0] == "commit_staged" and k + 1 == len(planes):
                # this picture carries a staged epoch, which the steered commit below replaces
                program.append(f"commit {ctx}")
                program.append("idle 200")
                operations.append({"op": "commit", "ctx": ctx})
                commits += 1
            if k in phase["descriptor_error"]:
                descriptor = ring_base + 64 * ((len(pictures) - 1) % fields["ring_size"])
                program.append(f"slverr_once 0x{descriptor:x} 0x{descriptor + 63:x}")
                faults["descriptor_fault"] = True
            if phase["window_error"] and phase["window_error"][0] == k:
                kind = phase["window_error"][1]
                start = window_region(kind, refs, decs, colmv)
                program.append(f"slverr_once 0x{start:x} 0x{start + 511:x}")
                faults["read_fault"] = kind
            if write_faults:
                faults["write_faults"] = []
                for _, ctu, region in write_faults:
                    start, size = model.write_range(out, geometry.count, ctu, region)
                    program.append(f"wslverr 0x{start:x} 0x{start + size - 1:x}")
                    faults["write_faults"].append((ctu, region))
            if (faults.get("descriptor_fault") or "read_fault" in faults) and doorbell != "after_completion":
                # the failing range must meet no other read, so each picture waits for the one before
                raise ValueError("descriptor and window errors need the doorbell after each completion")
            program.append(f"submit {ctx} {poc} {entry['qp']} {flags} 0x{src:x} 0x{refs[0]:x} 0x{refs[1]:x} "
                           f"0x{decs[0]:x} 0x{decs[1]:x} 0x{colmv:x} 0x{out:x}")
            program.extend(held_release)
            operation = {"op": "submit", "ctx": ctx, "poc": poc, "qp": entry["qp"], "flags": flags,
                         "src": src, "ref": refs, "ref_dec": decs, "colmv": colmv, "out": out}
            operation.update(faults)
            if status != "OK":
                operation["expect"] = status
            if phase["replaced"] or phase["before_enable"]:
                operation["deferred"] = True
            operations.append(operation)
            if phase["steer_last"] and k + 1 == len(planes):
                # a commit or a table write of the same row, timed against this descriptor's landing
                kind, offset = phase["steer_last"][:2]
                qp = entry["qp"]
                row = tuple(phase["qp_rows"].get(str(qp), (phase["thr_homogeneous"], phase["thr_flat"],
                                                           phase["lambda"])))
                if kind == "table":
                    # an optional third value replaces thr_homogeneous, for the next commit to pick up
                    if len(phase["steer_last"]) > 2:
                        row = (phase["steer_last"][2],) + row[1:]
                    program.append(f"steer_table {ctx} {poc} {offset} 2 {qp} {row[0]} {row[1]} 0x{row[2]:x}")
                    operations.append({"op": "qp", "ctx": ctx, "qp": qp, "row": row})
                else:
                    program.append(f"steer_commit {ctx} {poc} {offset} 2")
                    operations.append({"op": "commit", "ctx": ctx})
                    commits += 1
            if doorbell == "after_completion":
                program.append(("wait", ctx, poc))
            poc += 1
        if phase["before_enable"]:
            # these descriptors wait in the ring, and dispatch starts after the commits that follow them
            setup.extend(program[phase_start:])
            del program[phase_start:]
        for _ in range(phase["recommits"]):
            (setup if phase["before_enable"] else program).append(f"commit {ctx}")
            operations.append({"op": "commit", "ctx": ctx})
            commits += 1
        if phase["before_enable"]:
            operations.append({"op": "dispatch", "ctx": ctx})
        if abort_kept_pending:
            program.append(f"abort_kept {ctx}")
            abort_kept_pending = False
        if phase["replaced"]:
            replaced_pending = True
        if phase["abort"]:
            if phase["order"] == "write_then_abort":
                program.append("write_error_quiet 64")
            elif phase["order"] == "started_then_abort":
                program.append("rheld")
            else:
                program.append(f"notified {ctx} {phase_pictures[0]['poc']}")
            program.append(f"abort {ctx}")
            if phase["order"] in ABORT_ORDERS:
                # the held read keeps the first picture in flight until the abort has reached it
                program.extend(["idle 100", "rrelease"])
            if phase["doorbell_in_abort"]:
                # the next phase rings its doorbell while the abort is pending
                abort_kept_pending = True
            else:
                program.append(f"abort_done {ctx}")
        last_phase = number + 1 == len(phases)
        abort_waits = phase["abort"] and not phase["doorbell_in_abort"]
        if doorbell != "after_completion" and (abort_waits or last_phase or
                                               (fields.get("wait_between_phases", True) and not phase["replaced"]
                                                and not phase["doorbell_in_abort"])):
            # the host leaves the completion queue alone for a while, so it fills
            if phase["hold_completions"]:
                program.append(f"idle {phase['hold_completions']}")
            if phase["fill_completions"]:
                program.append(f"cpl_fill {COMPLETION_DEPTH}")
            program.extend(("wait", ctx, p["poc"]) for p in pictures if not p.get("waited"))
            for p in pictures:
                p["waited"] = True
            if phase["counters"]:
                program.append("counters")
        previous_phase = phase_pictures
    if replaced_pending:
        raise ValueError("a replaced phase must be followed by a phase that commits again")
    if abort_kept_pending:
        raise ValueError("an abort with a kept doorbell must be followed by a phase")
    if cursor > 1 << 40:
        raise ValueError(f"memory layout ends at 0x{cursor:x}, past the 40-bit address space")
    setup.insert(1, f"span {ctx} 0x{ring_base:x} 0x{cursor - 1:x}")
    layout["cursor"] = cursor
    return {"ctx": ctx, "setup": setup, "program": program, "operations": operations, "pictures": pictures,
            "commits": commits, "same_as": fields.get("same_as")}


def write_errors(phase, count):
    """Failing writes of a phase as (picture, CTU, region), from its write_error field.

    A bare picture number fails every write of that picture's last CTU. Otherwise each entry is
    [picture, CTU, region], where the CTU may be "last" or "middle" and the region "all".
    """
    value = phase["write_error"]
    if value is None:
        return []
    if isinstance(value, int):
        value = [[value, "last", "all"]]
    faults = []
    for picture, ctu, region in value:
        ctu = {"last": count - 1, "middle": count // 2}.get(ctu, ctu)
        if not 0 <= ctu < count:
            raise ValueError(f"write_error names CTU {ctu} of a picture of {count} CTUs")
        for name in model.WRITE_REGIONS if region == "all" else [region]:
            faults.append((picture, ctu, name))
    return faults


def window_region(kind, refs, decs, colmv):
    """First 512 bytes of the reference plane, decimated plane or field that a window read names."""
    if kind == "colmv":
        start = colmv
    elif kind.endswith("_full"):
        start = refs[int(kind[3])]
    else:
        start = decs[int(kind[3])]
    if not start:
        raise ValueError(f"window error on {kind}, which the descriptor does not supply")
    return start


def rejected_commit(ctx, phase, operations):
    """A commit of a configuration that the model rejects at every build, and the status bits it sets."""
    bad = {"width": phase["width"], "height": phase["height"], "refs": phase["refs"],
           "range_x": phase["range"][0], "range_y": phase["range"][1], "thr_h": phase["thr_h"],
           "thr_v": phase["thr_v"]}
    bad.update(phase["rejected_commit"])
    if any(model.cfg_valid(bad, *size) for size in BUILDS.values()):
        raise ValueError(f"context {ctx}: the rejected commit {bad} is valid at some build")
    operations.append({"op": "cfg", "ctx": ctx, "cfg": bad})
    operations.append({"op": "commit", "ctx": ctx})
    status = 0x1000 + 0x400 * ctx + CTX_STATUS
    return [f"cfg {ctx} {bad['width']} {bad['height']} {bad['refs']} {bad['range_x']} {bad['range_y']} "
            f"{bad['thr_h']} {bad['thr_v']}", f"commit {ctx}",
            f"read 0x{status:x} 0x4 0x4", f"write 0x{status:x} 0x4", f"read 0x{status:x} 0x0 0x4",
            f"read 0x{IRQ_STATUS:x} 0x8 0x8", f"write 0x{IRQ_STATUS:x} 0x8", f"read 0x{IRQ_STATUS:x} 0x0 0x8"]


def counter_checks(operations, completions, beats):
    """Counter reads at the end of a case.

    CNT_CTUS is known whenever every completion gives its CTUs done. CNT_WR_BEATS is known
    only when no write failed, since the CTUs after a failed write still write as timing allows,
    and otherwise the testbench checks it against its own count of W handshakes.
    """
    lines = []
    exact = [model.ctus_exact(c[3]) for c in completions]
    if None not in exact:
        lines.append(f"read 0x{CNT_CTUS:03x} {sum(exact)} 0xFFFFFFFF")
    if None in exact or any(op.get("write_faults") for op in operations):
        lines.append("counters")
    else:
        lines.append(f"read 0x{CNT_WR_BEATS:03x} {len(beats)} 0xFFFFFFFF")
    return lines


def epoch_checks(ctx, state):
    """EPOCH, SUBMIT_EPOCH and the epoch valid bits of CTX_STATUS, as the model leaves the context.

    The active field reads 0 until the first binding.
    """
    active = state.active["epoch"] if state.active is not None else 0
    staged = state.staged["epoch"] if state.staged is not None else 0
    submit = staged if state.staged is not None else active
    valid = state.staged is not None or state.active is not None
    flags = int(state.staged is not None) << 16 | int(state.active is not None) << 17
    base = 0x1000 + 0x400 * ctx
    return [f"read 0x{base + EPOCH:x} 0x{active | staged << 16:x} 0xFFFFFFFF",
            f"read 0x{base + SUBMIT_EPOCH:x} 0x{submit | valid << 16:x} 0x1FFFF",
            f"read 0x{base + CTX_STATUS:x} 0x{flags:x} 0x30000"]


def same_results(modelled, ctx, other):
    """The model's records, fields and tiles of two contexts, apart from the context byte."""
    def key(picture):
        return [(c.index, [b & ~0xFF if n == 0 else b for n, b in enumerate(c.record)], c.field,
                 tile_bytes_of(c)) for c in picture.results]
    mine = [key(p) for p in modelled if p.ctx == ctx]
    theirs = [key(p) for p in modelled if p.ctx == other]
    return mine == theirs


def tile_bytes_of(ctu):
    return model.tile_bytes(ctu.tile)


def build(case, programs, out_dir, check, write=True):
    rng = np.random.default_rng(zlib.crc32(case["name"].encode()) ^ case["seed"])
    max_width, max_height = BUILDS[case["build"]]
    layout = {"cursor": int(str(case["base"]), 0), "memory": {}, "fields": {}}
    os.makedirs(out_dir, exist_ok=True)
    contexts = [context_program(fields, phases, layout, rng, out_dir) for fields, phases in programs]
    if len({c["ctx"] for c in contexts}) != len(contexts):
        raise ValueError("two programs name the same context")
    memory = layout["memory"]
    operations = [op for c in contexts for op in c["operations"]]
    pictures = [p for c in contexts for p in c["pictures"]]

    plane_map = {p["src"]: p["plane"] for p in pictures}
    start = time.time()
    states = {}
    modelled, beats, notify, completions = model.run_jobs(operations, plane_map, layout["fields"],
                                                          max_width=max_width, max_height=max_height,
                                                          contexts=states)
    model_seconds = time.time() - start

    # expected statuses against the model, which derives epoch errors on its own
    outcome = {(c[0], c[1]): c for c in completions}
    for entry in pictures:
        got = outcome[(entry["ctx"], entry["poc"])]
        wanted = "DESC_ERROR" if entry["bad"] else entry["status"]
        if model.status_codes(got[2]) != model.status_codes(wanted):
            raise ValueError(f"context {entry['ctx']} POC {entry['poc']}: the case expects {wanted}, "
                             f"the model gives status {got[2]}")
    for program in contexts:
        if program["same_as"] is not None and not same_results(modelled, program["ctx"], program["same_as"]):
            raise ValueError(f"context {program['ctx']}: model results differ from context {program['same_as']}")

    def resolve(line):
        if isinstance(line, tuple):
            c = outcome[(line[1], line[2])]
            return f"wait {c[0]} {c[1]} {model.status_text(c[2])} {model.ctus_text(c[3])}"
        return line

    final_host = ["read 0x000 0x464D4531 0xFFFFFFFF"]
    for program in contexts:
        final_host.extend(program["setup"])
    final_host.append("enable")
    final_host.extend(case.get("host_lines", []))
    if case.get("schedule", "sequential") == "parallel" and len(contexts) > 1:
        final_host.append("parallel")
        for program in contexts:
            final_host.append("thread")
            final_host.extend(resolve(line) for line in program["program"])
        final_host.append("join")
    else:
        for program in contexts:
            final_host.extend(resolve(line) for line in program["program"])
    for line in counter_checks(operations, completions, beats):
        if line != final_host[-1]:
            final_host.append(line)
    for program in contexts:
        final_host.extend(epoch_checks(program["ctx"], states[program["ctx"]]))
    final_host.append("read 0x014 0x0 0x3")
    final_host.append("end")

    # blocks that count towards the true-displacement share, with the pan between picture and reference 0
    textured_lines = []
    by_key = {(p.ctx, p.poc): p for p in modelled}
    for entry in pictures:
        picture = by_key.get((entry["ctx"], entry["poc"]))
        reference = entry["reference"]
        # a phase crops its own still, so only a reference of the same phase shares the pan
        if (picture is None or not picture.ref_use[0] or entry["motion"] is None or reference is None
                or reference["phase"] != entry["phase"] or entry["status"] != "OK"):
            continue
        shift = (entry["motion"][0] - reference["motion"][0], entry["motion"][1] - reference["motion"][1])
        for index, block, hit in model.true_displacement_blocks(picture, shift):
            textured_lines.append((entry["ctx"], entry["poc"], index, block, shift[0], shift[1], hit))
    textured = len(textured_lines)
    true_motion = sum(line[6] for line in textured_lines)

    info = {
        "case": case["name"],
        "ctus": sum(p.geometry.count for p in modelled),
        "pictures": len(pictures),
        "width": programs[0][1][0]["width"],
        "height": programs[0][1][0]["height"],
        "contexts": len(contexts),
        "textured_blocks": textured,
        "true_motion_blocks": true_motion,
        "true_motion_share": f"{true_motion / textured:.4f}" if textured else "n/a",
        "record_beats": sum(len(c.record) for p in modelled for c in p.results),
        "leaves_64": leaf_count(modelled, 64),
        "leaves_32": leaf_count(modelled, 32),
        "leaves_16": leaf_count(modelled, 16),
        "leaves_8": leaf_count(modelled, 8),
        "leaves_homogeneous": sum(c.homogeneous[info[3]] for p in modelled for c in p.results
                                  for info in c.leaf_info),
        "leaves_multi_type": sum(bin(info[4]).count("1") > 1 for p in modelled for c in p.results
                                 for info in c.leaf_info),
        "leaves_skip": sum(c.temporal[info[3]][1] for p in modelled for c in p.results for info in c.leaf_info),
        "leaves_early": sum(c.temporal[info[3]][2] for p in modelled for c in p.results for info in c.leaf_info),
        "leaves_ref1": sum(any(u[0] == 1 for u in info[5]) for p in modelled for c in p.results
                           for info in c.leaf_info),
        "searched_pictures": sum(1 for p in modelled if any(p.ref_use)),
        "memory_beats": len(memory),
        "expected_beats": len(beats),
    }
    if case.get("retune"):
        info["retune"] = " ".join(str(v) for v in case["retune"])

    search = []
    for picture in modelled:
        for ctu in picture.results:
            for r in range(2):
                if ctu.searched[r]:
                    points = " ".join(f"{p[0]} {p[1]}" for p in ctu.predictors[r])
                    alternate = ctu.alternate[r]
                    alternate = f"1 {alternate[0]} {alternate[1]}" if alternate is not None else "0 0 0"
                    search.append(f"{picture.poc} {ctu.index} {r} {ctu.anchor[r][0]} {ctu.anchor[r][1]} "
                                  f"{ctu.coarse[r][0]} {ctu.coarse[r][1]} {alternate} "
                                  f"{len(ctu.predictors[r])} {points}")

    if write:
        write_files(out_dir, memory, beats, final_host, notify, info)
        with open(os.path.join(out_dir, "search.txt"), "w") as handle:
            handle.write("".join(line + "\n" for line in search))
        textured_path = os.path.join(out_dir, "textured.txt")
        if textured_lines:
            with open(textured_path, "w") as handle:
                handle.write("".join(" ".join(str(int(v)) for v in line[:6]) + "\n" for line in textured_lines))
        elif os.path.exists(textured_path):
            os.remove(textured_path)

    print(f"{case['name']}: {info['pictures']} pictures, {info['ctus']} CTUs, "
          f"model {model_seconds:.2f} s, true motion {info['true_motion_share']}")

    if check:
        start = time.time()
        total = 0
        failures = []
        for picture in modelled:
            checked, errors = model.check_picture(picture, case["check_ctus"])
            total += checked
            failures.extend(errors)
        print(f"{case['name']}: brute-force check of {total} partition results, "
              f"{len(failures)} mismatches, {time.time() - start:.1f} s")
        for line in failures[:20]:
            print("  " + line)
        if failures or total == 0 and any(any(p.ref_use) for p in modelled):
            return 1
    return 0


def leaf_count(modelled, size):
    return sum(info[0] == size for p in modelled for c in p.results for info in c.leaf_info)


def write_files(out_dir, memory, beats, final_host, notify, info):
    os.makedirs(out_dir, exist_ok=True)
    write_beats(os.path.join(out_dir, "memory.hex"), memory)
    write_beats(os.path.join(out_dir, "expected.hex"), beats)
    with open(os.path.join(out_dir, "host.txt"), "w") as handle:
        handle.write("\n".join(final_host) + "\n")
    with open(os.path.join(out_dir, "notify.txt"), "w") as handle:
        for ctx_id, poc_value, index in notify:
            handle.write(f"{ctx_id} {poc_value} {index}\n")
    with open(os.path.join(out_dir, "info.txt"), "w") as handle:
        for key, value in info.items():
            handle.write(f"{key}={value}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="case name in dv/tests/cases or a path to a case file")
    parser.add_argument("--out", required=True)
    parser.add_argument("--check", action="store_true", help="run the brute-force search checker")
    parser.add_argument("--model-only", action="store_true", help="run the model and print a summary")
    args = parser.parse_args()
    case, programs = load_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    sys.exit(build(case, programs, args.out, args.check, write=not args.model_only))


if __name__ == "__main__":
    main()
