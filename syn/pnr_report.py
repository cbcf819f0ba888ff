#!/usr/bin/env python3
import re
import sys
from pathlib import Path

TIMING_LINES = {
    "cells": re.compile(r"^standard cells (\d+), area ([0-9.]+) um2$"),
    "macros": re.compile(r"^macros (\d+), area ([0-9.]+) um2$"),
    "WC": re.compile(r"^corner WC worst setup slack (-?[0-9.]+) ps, worst hold slack (-?[0-9.]+) ps$"),
    "BC": re.compile(r"^corner BC worst setup slack (-?[0-9.]+) ps, worst hold slack (-?[0-9.]+) ps$"),
    "setup": re.compile(r"^failing setup endpoints (\d+)$"),
    "hold": re.compile(r"^failing hold endpoints (\d+)$"),
    "nets": re.compile(r"^routed nets (\d+) of (\d+)$"),
}

# macro derates as write_sdc gives them, one line per instance, kind and side
DERATE_LINE = re.compile(r"^set_timing_derate -(cell_delay|cell_check) -(early|late) [0-9.]+ "
                         r"\[get_cells \{?([^{}]+?)\}?\]$")
DERATE_KINDS = 4

# detailed router output, one violation is a type line followed by its
# source, layer and bounding box lines
DRC_LINE = re.compile(r"^(violation type: .*|\s+srcs: .*|\s+(comment: .*|bbox = .*|layer = .*)|\s*)$")


def read_timing(path):
    found = {}
    for line in path.read_text().splitlines():
        for key, pattern in TIMING_LINES.items():
            match = pattern.match(line.strip())
            if match:
                found[key] = match.groups()
    missing = [key for key in TIMING_LINES if key not in found]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)} line")
    return found


def read_drc(path):
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not DRC_LINE.match(line):
            raise ValueError(f"{path}:{number}: unparsed line: {line}")
        if line.startswith("violation type:"):
            count += 1
    return count


def read_derated_macros(path):
    kinds = {}
    for line in path.read_text().splitlines():
        match = DERATE_LINE.match(line.strip())
        if match:
            kind, side, cell = match.groups()
            kinds.setdefault(cell, set()).add((kind, side))
    return sum(1 for found in kinds.values() if len(found) == DERATE_KINDS)


def read_router_log(path):
    counts = re.findall(r"Number of violations = (\d+)\.", path.read_text())
    if not counts:
        raise ValueError(f"{path}: no violation count")
    return int(counts[-1])


def read_commit(path):
    lines = path.read_text().splitlines()
    if not lines or not re.fullmatch(r"[0-9a-f]{7,40}", lines[0]):
        raise ValueError(f"{path}: no commit")
    return lines[0] + ("+local" if len(lines) > 1 else "")


def piece_row(work, piece):
    logs = work / "logs" / "asap7" / piece / "base"
    reports = work / "reports" / "asap7" / piece / "base"
    results = work / "results" / "asap7" / piece / "base"
    for path in (logs / "ctc_timing_route.log", logs / "5_2_route.log", reports / "5_route_drc.rpt",
                 logs / "ctc_commit.txt", results / "5_route.sdc"):
        if not path.is_file():
            raise ValueError(f"{path}: missing")

    timing = read_timing(logs / "ctc_timing_route.log")
    drc = read_drc(reports / "5_route_drc.rpt")
    if read_router_log(logs / "5_2_route.log") != drc:
        raise ValueError(f"{reports / '5_route_drc.rpt'}: count differs from the router log")
    commit = read_commit(logs / "ctc_commit.txt")

    slacks = [float(value) for corner in ("WC", "BC") for value in timing[corner]]
    routed, nets = (int(value) for value in timing["nets"])
    failures = []
    if min(slacks) < 0:
        failures.append("negative slack")
    if int(timing["setup"][0]) or int(timing["hold"][0]):
        failures.append("failing endpoints")
    if routed != nets or nets == 0:
        failures.append("unrouted nets")
    if drc:
        failures.append("DRC")
    if read_derated_macros(results / "5_route.sdc") != int(timing["macros"][0]):
        failures.append("macros not derated")
    row = [piece, timing["cells"][0], timing["cells"][1], timing["macros"][0]]
    row += [f"{value:+.1f}" for value in slacks]
    row += [str(drc), f"{routed}/{nets}", commit, "; ".join(failures) or "pass"]
    return row, not failures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py <work area> <piece>...")
    work = Path(sys.argv[1])
    header = ["piece", "cells", "area", "macros", "WNS WC", "WHS WC", "WNS BC", "WHS BC",
              "DRC", "routed", "commit", "result"]
    rows = [header]
    passed = True
    for piece in sys.argv[2:]:
        try:
            row, ok = piece_row(work, piece)
        except (ValueError, OSError) as error:
            row, ok = [piece] + ["-"] * (len(header) - 2) + [str(error)], False
        rows.append(row)
        passed = passed and ok
    widths = [max(len(row[column]) for row in rows[:]) for column in range(len(header) - 1)]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)) + "  " + row[-1])
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
