#!/usr/bin/env python3
"""Figures of finished layouts, read from the flow's reports."""

import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")
COLUMNS = ("run", "cells", "macros", "area_um2", "utilization", "setup_WC_ps", "hold_WC_ps",
           "setup_BC_ps", "hold_BC_ps", "unrouted", "drc", "equivalence", "minutes", "peak_GB")


class ReportError(Exception):
    pass


def report_path(run_dir, name):
    matches = glob.glob(os.path.join(run_dir, "reports", "*", "*", "*", name))
    if len(matches) != 1:
        raise ReportError(f"{run_dir}: expected one {name} under reports/, found {len(matches)}")
    return matches[0]


def read_figures(path):
    values = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if words[0] in ("setup_slack", "hold_slack") and len(words) == 3:
                key = f"{words[0]}_{words[1]}"
            elif len(words) == 2:
                key = words[0]
            else:
                raise ReportError(f"{path}:{number}: line not understood: {line.rstrip()}")
            try:
                values[key] = float(words[-1])
            except ValueError:
                raise ReportError(f"{path}:{number}: not a number: {line.rstrip()}") from None
    needed = ["cells", "macros", "cell_area", "macro_area", "core_area", "routed_nets", "unrouted_nets"]
    needed += [f"{kind}_slack_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
    missing = [key for key in needed if key not in values]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    if values["routed_nets"] == 0 or values["core_area"] <= 0:
        raise ReportError(f"{path}: no nets or no core, so the layout is empty")
    return values


def count_drc(path):
    # The router writes one entry per violation, each opened by its type.
    count = 0
    with open(path) as handle:
        for line in handle:
            if re.match(r"\s*violation type:", line):
                count += 1
    return count


def read_time(run_dir):
    # Wall time summed over the flow's steps and the peak memory of the
    # largest step, from the line that the flow's timer adds to each step log
    pattern = re.compile(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    logs = glob.glob(os.path.join(run_dir, "logs", "*", "*", "*", "*.log"))
    seconds = 0.0
    peak = 0
    steps = 0
    for path in logs:
        with open(path) as handle:
            for line in handle:
                match = pattern.search(line)
                if match:
                    steps += 1
                    value = 0.0
                    for part in match.group(1).split(":"):
                        value = value * 60 + float(part)
                    seconds += value
                    peak = max(peak, int(match.group(2)))
    if steps == 0:
        raise ReportError(f"{run_dir}: no step log with its time and memory")
    return round(seconds / 60, 1), round(peak / 1024 / 1024, 2)


def run_figures(name, run_dir):
    exit_path = os.path.join(run_dir, "exit_code")
    if not os.path.isfile(exit_path):
        raise ReportError(f"{run_dir}: no exit_code, so the flow was not run by make")
    with open(exit_path) as handle:
        status = handle.read().strip()
    if status != "0":
        raise ReportError(f"{run_dir}: the flow ended with exit code {status}")
    values = read_figures(report_path(run_dir, "6_figures.rpt"))
    # The route step and the repair after it each write the router's report of
    # the violations of their last routing or check. A repair round that does
    # not gain is undone, so the larger count stands and is never below that
    # of the route that is kept.
    drc = max(count_drc(report_path(run_dir, "5_route_drc.rpt")),
              count_drc(report_path(run_dir, "5_route_repair_drc.rpt")))
    area = values["cell_area"] + values["macro_area"]
    row = {
        "run": name,
        "cells": int(values["cells"]),
        "macros": int(values["macros"]),
        "area_um2": round(area, 1),
        "utilization": f"{100.0 * area / values['core_area']:.1f}%",
        "unrouted": int(values["unrouted_nets"]),
        "drc": drc,
    }
    row["minutes"], row["peak_GB"] = read_time(run_dir)
    for corner in CORNERS:
        row[f"setup_{corner}_ps"] = round(values[f"setup_slack_{corner}"], 1)
        row[f"hold_{corner}_ps"] = round(values[f"hold_slack_{corner}"], 1)
    return row


def equivalence(work_dir):
    path = os.path.join(work_dir, "exit_code")
    if not os.path.isfile(path):
        return "not run"
    with open(path) as handle:
        status = handle.read().strip()
    # The checker passes only with exit code 0; 2 is no answer, not a pass.
    return "proved" if status == "0" else f"FAILED ({status})"


def met(row):
    slacks = [row[f"{kind}_{corner}_ps"] for corner in CORNERS for kind in ("setup", "hold")]
    proved = row.get("equivalence", "proved") == "proved"
    return row["unrouted"] == 0 and row["drc"] == 0 and min(slacks) >= 0 and proved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", action="append", required=True, metavar="NAME:DIR",
                        help="a layout run and its folder")
    parser.add_argument("--equiv", action="append", default=[], metavar="NAME:DIR",
                        help="the equivalence check of a run and its folder")
    parser.add_argument("--table", help="also write the table as tab-separated values")
    args = parser.parse_args()
    checks = dict(spec.partition(":")[::2] for spec in args.equiv)

    rows = []
    status = 0
    for spec in args.run:
        name, _, run_dir = spec.partition(":")
        try:
            row = run_figures(name, run_dir)
            if name in checks:
                row["equivalence"] = equivalence(checks[name])
            rows.append(row)
        except (ReportError, OSError) as error:
            print(f"error: {error}")
            rows.append({"run": name})
            status = 1

    widths = {column: max(len(column), *(len(str(row.get(column, ""))) for row in rows)) for column in COLUMNS}
    print("  ".join(column.ljust(widths[column]) for column in COLUMNS) + "  result")
    for row in rows:
        if len(row) == 1:
            result = "FAILED"
        else:
            result = "met" if met(row) else "MISSED"
            if result == "MISSED":
                status = 1
        print("  ".join(str(row.get(column, "-")).ljust(widths[column]) for column in COLUMNS) + "  " + result)

    if args.table:
        with open(args.table, "w") as handle:
            handle.write("\t".join(COLUMNS) + "\n")
            for row in rows:
                handle.write("\t".join(str(row.get(column, "")) for column in COLUMNS) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
