#!/usr/bin/env python3
"""Checks whether a row of the mutant table is equivalent to the design, in Yosys.

The module of the row's file is read twice with read_slang, once as written and once with the
row applied under another name, with the RTL that its unit testbench builds. equiv_make pairs
the signals of the two by name, and equiv_simple and equiv_induct prove the pairs. The row is
equivalent only when equiv_status finds no unproven pair; anything else, a failed read
included, is reported as not proven.
"""

import argparse
import os
import re
import subprocess
import sys

SCRIPT = """read_slang -D SYNTHESIS {files} --top {module} --top {module}_mutant
proc
memory
opt_clean
rename {module} gold
rename {module}_mutant gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq {depth}
equiv_induct -seq {depth}
equiv_status -assert
"""


def read_row(table, ident):
    with open(table) as handle:
        for line in handle:
            words = line.rstrip("\n").split("\t")
            if not line.startswith("#") and words[0] == ident:
                return dict(zip(("id", "unit", "file", "line", "kind", "old", "new", "test"), words))
    sys.exit(f"{ident}: no such row in {table}")


def rtl_files(listing):
    found = []
    with open(listing) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2 and words[0] == "-f":
                found += rtl_files(words[1])
            elif len(words) == 1 and words[0].startswith("rtl/"):
                found.append(words[0])
    return found


def check(row, build, depth):
    work = os.path.join(build, row["id"])
    os.makedirs(work, exist_ok=True)
    with open(row["file"]) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "line gone"
    module = re.search(r"^module\s+(\w+)", "".join(lines), re.M).group(1)
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
    mutant = os.path.join(work, "mutant.sv")
    with open(mutant, "w") as handle:
        handle.write(re.sub(rf"^module\s+{module}\b", f"module {module}_mutant", "".join(lines), count=1, flags=re.M))

    entry = row["test"].split(",")[0]
    if entry.startswith("top:"):
        return "no unit file list"
    files = [os.path.abspath(f) for f in rtl_files(os.path.join("dv", "unit", entry, "tb.f"))]
    script = os.path.join(work, "equiv.ys")
    with open(script, "w") as handle:
        handle.write(SCRIPT.format(files=" ".join(files + [os.path.abspath(mutant)]), module=module, depth=depth))
    result = subprocess.run(["yosys", "-m", "slang", "-s", script], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "equiv.log"), "w") as handle:
        handle.write(result.stdout)
    if result.returncode == 0 and "Equivalence successfully proven!" in result.stdout:
        return "equivalent"
    return "not proven"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rows", nargs="+")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--build", default="build/mutant_equiv")
    parser.add_argument("--depth", type=int, default=2)
    args = parser.parse_args()
    failed = 0
    for ident in args.rows:
        row = read_row(args.table, ident)
        verdict = check(row, args.build, args.depth)
        failed += verdict != "equivalent"
        print(f"{ident}  {verdict:18s} {row['file']}:{row['line']}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
