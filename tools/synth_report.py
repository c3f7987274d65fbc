#!/usr/bin/env python3
"""Writes report.txt in a synthesis folder from gatesyn's reports and netlist.

It gives the slack of the layout estimate and the path that the log names behind it, the ten
worst setup paths, every endpoint with less than a tenth of the
clock period as slack, the area and flop count of each instance of the top
level, and every register variable of more than 4,096 bits built from flops.
Any input that is missing or has a line it cannot read stops it with exit 1.
"""

import argparse
import collections
import os
import re
import sys

PERIOD_PS = 2778.0
NEAR_SHARE = 0.10
ARRAY_LIMIT = 4096
ENDPOINT_LIMIT = 100000  # -path_count of endpoints.txt in synth.tcl
TOP_LEVEL = "(top level)"


def fail(message):
    sys.exit(f"synth_report: {message}")


def read(folder, name):
    path = os.path.join(folder, name)
    if not os.path.exists(path) or os.path.getsize(path) == 0:
        fail(f"{path} is missing or empty")
    with open(path, errors="replace") as handle:
        return handle.read().splitlines()


def unit_of(name, pin=False):
    """Instance of the top level that holds a cell: kept levels are split by /, others by a dot.
    A pin of a path point follows its cell after the last /."""
    name = name.lstrip("\\")
    if pin and "/" in name:
        name = name.rsplit("/", 1)[0]
    found = re.match(r"([^./]+)[./]", name)
    return found.group(1) if found else TOP_LEVEL


def base_of(name, instances=False):
    """Register variable of a cell or record name: indices and the cell suffix go, and
    generate indices too unless each instance counts apart."""
    name = name.lstrip("\\").split("$", 1)[0]
    if not instances:
        name = re.sub(r"\[[0-9]+\](?=\.)", "[*]", name)
    return re.sub(r"(\[[^\]]*\])+$", "", name)


def summary(lines):
    figures = {}
    for line in lines:
        found = re.match(r"(cells|registers|area|worst slack|total negative slack)\s+(\S+)$", line)
        if found:
            figures[found.group(1)] = found.group(2)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in figures:
            fail(f"summary.txt has no '{key}' line")
    return figures


def cell_areas(lines, top):
    """Area of one cell of each type, from the flat totals of the cell usage report. A design
    without kept modules has no hierarchy section, and its own section holds the totals."""
    areas = {}
    start = next((i for i, line in enumerate(lines) if line.startswith("=== design hierarchy")), None)
    if start is None and not any(line.startswith("=== ") and line.split()[1] != top for line in lines):
        start = next((i for i, line in enumerate(lines) if line.strip() == f"=== {top} ==="), None)
    if start is None:
        fail("cells.txt has no design hierarchy section")
    for line in lines[start + 1:]:
        found = re.match(r"\s+(\d+)\s+([0-9.]+)\s+(\S+)$", line)
        if found and found.group(3) != "cells":
            areas[found.group(3)] = float(found.group(2)) / int(found.group(1))
    if not areas:
        fail("cells.txt lists no cell types")
    return areas


def netlist_units(lines, top, areas):
    units = collections.defaultdict(lambda: {"cells": 0, "area": 0.0, "flops": 0, "latches": 0, "macros": 0})
    in_top = False
    for line in lines:
        if line.startswith("module "):
            in_top = line.split()[1].split("(")[0] == top
            continue
        if not in_top:
            continue
        found = re.match(r"\s+([A-Za-z][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s+\($", line)
        if not found:
            continue
        cell, name = found.groups()
        if cell not in areas:
            fail(f"netlist cell {cell} ({name}) has no area in cells.txt")
        unit = units[unit_of(name)]
        unit["cells"] += 1
        unit["area"] += areas[cell]
        if cell.startswith("DFF"):
            unit["flops"] += 1
        elif cell.startswith(("DHL", "DLL")):
            unit["latches"] += 1
        elif cell.startswith("fake"):
            unit["macros"] += 1
    if not units:
        fail(f"no cells of module {top} in the netlist")
    return units


def paths(lines):
    """Blocks of the full path report: endpoint, startpoint, slack and the cells on the way."""
    found = []
    for line in lines:
        head = re.match(r"Endpoint (\S+), slack (\S+)$", line)
        if head:
            found.append({"end": head.group(1), "slack": float(head.group(2)), "start": "", "cells": []})
            continue
        start = re.match(r"Startpoint (\S+), ", line)
        if start and found:
            found[-1]["start"] = start.group(1)
            continue
        cell = re.match(r"\s+([0-9.]+)\s+[0-9.]+ [v^]\s+(\d+)\s+\S+\s+\S+\s+\S+ -> \S+ \((\S+)\)", line)
        if cell and found:
            found[-1]["cells"].append((cell.group(3), int(cell.group(2)), float(cell.group(1))))
            continue
        # an input port launches the path in place of a register
        port = re.match(r"\s+([0-9.]+)\s+[0-9.]+ [v^]\s+(\d+)\s+\S+\s+\S+\s+\S+ \(port\)", line)
        if port and found:
            found[-1]["cells"].append(("port", int(port.group(2)), float(port.group(1))))
    if not found:
        fail("worst_paths.txt holds no path")
    for path in found:
        if not path["start"] or not path["cells"]:
            fail(f"path to {path['end']} has no startpoint or cells")
    return found


def endpoints(lines):
    found = []
    for line in lines:
        if not line.strip() or line.startswith("#"):
            continue
        entry = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)$", line)
        if not entry:
            fail(f"endpoints.txt: cannot read '{line}'")
        found.append((entry.group(1), float(entry.group(2)), entry.group(3)))
    if not found:
        fail("endpoints.txt lists no endpoint")
    return found


def register_arrays(lines):
    bits = collections.Counter()
    for line in lines:
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) < 6:
            fail(f"registers.tsv: cannot read '{line}'")
        if fields[1] == "kept":
            bits[base_of(fields[0], instances=True)] += 1
    if not bits:
        fail("registers.tsv lists no kept register")
    return bits


def estimate(lines):
    """Slack of the layout estimate (FLOW-040) and the ends of the path behind it (FLOW-046)."""
    slack = None
    ends = None
    for line in lines:
        found = re.search(r"\[FLOW-040\].*the clock of \d+ ps is (met with|missed by) (-?[0-9.]+) ps", line)
        if found:
            slack = float(found.group(2)) * (1 if found.group(1) == "met with" else -1)
        found = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]", line)
        if found:
            ends = (found.group(1), found.group(2))
    if slack is None:
        fail("synth.log has no FLOW-040 line with the slack of the layout estimate")
    return slack, ends


def logic_text(cells):
    """Cells after the launching register, the commonest kinds and the slowest stage."""
    short = [(re.sub(r"_ASAP7.*$", "", cell), fanout, delay) for cell, fanout, delay in cells[1:]]
    if not short:
        return "no cells between the registers"
    kinds = collections.Counter(cell for cell, _, _ in short)
    slowest = max(short, key=lambda stage: stage[2])
    return (f"{len(short)} cells ({', '.join(f'{n} {k}' for k, n in kinds.most_common(4))}); "
            f"slowest {slowest[0]} {slowest[2]:.0f} ps at fan-out {slowest[1]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--top", default="kv_eis")
    args = parser.parse_args()

    figures = summary(read(args.folder, "summary.txt"))
    areas = cell_areas(read(args.folder, "cells.txt"), args.top)
    units = netlist_units(read(args.folder, args.top + ".v"), args.top, areas)
    worst = paths(read(args.folder, "worst_paths.txt"))
    ends = endpoints(read(args.folder, "endpoints.txt"))
    if len(ends) >= ENDPOINT_LIMIT and max(slack for _, slack, _ in ends) < NEAR_SHARE * PERIOD_PS:
        fail("endpoints.txt stops at its limit inside the near-critical range")
    arrays = register_arrays(read(args.folder, "registers.tsv"))
    estimate_slack, estimate_ends = estimate(read(args.folder, "synth.log"))
    near_limit = NEAR_SHARE * PERIOD_PS

    out = [f"Synthesis of {args.top} at the slow corner, clock period {PERIOD_PS:.0f} ps", ""]
    out.append(f"cells {figures['cells']}, registers {figures['registers']}, area {figures['area']} um2, "
               f"worst slack {figures['worst slack']} ps, total negative slack "
               f"{figures.get('total negative slack', '-')} ps")

    # The estimate names the ends of its latest path by pins, the endpoint report by the data pin.
    out += ["", "LAYOUT ESTIMATE", f"  slack {estimate_slack:.0f} ps against the full period"]
    if estimate_ends:
        out.append(f"  latest path from {estimate_ends[0]}")
        out.append(f"                to {estimate_ends[1]}")
        timed = [slack for end, slack, _ in ends if end == estimate_ends[1]]
        out.append(f"  the same endpoint in the path report: "
                   + (f"{timed[0]:.1f} ps" if timed else "not among its endpoints"))
    else:
        out.append("  the log names no path behind this slack")

    # One path for each pair of start and end registers, so that a wide bus shows once.
    pairs = {}
    for path in worst:
        pairs.setdefault((base_of(path["start"]), base_of(path["end"])), path)
    out += ["", "TEN WORST PATHS, ONE FOR EACH PAIR OF REGISTERS"]
    for number, path in enumerate(list(pairs.values())[:10], 1):
        out.append(f"{number:2d}. slack {path['slack']:8.1f} ps  {unit_of(path['end'], pin=True)}")
        out.append(f"    from {path['start']}")
        out.append(f"    to   {path['end']}")
        out.append(f"    {logic_text(path['cells'])}")

    near = [e for e in ends if e[1] < near_limit]
    groups = collections.defaultdict(list)
    for end, slack, start in near:
        groups[(unit_of(end, pin=True), base_of(start), base_of(end))].append(slack)
    out += ["", f"ENDPOINTS UNDER {near_limit:.0f} PS OF SLACK: {len(near)}, by register pair"]
    for (unit, start, end), slacks in sorted(groups.items(), key=lambda item: min(item[1])):
        out.append(f"  {min(slacks):8.1f} ps  {len(slacks):5d} bits  {unit}: {start} -> {end}")
        if (start, end) in pairs:
            out.append(f"                             {logic_text(pairs[(start, end)]['cells'])}")

    out += ["", "AREA AND FLOPS BY INSTANCE",
            f"  {'instance':20s} {'cells':>9s} {'area um2':>11s} {'flops':>8s} {'latches':>8s} {'macros':>7s}"]
    total = {"cells": 0, "area": 0.0, "flops": 0, "latches": 0, "macros": 0}
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["area"]):
        out.append(f"  {name:20s} {unit['cells']:9d} {unit['area']:11.1f} {unit['flops']:8d} "
                   f"{unit['latches']:8d} {unit['macros']:7d}")
        for key in total:
            total[key] += unit[key]
    out.append(f"  {'total':20s} {total['cells']:9d} {total['area']:11.1f} {total['flops']:8d} "
               f"{total['latches']:8d} {total['macros']:7d}")

    big = sorted(((bits, name) for name, bits in arrays.items() if bits > ARRAY_LIMIT), reverse=True)
    out += ["", f"REGISTER VARIABLES OVER {ARRAY_LIMIT} BITS IN FLOPS: {len(big)}"]
    for bits, name in big:
        out.append(f"  {bits:7d} bits  {name}")
    out.append("  largest: " + ", ".join(f"{name} {bits}" for name, bits in arrays.most_common(3)))

    with open(os.path.join(args.folder, "report.txt"), "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out))


if __name__ == "__main__":
    main()
