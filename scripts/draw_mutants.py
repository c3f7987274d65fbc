#!/usr/bin/env python3
"""Draws one-line RTL faults for the mutant table.

Candidate lines are statements of the unit RTL that one of the fixed operators can change.
shuf draws the lines once, from a fixed random source, half from control logic and half
from the datapath, spread over the units. A later draw only appends rows with new ids.
"""

import argparse
import os
import re
import subprocess
import sys

UNITS = {
    "regs": ("rtl/regs", "regs"),
    "orient": ("rtl/orient", "orient"),
    "mesh": ("rtl/mesh", "mesh"),
    "plan": ("rtl/plan", "planner"),
    "cache": ("rtl/cache", "cache"),
    "exec": ("rtl/exec", "resampler"),
    "sched": ("rtl/sched", "sched"),
    "common": ("rtl/common", "common"),
}

# Fixed operator list, tried in this order; the first that applies to a line is used.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>])>(?![>=])", ">="),
    (r" \+ 1'b1", " + 2'd2"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"~", ""),
    (r"\bif \(!", "if ("),
]

CONTROL_WORDS = re.compile(r"\b(if|case)\b|valid|ready|state|count|busy|pending|done|last|_en\b|stall|full|empty|grant|req")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|function|endfunction|task|input|output|logic|assert|a_|assume|cover|\$)")


def candidates(folder):
    rows = []
    for root, _, files in os.walk(folder):
        for name in sorted(files):
            if not name.endswith(".sv") or name.endswith("_pkg.sv") or name.startswith("kv_macro"):
                continue
            path = os.path.join(root, name)
            with open(path) as handle:
                lines = handle.readlines()
            in_assert = False
            for number, line in enumerate(lines, 1):
                text = line.rstrip("\n")
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if "`endif" in text:
                    in_assert = False
                if in_assert or SKIP.match(text) or "assert property" in text:
                    continue
                code = text.split("//", 1)[0]
                if ";" not in code and not re.search(r"\bif \(", code):
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        new = re.sub(pattern, replacement, code, count=1) + text[len(code):]
                        kind = "control" if CONTROL_WORDS.search(code) else "data"
                        rows.append((path, number, kind, text.strip(), new.strip()))
                        break
    return rows


def shuf(items, count, seed_file):
    text = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + seed_file],
                         input=text, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-file", default="scripts/mutant_seed.bin")
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    taken = {(row[2], row[3]) for row in existing}

    per_unit = max(1, args.count // len(UNITS))
    drawn = []
    for unit, (folder, test_unit) in UNITS.items():
        rows = [r for r in candidates(folder) if (r[0], str(r[1])) not in taken]
        for kind in ("control", "data"):
            pool = [r for r in rows if r[2] == kind]
            want = (per_unit + (1 if kind == "control" else 0)) // 2
            drawn += [(unit, test_unit) + r for r in shuf(pool, want, args.seed_file)]
    # top up from all units, alternating kinds, until the count is reached
    rest = [(u, t) + r for u, (f, t) in UNITS.items() for r in candidates(f)
            if (r[0], str(r[1])) not in taken and (u, t) + r not in drawn]
    for kind in ("control", "data", "control", "data"):
        need = args.count - len(drawn)
        if need <= 0:
            break
        pool = [r for r in rest if r[4] == kind and r not in drawn]
        drawn += shuf(pool, (need + 1) // 2, args.seed_file)
    drawn = drawn[:args.count]

    next_id = 1 + max([int(row[0][1:]) for row in existing] or [0])
    with open(args.table, "a") as handle:
        if not existing:
            handle.write("# id\tunit\tfile\tline\tkind\told\tnew\ttest\n")
        for unit, test_unit, path, number, kind, old, new in drawn:
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test_unit}\n")
            next_id += 1
    print(f"{len(drawn)} rows appended to {args.table}")


if __name__ == "__main__":
    sys.exit(main())
