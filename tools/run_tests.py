#!/usr/bin/env python3
"""Runs the tests of one or more tests.list files in the simulator (Poppy) and checks their closing lines.

A tests.list line is: NAME TOP SEED [ARG ...]. The file list tb.f sits beside it. An argument
'@random_init=MODULE' starts MODULE's state at random values; other arguments are plusargs.
A test passes only when the simulator exits 0 and the test printed 'NAME: N passed, 0 failed' with N > 0.
A failing test named in --known counts as a known failure only when its log shows nothing but the
failure it is listed for (see unexplained below).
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


# KNOWN FAILURES
# Message forms of Poppy as (pattern, kind). Group 1 of an error is its message, and a follow
# line continues the message before it.
SIMULATOR_FORMS = [
    (r"(?:ERROR|FATAL): (?:\S+:\d+: )?(.*)", "error"),
    (r"\S+:\d+: error: (.*)", "error"),
    (r"poppy: (?!warning: )(.*)", "error"),
    (r"(?:WARNING|INFO): .*", "note"),
    (r"\S+:\d+: (?:warning|note): .*", "note"),
    (r"poppy: warning: .*", "note"),
    (r"\s+Time: \d+\s+Scope: \S+", "follow"),
]
SIMULATOR_FAILURE = 1

# Words that mark a line as a failure report; such a line in no known form is not understood.
ALARM = re.compile(r"\b(error|fatal|fail\w*|assert\w*|abort\w*|segmentation|dumped|exception|traceback|"
                   r"killed|panic|watchdog)\b", re.I)


def read_known(path):
    """{test name: [pattern, ...]} from lines 'NAME PATTERN'; a test may have several lines."""
    if not os.path.exists(path):
        sys.exit(f"no list of known failures at {path}")
    known = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            name, _, pattern = line.strip().partition(" ")
            if not pattern.strip():
                sys.exit(f"{path}:{number}: expected NAME PATTERN")
            try:
                known.setdefault(name, []).append(re.compile(pattern.strip()))
            except re.error as error:
                sys.exit(f"{path}:{number}: {error}")
    return known


def unexplained(name, code, output, patterns, forms=SIMULATOR_FORMS, failure=SIMULATOR_FAILURE):
    """Why a failed run is not the known failure of the test, or '' when it is.

    The run must end with the simulator's failure exit and print one closing line with N > 0
    passed and M > 0 failed. Every error message must match one of the patterns in whole, and
    there must be exactly M of them, not counting the closing '$fatal' after the closing line,
    so that a failure the test did not count (an assertion, say) or did not show is caught.
    A line that reads as a failure report in no known form is not understood, and fails.
    """
    if code != failure:
        return "wall-clock limit" if code == -1 else f"exit code {code}"
    closing = re.compile(r"\s*" + re.escape(name) + r": (\d+) passed, (\d+) failed\s*")
    check = re.compile(re.escape(name) + r": FAIL (.*)")
    own = re.compile(re.escape(name) + r": .*")
    forms = [(re.compile(pattern), kind) for pattern, kind in forms]
    counts = []
    errors = []
    closing_fatal = False
    in_message = False
    for line in output.splitlines():
        line = line.rstrip()
        if not line:
            continue
        found = closing.fullmatch(line)
        if found:
            counts.append((int(found.group(1)), int(found.group(2))))
            continue
        found = check.fullmatch(line)
        if found:
            errors.append(found.group(1))
            in_message = False
            continue
        kind = None
        for form, form_kind in forms:
            found = form.fullmatch(line)
            if found:
                kind = form_kind
                break
        if kind == "error":
            message = found.group(1)
            if counts and message == f"{name} failed" and not closing_fatal:
                closing_fatal = True
            else:
                errors.append(message)
            in_message = True
        elif kind == "follow":
            if not in_message:
                return f"line not understood: {line}"
        elif kind == "note":
            in_message = True
        elif own.fullmatch(line) or not ALARM.search(line):
            in_message = False
        else:
            return f"line not understood: {line}"
    if len(counts) != 1:
        return f"{len(counts)} closing lines"
    passed, failed = counts[0]
    if not passed or not failed:
        return f"{passed} passed, {failed} failed"
    for message in errors:
        if not any(pattern.fullmatch(message) for pattern in patterns):
            return f"not a listed failure: {message}"
    if len(errors) != failed:
        return f"{failed} failed but {len(errors)} error messages"
    return ""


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


def run(test, build, timeout, known):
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
    if verdict == "fail" and test["name"] in known:
        other = unexplained(test["name"], code, output, known[test["name"]])
        if other:
            reason += f", not only its known failure ({other})"
        else:
            verdict = "known"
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
    parser.add_argument("--known", default=None,
                        help="tests known to fail, one 'NAME PATTERN' a line, with a regular expression of its failure")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--select", default=None, help="regular expression; run only the tests whose name matches")
    args = parser.parse_args()

    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    known = read_known(args.known) if args.known else {}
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
        firsts = [pool.submit(run, group[0], args.build, args.timeout, known) for group in by_unit.values()]
        rest = []
        for future in concurrent.futures.as_completed(firsts):
            results.append(future.result())
            progress(results[-1], len(results), len(tests))
            unit = results[-1][0]["unit"]
            rest += [pool.submit(run, test, args.build, args.timeout, known) for test in by_unit[unit][1:]]
        for future in concurrent.futures.as_completed(rest):
            results.append(future.result())
            progress(results[-1], len(results), len(tests))

    passed = failed = known_failed = 0
    for test, verdict, reason, seconds, cpu, log in sorted(results, key=lambda r: r[0]["name"]):
        if verdict == "pass":
            passed += 1
            note = " (listed as a known failure, now passing)" if test["name"] in known else ""
            print(f"PASS  {test['name']:40s} {seconds:7.1f} s {cpu:7.1f} cpu{note}")
        elif verdict == "known":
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
