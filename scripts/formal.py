#!/usr/bin/env python3
"""Runs every task of the SymbiYosys jobs given, several at a time, and passes only if each ends in PASS.

Each task runs as its own sby process with a wall-time limit. A task passes only when sby exits 0,
its log ends in DONE (PASS, rc=0) and its status file says PASS. A time-out, an error, an undecided
proof, a missing log or a task of any mode other than prove or cover fails, so that a bounded check
is never read as a proof.
"""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

MODES = ("prove", "cover")


def sections(path):
    found, name = {}, None
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].rstrip()
            header = re.match(r"\[(\w+)\]$", line.strip())
            if header:
                name = header.group(1)
                found[name] = []
            elif name and line.strip():
                found[name].append(line.strip())
    return found


def tasks(path):
    """Each task of a job with its mode and depth, from the [tasks] and [options] sections."""
    parts = sections(path)
    lines = parts.get("tasks", [])
    names = [line.split()[0] for line in lines]
    tags = {line.split()[0]: set(line.split()[1:]) | {line.split()[0]} for line in lines}
    found = {}
    for name in names or [""]:
        options = {}
        for line in parts.get("options", []):
            guard = re.match(r"^(~?[\w ]+):\s*(.*)$", line)
            if guard:
                wanted, rest = guard.group(1).split(), guard.group(2)
                hit = any(tag.lstrip("~") in tags.get(name, set()) for tag in wanted)
                if hit == wanted[0].startswith("~"):
                    continue
            else:
                rest = line
            words = rest.split()
            if len(words) >= 2:
                options[words[0]] = words[1]
        found[name] = (options.get("mode", "?"), options.get("depth", "20"))
    return found


def run_task(job, task, mode, build, limit):
    """Runs one task and returns its verdict, the reason and the wall time."""
    folder = os.path.dirname(os.path.abspath(job))
    stem = os.path.basename(folder) + "_" + os.path.splitext(os.path.basename(job))[0]
    workdir = os.path.abspath(os.path.join(build, stem + (f"_{task}" if task else "")))
    command = ["sby", "-f", "-d", workdir, os.path.basename(job)] + ([task] if task else [])
    start = time.monotonic()
    if not os.path.exists(job):
        return "FAIL", "no such job", 0.0, workdir
    if mode not in MODES:
        return "FAIL", f"mode {mode} is not a proof or a cover", 0.0, workdir
    # A new session lets a time-out end the solvers that sby started too.
    process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=20)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
        timed_out = True
    wall = time.monotonic() - start
    os.makedirs(build, exist_ok=True)
    with open(workdir + ".log", "w") as handle:
        handle.write(output)
    if timed_out:
        return "FAIL", f"time-out after {limit} s", wall, workdir

    logfile = os.path.join(workdir, "logfile.txt")
    status = os.path.join(workdir, "status")
    if not os.path.exists(logfile):
        return "FAIL", "no log", wall, workdir
    with open(logfile) as handle:
        done = re.findall(r"DONE \((\w+), rc=(\d+)\)", handle.read())
    if not done:
        return "FAIL", "log has no result", wall, workdir
    result, code = done[-1]
    state = open(status).read().split() if os.path.exists(status) else []
    if process.returncode != 0 or result != "PASS" or code != "0" or not state or state[0] != "PASS":
        return "FAIL", f"{result}, rc={code}", wall, workdir
    return "PASS", "", wall, workdir


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", nargs="+")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=360, help="wall-time limit of one task, seconds")
    parser.add_argument("--jobs", dest="parallel", type=int, default=3, help="sby processes at a time")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    work = []
    for job in args.jobs:
        if not os.path.exists(job):
            work.append((job, "", "?", "?"))
            continue
        for task, (mode, depth) in tasks(job).items():
            work.append((job, task, mode, depth))

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        futures = [pool.submit(run_task, job, task, mode, args.build, args.timeout)
                   for job, task, mode, _ in work]
        results = [future.result() for future in futures]
    total = time.monotonic() - start

    failed = 0
    for (job, task, mode, depth), (verdict, reason, wall, workdir) in zip(work, results):
        kind = {"prove": "unbounded proof", "cover": f"cover, depth {depth}"}.get(mode, mode)
        print(f"{verdict}  {job} {task or '-'}  {kind}  {wall:6.1f} s  {reason}".rstrip())
        if verdict != "PASS":
            failed += 1
            if os.path.exists(workdir + ".log"):
                with open(workdir + ".log") as handle:
                    print("\n".join(handle.read().splitlines()[-12:]))
    print(f"{len(work) - failed} passed, {failed} failed, {total:.0f} s wall")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
