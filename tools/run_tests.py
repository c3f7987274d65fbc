#!/usr/bin/env python3
"""Runs the tests of one or more tests.list files in the simulator (Poppy) and checks their closing lines.

A tests.list line is: NAME TOP SEED [ARG ...]. The file list tb.f sits beside it. An argument
'@random_init=MODULE' starts MODULE's state at random values; other arguments are plusargs.
A test passes only when the simulator exits 0 and the test printed 'NAME: N passed, 0 failed' with N > 0.
Each simulation runs on one thread: with one job per core, more threads only add load. The CPU
time of each test, read with wait4, is printed beside its wall time.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import threading
import time


def read_lists(paths):
    tests = []
    for path in paths:
        folder = os.path.dirname(path)
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = line.split()
                if len(words) < 3:
                    sys.exit(f"{path}:{number}: expected NAME TOP SEED [ARG ...]")
                tests.append({
                    "name": words[0],
                    "top": words[1],
                    "seed": words[2],
                    "args": words[3:],
                    "filelist": os.path.join(folder, "tb.f"),
                    "unit": os.path.basename(os.path.abspath(folder)),
                })
    return tests


def command(test, build, filelist=None):
    # Poppy keeps nothing, and says nothing, when the parent of its cache folder is missing.
    cache = os.path.join(build, "cache", test["unit"])
    os.makedirs(cache, exist_ok=True)
    cmd = ["poppy", "sim", "-f", filelist or test["filelist"], "--top", test["top"], "--seed", test["seed"],
           "--cache", cache, "--threads", "1", "--build-threads", "1"]
    for arg in test["args"]:
        if arg.startswith("@random_init="):
            cmd += ["--two-state=random:" + test["seed"], "--two-state-module", arg.split("=", 1)[1]]
        else:
            cmd.append(arg)
    return cmd


def watchdog(test):
    for arg in test["args"]:
        found = re.match(r"\+watchdog=(\d+)$", arg)
        if found:
            return int(found.group(1))
    return 0


def run(test, build, timeout):
    log_path = os.path.join(build, "logs", test["name"] + ".log")
    start = time.time()
    expired = threading.Event()
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command(test, build), stdout=handle, stderr=subprocess.STDOUT)
        timer = threading.Timer(timeout, lambda: (expired.set(), process.kill()))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    code = -1 if expired.is_set() else os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if code == -1:
        with open(log_path, "a") as handle:
            handle.write(f"\nwall-clock limit of {timeout} s reached\n")
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    closing = re.findall(r"^\s*" + re.escape(test["name"]) + r": (\d+) passed, (\d+) failed", output, re.M)
    verdict = "pass"
    reason = ""
    if code != 0:
        verdict, reason = "fail", f"exit code {code}"
    elif not closing:
        verdict, reason = "fail", "no closing line"
    else:
        passed, failed = (int(v) for v in closing[-1])
        if failed or not passed:
            verdict, reason = "fail", f"{passed} passed, {failed} failed"
    return test, verdict, reason, time.time() - start, cpu, log_path


def progress(result, done, total):
    """One line on stderr as each test ends, so that a long run shows how far it is."""
    test, verdict, _, seconds, cpu, _ = result
    print(f"[{done}/{total}] {verdict} {test['name']} {seconds:.1f} s {cpu:.1f} cpu", file=sys.stderr, flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--known", default=None, help="names of tests known to fail, one a line")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--select", default=None, help="regular expression; run only the tests whose name matches")
    args = parser.parse_args()

    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    known = set()
    if args.known and os.path.exists(args.known):
        with open(args.known) as handle:
            known = {line.split("#", 1)[0].strip() for line in handle} - {""}
    tests = read_lists(args.lists)
    if args.select:
        tests = [test for test in tests if re.fullmatch(args.select, test["name"])]
    if not tests:
        sys.exit("no tests found")

    # Tests of one file list share a compile cache, so the shortest of each runs alone and
    # fills it. The rest start longest first, by their watchdogs, so that none starts last.
    tests.sort(key=lambda test: -watchdog(test))
    by_unit = {}
    for test in tests:
        by_unit.setdefault(test["unit"], []).append(test)
    for group in by_unit.values():
        group.insert(0, group.pop())
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        firsts = [pool.submit(run, group[0], args.build, args.timeout) for group in by_unit.values()]
        rest = []
        for future in concurrent.futures.as_completed(firsts):
            results.append(future.result())
            progress(results[-1], len(results), len(tests))
            unit = results[-1][0]["unit"]
            rest += [pool.submit(run, test, args.build, args.timeout) for test in by_unit[unit][1:]]
        for future in concurrent.futures.as_completed(rest):
            results.append(future.result())
            progress(results[-1], len(results), len(tests))

    passed = failed = known_failed = 0
    for test, verdict, reason, seconds, cpu, log in sorted(results, key=lambda r: r[0]["name"]):
        if verdict == "pass":
            passed += 1
            note = " (listed as a known failure, now passing)" if test["name"] in known else ""
            print(f"PASS  {test['name']:40s} {seconds:7.1f} s {cpu:7.1f} cpu{note}")
        elif test["name"] in known:
            known_failed += 1
            print(f"KNOWN {test['name']:40s} {seconds:7.1f} s {cpu:7.1f} cpu  {reason}  {log}")
        else:
            failed += 1
            print(f"FAIL  {test['name']:40s} {seconds:7.1f} s {cpu:7.1f} cpu  {reason}  {log}")
    print(f"known failures: {known_failed}")
    print(f"CPU time {sum(r[4] for r in results) / 60:.1f} min")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
