#!/usr/bin/env python3
"""Runs every SymbiYosys job given and passes only if each of its tasks ends in PASS.

A job passes only when sby exits 0 and prints one PASS result for every task of its [tasks]
section (one when it has none). The mode and depth of each task are printed beside its result, so
that a bounded check is never read as a proof.
"""

import argparse
import os
import re
import subprocess
import sys


def sections(path):
    found, name = {}, None
    for line in open(path):
        line = line.split("#", 1)[0].rstrip()
        header = re.match(r"\[(\w+)\]$", line.strip())
        if header:
            name = header.group(1)
            found[name] = []
        elif name and line.strip():
            found[name].append(line.strip())
    return found


def tasks(path):
    """Each task with its mode and depth, from the [tasks] and [options] sections."""
    parts = sections(path)
    names = [line.split()[0] for line in parts.get("tasks", [])]
    tags = {line.split()[0]: set(line.split()[1:]) | {line.split()[0]} for line in parts.get("tasks", [])}
    found = {}
    for name in names or [""]:
        options = {}
        for line in parts.get("options", []):
            guard, _, rest = line.partition(":") if re.match(r"^[\w ]+:", line) else ("", "", line)
            if guard and not (set(guard.split()) & tags.get(name, set())):
                continue
            words = rest.split()
            if len(words) >= 2:
                options[words[0]] = words[1]
        found[name] = (options.get("mode", "?"), options.get("depth", "20"))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", nargs="+")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--jobs", dest="parallel", type=int, default=2, help="sby processes at a time")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    passed = failed = 0
    for job in args.jobs:
        name = os.path.splitext(os.path.basename(job))[0]
        workdir = os.path.abspath(os.path.join(args.build, os.path.basename(os.path.dirname(job)) + "_" + name))
        expected = tasks(job)
        try:
            # Jobs name their files relative to their own folder.
            # Tasks are named, so that those outside the default set run too.
            result = subprocess.run(["sby", "-f", "-j", str(args.parallel), "--prefix", workdir,
                                     os.path.basename(job)] + [task for task in expected if task],
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                    timeout=args.timeout, cwd=os.path.dirname(os.path.abspath(job)))
            output, code = result.stdout, result.returncode
        except subprocess.TimeoutExpired:
            output, code = f"time-out after {args.timeout} s\n", -1
        with open(workdir + ".log", "w") as handle:
            handle.write(output)
        results = {}
        for task in expected:
            marker = re.escape(workdir + (f"_{task}" if task else ""))
            done = re.findall(r"\[" + marker + r"\] DONE \((\w+), rc=", output)
            results[task] = done[-1] if done else "no result"
        ok = code == 0 and all(status == "PASS" for status in results.values())
        for task, (mode, depth) in expected.items():
            bound = "unbounded" if mode == "prove" else f"depth {depth}"
            print(f"{'PASS' if results[task] == 'PASS' and code == 0 else 'FAIL'}  {job} {task or '-'}  "
                  f"{mode}, {bound}  {results[task]}")
        if not ok:
            print("\n".join(output.splitlines()[-15:]))
        passed += bool(ok)
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
