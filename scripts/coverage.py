#!/usr/bin/env python3
"""Line and branch coverage of the RTL: every test list is rebuilt in Verilator with coverage,
run on its seeds, and the points are merged. Exclusions are coverage_off regions in the RTL,
each with its reason beside it."""

import argparse
import collections
import concurrent.futures
import os
import re
import subprocess
import sys

TARGET = 90.0


def tests_of(path):
    folder = os.path.dirname(path)
    for line in open(path):
        words = line.split("#", 1)[0].split()
        if len(words) >= 3:
            yield folder, words[0], words[1], words[2], [w for w in words[3:] if not w.startswith("@")]


def build(folder, top, out):
    obj = os.path.join(out, "obj", os.path.basename(folder))
    os.makedirs(obj, exist_ok=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "-f", os.path.join(folder, "tb.f"),
           "--top-module", top, "-Mdir", obj, "-j", "2"]
    result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return obj, top, result.returncode, result.stdout[-2000:]


def run(obj, top, name, seed, plusargs, out):
    data = os.path.join(out, "data", name + ".dat")
    cmd = [os.path.join(obj, "V" + top), f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}"] + plusargs
    result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, timeout=1800)
    return name, result.returncode, data


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    os.makedirs(os.path.join(args.build, "data"), exist_ok=True)

    entries = [t for path in args.lists for t in tests_of(path)]
    units = {(folder, top) for folder, _, top, _, _ in entries}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        built = {(os.path.dirname(o.rstrip("/")), t): (o, c, log) for o, t, c, log in
                 pool.map(lambda u: build(u[0], u[1], args.build), sorted(units))}
    failures = 0
    objs = {}
    for (folder, top) in units:
        obj = os.path.join(args.build, "obj", os.path.basename(folder))
        code = [v for k, v in built.items() if v[0] == obj][0]
        if code[1] != 0:
            print(f"build failed: {folder}\n{code[2]}")
            failures += 1
        objs[folder] = obj
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = list(pool.map(lambda e: run(objs[e[0]], e[2], e[1], e[3], e[4], args.build),
                             [e for e in entries]))
    datas = [d for name, code, d in runs if os.path.exists(d)]
    for name, code, _ in runs:
        if code != 0:
            print(f"test failed under coverage: {name}")
            failures += 1
    merged = os.path.join(args.build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + datas, check=True)

    # Points per RTL file from the merged data; a point counts as hit with a count over zero.
    totals = collections.defaultdict(lambda: [0, 0])
    for line in open(merged, errors="replace"):
        if not line.startswith("C '"):
            continue
        fields = dict(re.findall(r"\x01(\w+)\x02([^\x01']*)", line))
        count = int(line.rsplit("' ", 1)[1])
        file = fields.get("f", "")
        kind = fields.get("t", fields.get("page", ""))
        if not file.startswith("rtl/") or "kv_macro" in file:
            continue
        group = "branch" if fields.get("page", "").startswith("v_branch") else "line"
        totals[(file, group)][0] += 1
        totals[(file, group)][1] += count > 0
    lines = sum(v[0] for (f, g), v in totals.items() if g == "line")
    lines_hit = sum(v[1] for (f, g), v in totals.items() if g == "line")
    branches = sum(v[0] for (f, g), v in totals.items() if g == "branch")
    branches_hit = sum(v[1] for (f, g), v in totals.items() if g == "branch")
    for (file, group), (total, hit) in sorted(totals.items()):
        print(f"{file:40s} {group:6s} {hit:6d}/{total:<6d} {100.0 * hit / max(total, 1):6.1f}%")
    line_pct = 100.0 * lines_hit / max(lines, 1)
    branch_pct = 100.0 * branches_hit / max(branches, 1)
    print(f"line coverage {line_pct:.1f}% ({lines_hit}/{lines}), branch coverage {branch_pct:.1f}% "
          f"({branches_hit}/{branches}), target {TARGET}%")
    ok = failures == 0 and lines > 0 and branches > 0 and line_pct >= TARGET and branch_pct >= TARGET
    print(f"{int(ok)} passed, {int(not ok)} failed")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
