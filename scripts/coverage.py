#!/usr/bin/env python3
"""Line and branch coverage of the RTL, and the testbench cover points, measured in Verilator.

Each tests.list is rebuilt in Verilator with line and user coverage and run on its seeds. A test
counts only when it exits 0 and prints 'NAME: N passed, 0 failed' with N > 0, as in the simulator
runs. '@random_init=MODULE' becomes +verilator+rand+reset+2, which starts the whole model at random
values. Only passing tests give coverage; a test named in --known is reported and does not
fail the run, as in the test target. Points are merged over all tests and counted once per
source location, so a line or branch of a module is covered when any instance in any testbench
reaches it. Figures are given per RTL file, per list (over the files its testbench builds) and
in total.

A source line counts when a line or branch point names it (its start line or its line set) and is
hit when one of those points has a count over zero; with --annotate-min 1, verilator_coverage marks
exactly the other lines with '%'. A branch is a point that Verilator types as a branch, as in
its own summary (arms of if and ?:; arms nested in an else-if chain count as lines).
Exclusions are coverage_off regions in the RTL, each with its reason in a comment beside it.
"""

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
RTL = "rtl"
EXCLUDE_OPEN = "verilator coverage_off"
EXCLUDE_CLOSE = "verilator coverage_on"
COVER_KINDS = ("user", "covergroup")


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


def build(unit, folder, top, out):
    obj = os.path.join(out, "obj", unit)
    os.makedirs(obj, exist_ok=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "-f", os.path.join(folder, "tb.f"),
           "--top-module", top, "-Mdir", obj, "-j", "2"]
    result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(out, "logs", f"build_{unit}.log"), "w") as handle:
        handle.write(result.stdout)
    ok = result.returncode == 0 and os.path.exists(os.path.join(obj, "V" + top))
    return unit, ok, os.path.join(obj, "V" + top), result.stdout[-2000:]


def run(test, binary, out, timeout):
    data = os.path.join(out, "data", test["unit"], test["name"] + ".dat")
    if os.path.exists(data):
        os.remove(data)
    cmd = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}"]
    for arg in test["args"]:
        if arg.startswith("@random_init="):
            cmd.append("+verilator+rand+reset+2")
        elif arg.startswith("@"):
            return test, f"unknown test option {arg}", data, ""
        else:
            cmd.append(arg)
    log = os.path.join(out, "logs", f"{test['unit']}_{test['name']}.log")
    try:
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                errors="replace", timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output = error.stdout if isinstance(error.stdout, str) else (error.stdout or b"").decode(errors="replace")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(output)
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
    return test, reason, data, log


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--known", default=None, help="names of tests known to fail, one a line")
    args = parser.parse_args()

    known = set()
    if args.known:
        if not os.path.exists(args.known):
            sys.exit(f"no list of known failures at {args.known}")
        with open(args.known) as handle:
            known = {line.split("#", 1)[0].strip() for line in handle} - {""}
    tests = read_lists(args.lists)
    if not tests:
        sys.exit("no tests found")
    units = {}
    for test in tests:
        if units.setdefault(test["unit"], (test["folder"], test["top"])) != (test["folder"], test["top"]):
            sys.exit(f"{test['folder']}: one testbench top per test list expected")
        os.makedirs(os.path.join(args.build, "data", test["unit"]), exist_ok=True)
    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    failures = []

    # BUILD
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for unit, ok, binary, tail in pool.map(lambda u: build(u, *units[u], args.build), sorted(units)):
            if ok:
                binaries[unit] = binary
            else:
                print(f"build failed: {unit}\n{tail}")
                failures.append(f"build {unit}")

    # RUN
    # Only tests that pass give coverage. A known failure is reported and does not
    # fail the run, as in the simulator's test target.
    for test in tests:
        if test["unit"] not in binaries:
            failures.append(f"test {test['unit']}/{test['name']} (not built)")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = list(pool.map(lambda t: run(t, binaries[t["unit"]], args.build, args.timeout),
                             [t for t in tests if t["unit"] in binaries]))
    datas = collections.defaultdict(list)
    for test, reason, data, log in runs:
        if not reason:
            datas[test["unit"]].append(data)
            note = " (listed as a known failure, now passing)" if test["name"] in known else ""
            print(f"PASS  {test['unit']}/{test['name']}{note}")
        elif test["name"] in known:
            print(f"KNOWN {test['unit']}/{test['name']}  {reason}  {log}")
        else:
            print(f"FAIL  {test['unit']}/{test['name']}  {reason}  {log}")
            failures.append(f"test {test['unit']}/{test['name']}: {reason}")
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

    for failure in failures:
        print(f"failed: {failure}")
    print(f"{int(not failures)} passed, {int(bool(failures))} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
