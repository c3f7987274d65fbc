#!/usr/bin/env python3
"""Line and branch coverage of the RTL, and the testbench cover points, measured in Verilator.

Each tests.list is built once in Verilator with line and user coverage, and every test of the
list runs on its seed from that one binary. A test counts only when it exits 0 and prints
'NAME: N passed, 0 failed' with N > 0, as in the simulator runs. '@random_init=MODULE' becomes
+verilator+rand+reset+2, which starts the whole model at random values. Only passing tests give
coverage. A test named in --known that fails with only its listed failure is reported and does not
fail the run, judged by the test target's own rule.
Points are merged over all tests and counted once per source location, so a line or branch of a
module is covered when any instance in any testbench reaches it. Figures are given per RTL file,
per list (over the files its testbench builds) and in total.

A source line counts when a line or branch point names it (its start line or its line set) and is
hit when one of those points has a count over zero; with --annotate-min 1, verilator_coverage marks
exactly the other lines with '%'. A branch is a point that Verilator types as a branch, as in
its own summary (arms of if and ?:; arms nested in an else-if chain count as lines).
Exclusions are coverage_off regions in the RTL, each with its reason in a comment beside it.

Builds and runs share --jobs slots. The largest testbench builds with half of them and the
other builds take one each. Jobs start longest first, and the CPU times of the last run, kept
in the build folder, give the lengths of the next one.
"""

import argparse
import collections
import concurrent.futures
import glob
import json
import os
import re
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, "tools"))
from run_tests import read_known, unexplained  # noqa: E402

TARGET = 90.0
RTL = "rtl"
EXCLUDE_OPEN = "verilator coverage_off"
EXCLUDE_CLOSE = "verilator coverage_on"
COVER_KINDS = ("user", "covergroup")

# Most of a build is spent in the C++ compiler, so the generated code is split into many files,
# compiled in parallel at a light optimization level.
SPLIT = "4000"
OPT = ("OPT_FAST = -O1", "OPT_SLOW = -O0", "OPT_GLOBAL = -O1")
HEAVY = 2_000_000  # bytes of a generated file that is compiled at -O0

# Message forms of a Verilator model, as (pattern, kind) for unexplained(). A '$fatal' or an
# '$error' past the error limit stops the model with a '$stop' notice after its message.
MESSAGE_FORMS = [
    (r"%Error: \S+:\d+: Verilog \$stop", "follow"),
    (r"Aborting\.\.\.", "follow"),
    (r"(?:\[\d+\] )?%(?:Error|Fatal)(?:-[\w-]+)?: (?:\S+:\d+: )?(?:Assertion failed in \S+: )?(.*)", "error"),
    (r"(?:\[\d+\] )?%(?:Warning|Info)(?:-[\w-]+)?: .*", "note"),
    (r"-Info: .*", "note"),
]
MODEL_FAILURE = 1


def read_lists(paths):
    tests = []
    for path in paths:
        folder = os.path.dirname(path)
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split("#", 1)[0].split()
                if not words:
                    continue
                if len(words) < 3:
                    sys.exit(f"{path}:{number}: expected NAME TOP SEED [ARG ...]")
                tests.append({"name": words[0], "top": words[1], "seed": words[2], "args": words[3:],
                              "folder": folder, "unit": os.path.basename(os.path.abspath(folder))})
    return tests


def sources(folder):
    """Every source file that a testbench's file lists name."""
    found = []
    pending = [os.path.join(folder, "tb.f")]
    while pending:
        listing = pending.pop()
        if not os.path.exists(listing):
            continue
        for line in open(listing):
            words = line.split()
            if len(words) == 2 and words[0] == "-f":
                pending.append(words[1])
            elif len(words) == 1 and not words[0].startswith(("+", "-")) and os.path.exists(words[0]):
                found.append(os.path.normpath(words[0]))
    return found


def source_size(folder):
    """Bytes of the sources of a testbench, to order the builds."""
    return sum(os.path.getsize(path) for path in sources(folder))


def execute(cmd, log, timeout=None):
    """Runs a command into a log file; returns exit code, wall seconds and CPU seconds.

    The CPU time is that of the command and every process it waited for (the compilers under
    make), read with wait4, so a run on a busy machine still tells what the work costs.
    """
    start = time.time()
    expired = threading.Event()
    with open(log, "ab") as handle:
        process = subprocess.Popen(cmd, stdout=handle, stderr=subprocess.STDOUT)
        timer = threading.Timer(timeout, lambda: (expired.set(), process.kill())) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        if timer:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        with open(log, "a") as handle:
            handle.write(f"\nwall-clock limit of {timeout} s reached\n")
        return -1, time.time() - start, usage.ru_utime + usage.ru_stime
    return process.returncode, time.time() - start, usage.ru_utime + usage.ru_stime


def build(unit, folder, top, out, jobs):
    obj = os.path.join(out, "obj", unit)
    os.makedirs(obj, exist_ok=True)
    binary = os.path.join(obj, "V" + top)
    log = os.path.join(out, "logs", f"build_{unit}.log")
    for old in (binary, log):
        if os.path.exists(old):
            os.remove(old)
    # Lines and branches are counted in the RTL only. The testbench keeps its covergroups and
    # cover properties, and its code builds and runs without counters.
    config = os.path.join(obj, "coverage.vlt")
    with open(config, "w") as handle:
        handle.write("`verilator_config\n")
        for pattern in sorted({os.path.join(os.path.dirname(path), "*") for path in sources(folder)
                               if not path.startswith(RTL + os.sep)}):
            handle.write(f'coverage_off -file "{pattern}"\n')
    verilate = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line",
                "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style", config, "-f",
                os.path.join(folder, "tb.f"), "--top-module", top, "-Mdir", obj, "--output-split", SPLIT]
    code, seconds, cpu = execute(verilate, log)
    if code == 0:
        # A task called from an initial block is inlined into it, so the top-level testbench
        # has one coroutine of tens of thousands of lines. It takes the compiler many minutes
        # above -O0, while it only sequences the test, so such files are compiled as the
        # initialization code is, at -O0 with its precompiled header.
        heavy = [os.path.basename(path)[:-4] + ".o" for path in glob.glob(os.path.join(obj, f"V{top}*.cpp"))
                 if "__Slow" not in path and os.path.getsize(path) > HEAVY]
        with open(os.path.join(obj, "coverage.mk"), "w") as handle:
            handle.write(f"include V{top}.mk\n" + "\n".join(OPT) + "\n")
            for name in sorted(heavy):
                handle.write(f"{name}: OPT_FAST = $(OPT_SLOW)\n{name}: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n"
                             f"{name}: $(VK_PCH_H).slow.gch\n")
        code, more_seconds, more_cpu = execute(["make", "-C", obj, "-f", "coverage.mk", "-j", str(jobs)], log)
        seconds += more_seconds
        cpu += more_cpu
    ok = code == 0 and os.path.exists(binary)
    tail = open(log, errors="replace").read()[-2000:]
    return {"unit": unit, "ok": ok, "binary": binary, "tail": tail, "seconds": seconds, "cpu": cpu}


def run(test, binary, out, timeout, patterns=None):
    data = os.path.join(out, "data", test["unit"], test["name"] + ".dat")
    log = os.path.join(out, "logs", f"{test['unit']}_{test['name']}.log")
    for old in (data, log):
        if os.path.exists(old):
            os.remove(old)
    cmd = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}"]
    for arg in test["args"]:
        if arg.startswith("@random_init="):
            cmd.append("+verilator+rand+reset+2")
        elif arg.startswith("@"):
            return {"test": test, "reason": f"unknown test option {arg}", "known": "", "data": data,
                    "log": log, "seconds": 0.0, "cpu": 0.0}
        else:
            cmd.append(arg)
    code, seconds, cpu = execute(cmd, log, timeout)
    output = open(log, errors="replace").read()
    closing = re.findall(r"^\s*" + re.escape(test["name"]) + r": (\d+) passed, (\d+) failed", output, re.M)
    reason = ""
    if code != 0:
        reason = f"exit code {code}"
    elif not closing:
        reason = "no closing line"
    elif int(closing[-1][1]) or not int(closing[-1][0]):
        reason = f"{closing[-1][0]} passed, {closing[-1][1]} failed"
    elif not os.path.exists(data):
        reason = "no coverage data written"
    known = ""
    if reason and patterns:
        known = unexplained(test["name"], code, output, patterns, MESSAGE_FORMS, MODEL_FAILURE)
        known = f"not only its known failure ({known})" if known else "known"
    return {"test": test, "reason": reason, "known": known, "data": data, "log": log, "seconds": seconds,
            "cpu": cpu}


def schedule(jobs, slots, after):
    """Runs (priority, slots, function) jobs on a number of slots and returns their results.

    after(result) is called as each job ends and returns jobs that may start now. A waiting job
    starts when its slots are free, lowest priority value first, and a job asking for more
    slots than there are takes them all.
    """
    pending = []
    running = {}
    free = slots
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots + 4) as pool:
        pending.extend(jobs)
        while pending or running:
            pending.sort(key=lambda job: job[0])
            started = True
            while started:
                started = False
                for job in pending:
                    width = min(job[1], slots)
                    if width <= free:
                        pending.remove(job)
                        free -= width
                        running[pool.submit(job[2])] = width
                        started = True
                        break
            done, _ = concurrent.futures.wait(list(running), return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                free += running.pop(future)
                result = future.result()
                results.append(result)
                pending.extend(after(result))
    return results


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Points of the merged file, keyed by source location with counts summed over instances."""
    points = collections.defaultdict(lambda: {"count": 0, "lines": set()})
    for number, text in enumerate(open(path, errors="replace"), 1):
        found = re.match(r"C '(.*)' (\d+)\s*$", text)
        if not found:
            if text.strip() and not text.startswith("#"):
                sys.exit(f"{path}:{number}: unreadable coverage line")
            continue
        fields = dict(re.findall(r"\x01([^\x02]*)\x02([^\x01]*)", found.group(1)))
        kind = fields.get("t") or fields.get("page", "").split("/", 1)[0].replace("v_", "")
        file = os.path.normpath(os.path.relpath(fields.get("f", ""))) if fields.get("f") else ""
        cover = kind in COVER_KINDS
        key = (file, kind, int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("o", ""),
               fields.get("bin", "") if cover else "", fields.get("h", "") if cover else "")
        point = points[key]
        point["count"] += int(found.group(2))
        point["lines"] |= {int(fields.get("l", 0))} | line_set(fields.get("S", ""))
    return points


def exclusions():
    """Every coverage_off region of the RTL with the reason written beside or above it."""
    found = []
    for path in sorted(glob.glob(os.path.join(RTL, "**", "*.sv"), recursive=True)):
        text = open(path, errors="replace").read().splitlines()
        opened = 0
        for number, line in enumerate(text, 1):
            if EXCLUDE_CLOSE in line:
                opened = 0
            if EXCLUDE_OPEN not in line:
                continue
            if opened:
                found.append((path, opened, ""))
            opened = number
            beside = re.sub(r"/\*\s*verilator coverage_off\s*\*/", "", line).strip().lstrip("/ ").strip()
            above = text[number - 2].strip() if number > 1 else ""
            reason = beside or (above[2:].strip() if above.startswith("//") else "")
            found.append((path, number, reason))
        if opened:
            found.append((path, opened, ""))
    return found


def covergroup_benches(tests):
    """Test folders whose testbench sources declare a covergroup."""
    folders = set()
    for folder in {t["folder"] for t in tests}:
        for line in open(os.path.join(folder, "tb.f")):
            source = line.strip()
            if source and not source.startswith(("+", "-")) and not source.startswith(RTL + "/") \
                    and os.path.exists(source) and "covergroup" in open(source, errors="replace").read():
                folders.add(folder)
    return folders


def rtl_figures(points):
    """Lines and branches of each RTL file: {file: ({line: hit}, [branches, hit])}."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    for (file, kind, *_), point in points.items():
        if not file.startswith(RTL + os.sep):
            continue
        if kind in ("line", "branch"):
            for number in point["lines"]:
                lines[file][number] = lines[file].get(number, False) or point["count"] > 0
        if kind == "branch":
            branches[file][0] += 1
            branches[file][1] += point["count"] > 0
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def totals(lines, branches, files):
    line_hit = sum(sum(lines[f].values()) for f in files)
    line_all = sum(len(lines[f]) for f in files)
    branch_all = sum(branches[f][0] for f in files)
    branch_hit = sum(branches[f][1] for f in files)
    return line_hit, line_all, branch_hit, branch_all


def merge_points(paths):
    points = collections.defaultdict(lambda: {"count": 0, "lines": set()})
    for path in paths:
        for key, point in read_points(path).items():
            points[key]["count"] += point["count"]
            points[key]["lines"] |= point["lines"]
    return points


def estimate(test, previous):
    """Expected seconds of a test: its CPU time in the last run, or else its watchdog as a rough guide."""
    key = f"{test['unit']}/{test['name']}"
    if key in previous:
        return previous[key]
    for arg in test["args"]:
        found = re.match(r"\+watchdog=(\d+)$", arg)
        if found:
            return int(found.group(1)) / 2000.0
    return 10.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one test in seconds")
    parser.add_argument("--known", default=None,
                        help="tests known to fail, one 'NAME PATTERN' a line, with a regular expression of its failure")
    parser.add_argument("--select", default=None,
                        help="regular expression; run only the tests whose name matches (figures then cover only those)")
    args = parser.parse_args()
    wall_start = time.time()

    known = read_known(args.known) if args.known else {}
    tests = read_lists(args.lists)
    if args.select:
        tests = [test for test in tests if re.fullmatch(args.select, test["name"])]
    if not tests:
        sys.exit("no tests found")
    units = {}
    for test in tests:
        if units.setdefault(test["unit"], (test["folder"], test["top"])) != (test["folder"], test["top"]):
            sys.exit(f"{test['folder']}: one testbench top per test list expected")
        os.makedirs(os.path.join(args.build, "data", test["unit"]), exist_ok=True)
    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    times_path = os.path.join(args.build, "times.json")
    previous = {}
    if os.path.exists(times_path):
        with open(times_path) as handle:
            previous = json.load(handle)
    failures = []

    # BUILD AND RUN
    # The largest testbench builds with half of the slots, or with all of them when it is the
    # only one, and every other build with one. Jobs start longest first, where a build counts
    # with the longest test that waits for it, so the top-level tests start as soon as their
    # binary exists.
    sizes = {unit: source_size(units[unit][0]) for unit in units}
    largest = max(sizes, key=sizes.get)
    jobs = []
    for unit in units:
        width = (args.jobs if len(units) == 1 else max(1, args.jobs // 2)) if unit == largest else 1
        length = previous.get(f"build/{unit}", 60.0) / width + \
            max(estimate(t, previous) for t in tests if t["unit"] == unit)
        jobs.append((-length, width, lambda u=unit, w=width: ("build", build(u, *units[u], args.build, w))))

    def after(result):
        kind, value = result
        if kind != "build":
            return []
        if not value["ok"]:
            return []
        return [(-estimate(t, previous), 1,
                 lambda t=t: ("run", run(t, value["binary"], args.build, args.timeout, known.get(t["name"]))))
                for t in tests if t["unit"] == value["unit"]]

    results = schedule(jobs, max(1, args.jobs), after)
    builds = {value["unit"]: value for kind, value in results if kind == "build"}
    runs = sorted((value for kind, value in results if kind == "run"),
                  key=lambda r: (r["test"]["unit"], r["test"]["name"]))

    for unit in sorted(builds):
        value = builds[unit]
        if value["ok"]:
            print(f"built {unit:12s} {value['seconds']:7.1f} s, {value['cpu']:7.1f} s of CPU")
        else:
            print(f"build failed: {unit} ({value['seconds']:.1f} s)\n{value['tail']}")
            failures.append(f"build {unit}")
    for test in tests:
        if not builds[test["unit"]]["ok"]:
            failures.append(f"test {test['unit']}/{test['name']} (not built)")

    # Only tests that pass give coverage. A known failure is reported and does not fail the run.
    datas = collections.defaultdict(list)
    seconds = dict(previous)
    for unit, value in builds.items():
        if value["ok"]:
            seconds[f"build/{unit}"] = round(value["cpu"], 1)
    for value in runs:
        test, reason, log = value["test"], value["reason"], value["log"]
        seconds[f"{test['unit']}/{test['name']}"] = round(value["cpu"], 1)
        if not reason:
            datas[test["unit"]].append(value["data"])
            note = " (listed as a known failure, now passing)" if test["name"] in known else ""
            print(f"PASS  {test['unit'] + '/' + test['name']:44s} {value['seconds']:7.1f} s {value['cpu']:7.1f} s CPU{note}")
        elif value["known"] == "known":
            print(f"KNOWN {test['unit'] + '/' + test['name']:44s} {value['seconds']:7.1f} s {value['cpu']:7.1f} s CPU  {reason}  {log}")
        else:
            reason = ", ".join(filter(None, [reason, value["known"]]))
            print(f"FAIL  {test['unit'] + '/' + test['name']:44s} {value['seconds']:7.1f} s {value['cpu']:7.1f} s CPU  {reason}  {log}")
            failures.append(f"test {test['unit']}/{test['name']}: {reason}")
    with open(times_path, "w") as handle:
        json.dump(seconds, handle, indent=1, sort_keys=True)
    build_cpu = sum(value["cpu"] for value in builds.values())
    run_cpu = sum(value["cpu"] for value in runs)
    print(f"builds and runs took {time.time() - wall_start:.0f} s of wall time with {args.jobs} jobs, "
          f"{build_cpu:.0f} s of CPU in builds and {run_cpu:.0f} s in runs")
    every = [data for unit in sorted(datas) for data in datas[unit]]
    if not every:
        print("no coverage data")
        print("0 passed, 1 failed")
        sys.exit(1)

    # MERGE AND ANNOTATE
    merged = os.path.join(args.build, "merged.dat")
    annotate = os.path.join(args.build, "annotate")
    subprocess.run(["verilator_coverage", "--write", merged] + every, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate", annotate, merged],
                   check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)
    lines, branches = rtl_figures(points)

    # LINES AND BRANCHES PER RTL FILE
    print(f"\n{'file':44s} {'lines':>15s} {'branches':>15s}")
    measured = sorted(set(lines) | set(branches))
    for file in measured:
        line_hit, line_all, branch_hit, branch_all = totals(lines, branches, [file])
        figures = [percent(line_hit, line_all), percent(branch_hit, branch_all) if branch_all else 100.0]
        mark = "  <" if min(figures) < TARGET else ""
        print(f"{file:44s} {line_hit:5d}/{line_all:<5d}{figures[0]:5.1f}% "
              f"{branch_hit:5d}/{branch_all:<5d}{figures[1]:5.1f}%{mark}")
    unmeasured = [f for f in sorted(glob.glob(os.path.join(RTL, "**", "*.sv"), recursive=True))
                  if os.path.normpath(f) not in measured]
    if unmeasured:
        print("no line or branch points in these lists: " + " ".join(unmeasured))
    # Verilator counts procedural blocks only, so a package or a file of instances and
    # continuous assignments has no point, but any other file without points was never measured.
    for file in unmeasured:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", open(file, errors="replace").read(), flags=re.S)
        if not file.endswith("_pkg.sv") and re.search(r"\b(always\w*|initial)\b", text):
            failures.append(f"{file} has no line or branch point in any list")

    # PER LIST
    # Each list alone, over the RTL files that its testbench builds.
    print(f"\n{'list':44s} {'lines':>15s} {'branches':>15s}")
    for unit in sorted(units):
        if not datas[unit]:
            print(f"{units[unit][0]:44s} no passing test")
            continue
        unit_lines, unit_branches = rtl_figures(merge_points(datas[unit]))
        files = sorted(set(unit_lines) | set(unit_branches))
        line_hit, line_all, branch_hit, branch_all = totals(unit_lines, unit_branches, files)
        print(f"{units[unit][0]:44s} {line_hit:5d}/{line_all:<5d}{percent(line_hit, line_all):5.1f}% "
              f"{branch_hit:5d}/{branch_all:<5d}{percent(branch_hit, branch_all):5.1f}%")

    line_hit, line_all, branch_hit, branch_all = totals(lines, branches, measured)
    line_pct = percent(line_hit, line_all)
    branch_pct = percent(branch_hit, branch_all)
    print(f"\nline coverage {line_pct:.1f}% ({line_hit}/{line_all}), "
          f"branch coverage {branch_pct:.1f}% ({branch_hit}/{branch_all}), target {TARGET}%")
    if not line_all or not branch_all:
        failures.append("no line or branch points in the RTL")
    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f}% under {TARGET}%")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f}% under {TARGET}%")

    # EXCLUSIONS
    for path, number, reason in exclusions():
        print(f"excluded {path}:{number}: {reason or 'NO REASON OR NOT CLOSED'}")
        if not reason:
            failures.append(f"exclusion without a reason or a coverage_on at {path}:{number}")

    # COVER POINTS
    cover = [(key, point) for key, point in points.items() if key[1] in COVER_KINDS]
    if cover:
        missed = sorted({f"{key[6] or key[5]} {key[4]}".strip() for key, point in cover if point["count"] == 0})
        hit = len(cover) - sum(1 for _, point in cover if point["count"] == 0)
        print(f"cover points {hit}/{len(cover)}")
        for name in missed:
            print(f"cover point missed: {name}")
        if missed:
            failures.append(f"{len(missed)} cover points missed")
    benches = covergroup_benches(tests)
    if benches and not cover:
        failures.append("covergroups declared but no cover points found: " + " ".join(sorted(benches)))

    print(f"wall time {time.time() - wall_start:.0f} s")
    for failure in failures:
        print(f"failed: {failure}")
    print(f"{int(not failures)} passed, {int(bool(failures))} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
