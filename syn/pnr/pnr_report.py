#!/usr/bin/env python3
"""Results table of the unit layout runs, from the flow's reports.

Usage: pnr_report.py BUILD_PNR_DIR UNIT...

Exits 1 if a report, a figure or a corner is missing, or if a run has
negative slack, a router DRC violation or an unrouted net.
"""

import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    with path.open() as handle:
        return json.load(handle)


def figure(metrics, key, path):
    if key not in metrics:
        raise Missing(f"{path} has no {key}")
    return metrics[key]


def read_corners(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    lines = path.read_text().split("\n")
    if not lines or lines[0].split() != ["corner", "setup_ws", "hold_ws", "setup_tns", "hold_tns"]:
        raise Missing(f"{path} has no corner table")
    corners = {}
    counts = {}
    for line in lines[1:]:
        words = line.split()
        if not words:
            continue
        if len(words) == 5:
            corners[words[0]] = [float(word) for word in words[1:]]
        elif len(words) == 2:
            counts[words[0]] = int(words[1])
        else:
            raise Missing(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        if corner not in corners:
            raise Missing(f"{path} has no corner {corner}")
    for name in ("signal_nets", "unrouted_nets"):
        if name not in counts:
            raise Missing(f"{path} has no {name}")
    return corners, counts


def read_reset(path):
    """Worst setup and hold slack of the paths from rst_n, both corners."""
    if not path.is_file():
        raise Missing(f"missing report {path}")
    slacks = []
    for line in path.read_text().split("\n"):
        words = line.split()
        if len(words) == 3 and words[1] == "slack" and words[2] in ("(MET)", "(VIOLATED)"):
            slacks.append(float(words[0]))
    # setup WC, setup BC, hold BC, hold WC, in the order corners.tcl writes them
    if len(slacks) != 4:
        raise Missing(f"{path} has {len(slacks)} slack lines, not 4")
    return min(slacks[0:2]), min(slacks[2:4])


def read_time(path):
    if not path.is_file():
        raise Missing(f"missing run time {path}")
    for line in path.read_text().split("\n"):
        if line.startswith("layout time "):
            return float(line.split()[2])
    raise Missing(f"{path} has no layout time")


def unit_row(pnr_dir, unit):
    design = f"jrb_{unit}_pnr"
    flow = pnr_dir / unit / "flow"
    logs = flow / "logs" / "asap7" / design / "base"
    reports = flow / "reports" / "asap7" / design / "base"

    final = read_json(logs / "6_report.json")
    final_path = logs / "6_report.json"
    route = read_json(logs / "5_2_route.json")
    route_path = logs / "5_2_route.json"
    if not (reports / "5_route_drc.rpt").is_file():
        raise Missing(f"missing report {reports / '5_route_drc.rpt'}")
    corners, counts = read_corners(reports / "6_corners.rpt")
    reset_setup, reset_hold = read_reset(reports / "6_reset.rpt")

    row = {
        "unit": unit,
        "cells": figure(final, "finish__design__instance__count__stdcell", final_path),
        "macros": figure(final, "finish__design__instance__count__macros", final_path),
        "area": figure(final, "finish__design__instance__area", final_path),
        "util": figure(final, "finish__design__instance__utilization", final_path),
        "drc": figure(route, "detailedroute__route__drc_errors", route_path),
        "unrouted": counts["unrouted_nets"],
        "time": read_time(flow / "time.txt"),
        "reset_setup": reset_setup,
        "reset_hold": reset_hold,
    }
    for corner in CORNERS:
        setup_ws, hold_ws, setup_tns, hold_tns = corners[corner]
        row[f"setup_{corner}"] = setup_ws
        row[f"hold_{corner}"] = hold_ws
        row[f"tns_{corner}"] = setup_tns + hold_tns
    slacks = [row[f"{kind}_{corner}"] for kind in ("setup", "hold") for corner in CORNERS]
    row["pass"] = min(slacks) >= 0 and row["drc"] == 0 and row["unrouted"] == 0
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    pnr_dir = Path(sys.argv[1])
    header = (
        f"{'unit':10} {'cells':>7} {'macros':>6} {'area um2':>9} {'util':>5} "
        f"{'setup WC':>9} {'setup BC':>9} {'hold WC':>8} {'hold BC':>8} "
        f"{'TNS ps':>7} {'rst setup':>9} {'rst hold':>8} {'DRC':>4} {'unrouted':>8} "
        f"{'time s':>7}  result"
    )
    print(header)
    failed = []
    for unit in sys.argv[2:]:
        try:
            row = unit_row(pnr_dir, unit)
        except (Missing, ValueError, json.JSONDecodeError) as error:
            print(f"{unit:10} no result: {error}")
            failed.append(unit)
            continue
        tns = row["tns_WC"] + row["tns_BC"]
        print(
            f"{unit:10} {row['cells']:>7} {row['macros']:>6} {row['area']:>9.1f} "
            f"{row['util']:>5.2f} {row['setup_WC']:>9.1f} {row['setup_BC']:>9.1f} "
            f"{row['hold_WC']:>8.1f} {row['hold_BC']:>8.1f} {tns:>7.1f} "
            f"{row['reset_setup']:>9.1f} {row['reset_hold']:>8.1f} "
            f"{row['drc']:>4} {row['unrouted']:>8} {row['time']:>7.0f}  "
            f"{'pass' if row['pass'] else 'FAIL'}"
        )
        if not row["pass"]:
            failed.append(unit)
    if failed:
        print(f"failed: {' '.join(failed)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
