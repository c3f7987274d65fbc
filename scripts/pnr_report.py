#!/usr/bin/env python3
"""Summarize the layout of one or more units from the flow's reports and logs.

Each argument is a layout folder (WORK_HOME of one flow run). The run fails on a
missing report, a line it cannot parse, negative slack at any corner, an
unrouted net, a router DRC violation or a failed equivalence check. The
equivalence columns give the result and what the check assumed.
"""
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
DRC_DETAIL = re.compile(r"^\s+(srcs:|congestion information:|bbox\s*=|comment:|type:)")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_signoff(path):
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if len(words) == 3 and words[0] in ("setup", "hold") and words[1] in CORNERS:
            figures[f"{words[0]}_{words[1]}"] = float(words[2])
        elif len(words) == 2 and words[0] in ("nets", "unrouted"):
            figures[words[0]] = int(words[1])
        elif words:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    wanted = [f"{check}_{corner}" for check in ("setup", "hold") for corner in CORNERS]
    wanted += ["nets", "unrouted"]
    missing = [key for key in wanted if key not in figures]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return figures


def count_drc(path):
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path} lacks {key}")
    return metrics[key]


def read_equivalence(folder):
    path = folder / "result.txt"
    if not path.is_file():
        return "not run", "-"
    words = path.read_text().split()
    if len(words) != 2 or words[0] != "exit" or not words[1].isdigit():
        raise ReportError(f"{path}: cannot parse")
    assumed = read_text(folder / "assumptions.txt").strip()
    if not assumed.startswith("registers ") or "golden_x" not in assumed:
        raise ReportError(f"{folder / 'assumptions.txt'}: cannot parse")
    return ("pass" if words[1] == "0" else f"fail ({words[1]})"), assumed.replace(" ", "_")


def summarize(folder, equivalence_root):
    design = folder.name
    reports = folder / "reports" / PLATFORM / design / "base"
    logs = folder / "logs" / PLATFORM / design / "base"

    signoff = read_signoff(reports / "6_signoff.txt")
    drc = count_drc(reports / "5_route_drc.rpt")
    route_path = logs / "5_2_route.json"
    route_drc = metric(read_metrics(route_path), route_path, "detailedroute__route__drc_errors")
    if drc != route_drc:
        raise ReportError(f"{design}: DRC report holds {drc} violations, the router counted {route_drc}")
    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    wall = read_text(folder / "wall_s.txt").strip()
    if not wall.isdigit():
        raise ReportError(f"{folder / 'wall_s.txt'}: cannot parse '{wall}'")

    row = {
        "unit": design,
        "cells": metric(finish, finish_path, "finish__design__instance__count__stdcell"),
        "macros": metric(finish, finish_path, "finish__design__instance__count__macros"),
        "area_um2": metric(finish, finish_path, "finish__design__instance__area"),
        "nets": signoff["nets"],
        "unrouted": signoff["unrouted"],
        "drc": drc,
        "wall_s": int(wall),
    }
    if equivalence_root:
        row["equivalence"], row["eq_assumed"] = read_equivalence(equivalence_root / design)
    else:
        row["equivalence"], row["eq_assumed"] = "not run", "-"
    for check in ("setup", "hold"):
        for corner in CORNERS:
            row[f"{check}_{corner}_ps"] = signoff[f"{check}_{corner}"]
    return row


def goals_missed(row):
    missed = []
    for key, value in row.items():
        if key.endswith("_ps") and value < 0:
            missed.append(f"{key} {value}")
    if row["unrouted"]:
        missed.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        missed.append(f"{row['drc']} DRC violations")
    if row["equivalence"] not in ("pass", "not run"):
        missed.append(f"equivalence {row['equivalence']}")
    return missed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folders", nargs="+", type=Path)
    parser.add_argument("--equivalence", type=Path, help="folder of the equivalence runs, one per unit")
    args = parser.parse_args()

    rows = []
    failed = False
    for folder in args.folders:
        try:
            rows.append(summarize(folder, args.equivalence))
        except ReportError as error:
            print(f"pnr_report: {error}", file=sys.stderr)
            failed = True

    if rows:
        columns = list(rows[0])
        print("\t".join(columns))
        for row in rows:
            print("\t".join(f"{row[c]:.1f}" if isinstance(row[c], float) else str(row[c]) for c in columns))
    for row in rows:
        missed = goals_missed(row)
        if missed:
            print(f"pnr_report: {row['unit']} misses {', '.join(missed)}", file=sys.stderr)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
