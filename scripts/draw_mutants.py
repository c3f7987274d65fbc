#!/usr/bin/env python3
"""Draws one-line RTL faults for the mutant table.

Candidate lines are statements of the unit RTL that one of the fixed operators can change.
shuf draws the lines once, from a fixed random source, half from control logic and half
from the datapath, spread over the units. A later draw only appends rows with new ids.
With --since COMMIT only lines that are added or changed since that commit are candidates, and
--units limits the draw to some of the units.
"""

import argparse
import os
import re
import subprocess
import sys

UNITS = {
    "regs": "rtl/regs",
    "orient": "rtl/orient",
    "mesh": "rtl/mesh",
    "plan": "rtl/plan",
    "cache": "rtl/cache",
    "exec": "rtl/exec",
    "sched": "rtl/sched",
    "common": "rtl/common",
}

# The unit test folder that exercises each file; the first pattern that matches wins.
FILE_TESTS = [
    ("kv_imu_ingress", "imu"), ("kv_smoother", "smoother"), ("rtl/orient/", "orient"),
    ("kv_coord", "coord"), ("kv_cell_const", "coord"), ("rtl/plan/", "planner"),
    ("kv_axi_rd", "axi_rd"), ("rtl/cache/", "cache"),
    ("kv_writer", "writer"), ("kv_wr_", "writer"), ("rtl/exec/", "resampler"),
    ("kv_mul", "mul"), ("kv_recip", "recip"), ("kv_fifo", "common"), ("kv_ram", "common,macros"),
    ("rtl/regs/", "regs"), ("rtl/mesh/", "mesh"), ("rtl/sched/", "sched"),
]


def test_of(path):
    for pattern, folder in FILE_TESTS:
        if pattern in path:
            return folder
    return None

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


def changed_lines(since, folder):
    """Line numbers, per file, that the working tree adds or changes against a commit."""
    out = subprocess.run(["git", "diff", "--no-ext-diff", "--no-color", "-U0", since, "--", folder],
                         capture_output=True, text=True, check=True).stdout
    lines = {}
    path = None
    for text in out.splitlines():
        if text.startswith("+++ "):
            path = None if text == "+++ /dev/null" else text[len("+++ b/"):]
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path is not None:
            start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            lines.setdefault(os.path.normpath(path), set()).update(range(start, start + count))
    return lines


def candidates(folder, since=None):
    changed = changed_lines(since, folder) if since else None
    rows = []
    for root, _, files in os.walk(folder):
        for name in sorted(files):
            path = os.path.join(root, name)
            if not name.endswith(".sv") or name.endswith("_pkg.sv") or test_of(path) is None:
                continue
            if changed is not None and os.path.normpath(path) not in changed:
                continue
            with open(path) as handle:
                lines = handle.readlines()
            in_assert = False
            for number, line in enumerate(lines, 1):
                text = line.rstrip("\n")
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if "`endif" in text:
                    in_assert = False
                # Reset branches are left out: every test kills a fault there at once.
                if in_assert or SKIP.match(text) or "assert property" in text or "i_rst_n" in text:
                    continue
                if changed is not None and number not in changed[os.path.normpath(path)]:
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
    parser.add_argument("--since", default=None, help="draw only from lines added or changed since this commit")
    parser.add_argument("--units", default=",".join(UNITS), help="comma-separated units to draw from")
    args = parser.parse_args()
    units = args.units.split(",")
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        sys.exit(f"unknown units: {', '.join(unknown)}")

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    taken = {(row[2], row[3]) for row in existing}

    # Half control, half datapath; each half spread evenly over the units, the
    # remainder going to different units for the two halves.
    drawn = []
    for half, kind in enumerate(("control", "data")):
        want = args.count // 2 + (args.count % 2 if kind == "control" else 0)
        base, extra = divmod(want, len(units))
        order = units[half * extra:] + units[:half * extra]
        for index, unit in enumerate(order):
            pool = [r for r in candidates(UNITS[unit], args.since) if r[2] == kind and (r[0], str(r[1])) not in taken]
            count = base + (1 if index < extra else 0)
            drawn += [(unit, test_of(r[0])) + r for r in shuf(pool, min(count, len(pool)), args.seed_file)]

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
