#!/usr/bin/env python3
"""Applies each row of the mutant table to a copy of the RTL and runs its tests in the simulator (Poppy).

The test column lists, comma-separated, unit test lists (a folder of dv/unit, every test of its
tests.list) and top-level tests (top:NAME, the test NAME of dv/top/tests.list with its seed and
arguments; never one of dv/known_failures.list). They run in that order, and the row stops at
its first kill.
A mutant is killed when a test reports a failure at run time: a failed check, an assertion or the
cycle watchdog. A build error or a wall-clock time-out is not a kill. Rows whose unit is not
listed in the CI list are skipped unless --all is given, and the report says so.
Each testbench of a mutant is compiled once, into a cache in the mutant's own folder.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

from run_tests import command, read_known, read_lists

TOP_LIST = os.path.join("dv", "top", "tests.list")


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            ident, unit, file, number, kind, old, new, test = line.rstrip("\n").split("\t")
            rows.append(dict(id=ident, unit=unit, file=file, line=int(number), kind=kind, old=old, new=new, test=test))
    return rows


def run_row(row, build, timeout):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        return row, "line gone", ""
    indent = lines[row["line"] - 1][:len(lines[row["line"] - 1]) - len(lines[row["line"] - 1].lstrip())]
    lines[row["line"] - 1] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)

    built = False
    for entry in row["test"].split(","):
        if entry.startswith("top:"):
            tests = [t for t in read_lists([TOP_LIST]) if t["name"] == entry[4:]]
            if not tests:
                return row, "bad test entry", entry
            # A test that fails on the design itself cannot tell a kill.
            if entry[4:] in known_failures():
                return row, "bad test entry", entry + " (known failure)"
            # Top-level tests run exactly as in the test target, their start state included.
            filelist = mutant_filelist(tests[0]["filelist"], work)
            runs = [(tests[0], command(tests[0], work, filelist))]
        else:
            tests = read_lists([os.path.join("dv", "unit", entry, "tests.list")])
            filelist = mutant_filelist(tests[0]["filelist"], work)
            # Unit rows have always run without their random start state; they keep that.
            runs = [(t, command(dict(t, args=[a for a in t["args"] if not a.startswith("@")]), work, filelist))
                    for t in tests]
        for test, cmd in runs:
            name = test["name"]
            try:
                out = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                     timeout=timeout).stdout
            except subprocess.TimeoutExpired:
                continue
            with open(os.path.join(work, name + ".log"), "w") as handle:
                handle.write(out)
            if re.search(r"^\S+:\d+: error:", out, re.M):
                continue
            built = True
            closing = re.findall(re.escape(name) + r": (\d+) passed, (\d+) failed", out)
            if re.search(r"^(ERROR|FATAL):", out, re.M) or (closing and int(closing[-1][1]) > 0):
                return row, "killed", name
    return row, ("survived" if built else "build error"), ""


def run_row_tidy(row, build, timeout):
    """run_row, then delete the mutant's copy and simulator builds, keeping its logs: the disk of a
    CI machine can be short, and some fifty builds add up to gigabytes."""
    result = run_row(row, build, timeout)
    work = os.path.join(build, row["id"])
    for entry in os.listdir(work) if os.path.isdir(work) else []:
        path = os.path.join(work, entry)
        if os.path.isdir(path):
            shutil.rmtree(path, ignore_errors=True)
        elif not entry.endswith(".log"):
            os.remove(path)
    return result


def read_ids(path):
    """The row names of a list with one name a line and '#' comments, empty if it is missing."""
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split("#", 1)[0].strip() for line in handle} - {""}


def known_failures(path=os.path.join("dv", "known_failures.list")):
    return set(read_known(path))


def mutant_filelist(path, work):
    """A copy of a file list, and of the RTL lists it includes, that names the mutant's RTL."""
    mutant_rtl = os.path.join(work, "rtl") + "/"
    lines = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2 and words[0] == "-f" and words[1].startswith("rtl/"):
                lines.append(f"-f {mutant_filelist(words[1], work)}\n")
            else:
                lines.append(re.sub(r"^rtl/", mutant_rtl, line))
    name = os.path.join(work, path.replace("/", "_"))
    with open(name, "w") as handle:
        handle.writelines(lines)
    return name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--ci-units", default="dv/mutants_ci.list")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--all", action="store_true")
    args = parser.parse_args()

    rows = read_table(args.table)
    units = read_ids(args.ci_units)
    chosen = [r for r in rows if args.all or r["unit"] in units]
    os.makedirs(args.build, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run_row_tidy(r, args.build, args.timeout), chosen))

    counts = {}
    for row, verdict, test in results:
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{row['id']}  {row['unit']:7s} {verdict:12s} {test:28s} {row['file']}:{row['line']}")
    skipped = len(rows) - len(chosen)
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived, "
          f"{counts.get('build error', 0)} build errors, {counts.get('line gone', 0)} lines gone, "
          f"{counts.get('bad test entry', 0)} with a bad test entry, "
          f"{skipped} not in this run (unit not yet in CI)")
    waived = read_ids("dv/mutants_waived.list")
    # Rows proved equivalent to the design by scripts/mutant_equiv.py cannot be killed; they
    # are reported and do not fail the run, and they are not waivers.
    equivalent = read_ids("dv/mutants_equivalent.list")
    proved = [r["id"] for r, v, _ in results if v == "survived" and r["id"] in equivalent]
    if proved:
        print(f"survivors proved equivalent: {', '.join(proved)}")
    # Survivors that the known-issues list describes are reported and do not fail the run, as
    # the known test failures do.
    known = read_ids("dv/mutants_known.list")
    listed = [r["id"] for r, v, _ in results if v == "survived" and r["id"] in known]
    if listed:
        print(f"known survivors (doc/known_issues.rst): {', '.join(listed)}")
    # A row that does not build or whose line is gone cannot be checked, so it fails the run.
    bad = [r["id"] for r, v, _ in results
           if v in ("survived", "bad test entry", "build error", "line gone")
           and r["id"] not in waived
           and not (v == "survived" and (r["id"] in known or r["id"] in equivalent))]
    print(f"{counts.get('killed', 0)} passed, {len(bad)} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
