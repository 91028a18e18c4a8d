#!/usr/bin/env python3
"""usage: syn_lint_check.py WAIVERS LOG COMMAND...

Runs the gatesyn lint COMMAND, keeps its output in LOG, and fails unless it exits 0 and
every warning it prints is waived in WAIVERS. A line that is none of its header, notes and
warnings fails too."""

import re
import subprocess
import sys

HEADER = re.compile(r"^generated-by: gatesyn ")
NOTE = re.compile(r"^Note: \[[A-Z]+-\d+\] ")
WARNING = re.compile(r"^Warning: \[(?P<code>[A-Z]+-\d+)\] "
                     r"(?:(?P<file>[^\s:]+):(?P<line>\d+): )?(?P<text>.*)$")


def read_waivers(path):
    waivers = []
    problems = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 4 or not all(field.strip() for field in fields):
                problems.append(f"{path}:{number}: a waiver needs code, file, message text and reason")
                continue
            code, file, text, reason = (field.strip() for field in fields)
            waivers.append({"code": code, "file": file, "text": text, "reason": reason, "used": False})
    return waivers, problems


def matching_waiver(waivers, warning):
    for waiver in waivers:
        if (waiver["code"] == warning["code"] and waiver["file"] == warning["file"]
                and waiver["text"] in warning["text"]):
            return waiver
    return None


def main():
    if len(sys.argv) < 4:
        print(__doc__.strip())
        return 1
    waiver_path, log_path, command = sys.argv[1], sys.argv[2], sys.argv[3:]

    try:
        waivers, problems = read_waivers(waiver_path)
    except OSError as error:
        print(f"elab: waiver list not read: {error}")
        return 1

    try:
        run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                             check=False)
    except OSError as error:
        print(f"elab: synthesis lint did not start: {error}")
        return 1
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(run.stdout)
    sys.stdout.write(run.stdout)

    header_seen = False
    warnings = 0
    waived = 0
    for line in run.stdout.splitlines():
        if HEADER.match(line):
            header_seen = True
            continue
        if NOTE.match(line):
            continue
        match = WARNING.match(line)
        if not match:
            problems.append(f"unread line: {line}")
            continue
        warnings += 1
        warning = {key: value or "" for key, value in match.groupdict().items()}
        waiver = matching_waiver(waivers, warning)
        if waiver is None:
            problems.append(f"not waived: {line}")
            continue
        waiver["used"] = True
        waived += 1
        print(f"elab: waived {warning['code']} {warning['file']}:{warning['line']}: {waiver['reason']}")

    if run.returncode != 0:
        problems.append(f"synthesis lint exited with {run.returncode}")
    if not header_seen:
        problems.append("no header line, so the output is not that of synthesis lint")
    for waiver in waivers:
        if not waiver["used"]:
            print(f"elab: waiver not used in this build: {waiver['code']} {waiver['file']} '{waiver['text']}'")

    for problem in problems:
        print(f"elab: {problem}")
    print(f"elab: {warnings} warnings, {waived} waived, {warnings - waived} not waived (log {log_path})")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
