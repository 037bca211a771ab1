#!/usr/bin/env python3
"""Collect gatesyn runs into one table and fail on any run that did not finish."""

import argparse
import json
import re
import sys
from pathlib import Path

COLUMNS = [
    "run", "top", "size", "cells", "registers", "macros", "area_um2", "wns_ps",
    "netlist_wns_ps", "speed_spare_ps", "relaxed", "depth", "start", "end",
]


class RunError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise RunError(f"{path} is missing")
    return path.read_text()


def field(text, pattern, path):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise RunError(f"{path} has no line matching '{pattern}'")
    return match.group(1)


def netlist_slack(path):
    text = read(path)
    endpoint = re.search(r"^Endpoint (\S+), slack (\S+)$", text, re.MULTILINE)
    if not endpoint:
        raise RunError(f"{path} holds no timed path")
    return float(endpoint.group(2))


def estimate_path(path, top):
    """The latest path of the top in the layout estimate: start, end, slack, logic depth."""
    text = read(path)
    section = re.search(rf"^Module {re.escape(top)}: .*?(?=^Module |\Z)", text, re.MULTILINE | re.DOTALL)
    if not section:
        raise RunError(f"{path} has no section for {top}")
    paths = re.findall(r"^Path from (\S+) to (\S+): starts at .*, slack (-?[\d.]+)\n"
                       r"\s+arrival\s+load\s+slew\s+pins\s+cell\n((?:\s+[-\d.]+\s.*\n?)*)",
                       section.group(0), re.MULTILINE)
    if not paths:
        raise RunError(f"{path} lists no path of {top}")
    start, end, slack, rows = min(paths, key=lambda found: float(found[2]))

    # Logic depth counts the gates behind the launching register or port.
    cells = re.findall(r"^\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+\s+(\S+)", rows, re.MULTILINE)
    if not cells:
        raise RunError(f"{path}: the path from {start} to {end} lists no cells")
    depth = len(cells)
    if "what drives the port" in rows.splitlines()[0] or re.search(r"DFF|DHL|DLL", cells[0]):
        depth -= 1
    return start, end, float(slack), depth


def estimate(log, path):
    line = field(log, r"^Note: \[FLOW-040\] (.*)$", path)
    met = re.search(r"is met with (-?[\d.]+) ps to spare", line)
    if met:
        return float(met.group(1))
    missed = re.search(r"is missed by (-?[\d.]+) ps", line)
    if missed:
        return -float(missed.group(1))
    raise RunError(f"{path}: FLOW-040 not understood: {line}")


def speed_spare(log):
    """What a build for speed would have to spare by FLOW-041; none where the note is absent."""
    loose = re.search(r"^Note: \[FLOW-041\] .*? would have some (\d+) ps to spare", log, re.MULTILINE)
    return loose.group(1) if loose else "none"


def collect(name, top, size, folder):
    folder = Path(folder)
    exit_code = read(folder / "exit_code").strip()
    if exit_code != "0":
        raise RunError(f"gatesyn ended with exit code {exit_code} (see {folder / 'synth.log'})")
    record = json.loads(read(folder / "run.json"))
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        raise RunError(f"{folder / 'run.json'} says {record.get('end')}, exit code {record.get('exit_code')}")

    results_path = folder / "results.txt"
    results = read(results_path)
    wns_text = field(results, r"^worst slack (\S+)$", results_path)
    if wns_text == "none":
        raise RunError(f"{results_path}: no path is timed")
    netlist_wns = netlist_slack(folder / "worst_path.txt")
    if abs(netlist_wns - float(wns_text)) > 0.01:
        raise RunError(f"worst path slack {netlist_wns} differs from worst slack {wns_text}")

    log_path = folder / "synth.log"
    log = read(log_path)
    rounded = estimate(log, log_path)
    start, end, wns, depth = estimate_path(folder / "estimate.txt", top)
    if abs(wns - rounded) > 1.0:
        raise RunError(f"latest path slack {wns} differs from FLOW-040 slack {rounded}")

    cells_path = folder / "cells.txt"
    macros = sum(int(count) for count in re.findall(r"^\s+(\d+)\s+[\d.]+\s+fakeregfile_\S+$",
                                                    read(cells_path), re.MULTILINE))
    return {
        "run": name,
        "top": top,
        "size": size,
        "cells": int(field(results, r"^cells (\d+)$", results_path)),
        "registers": int(field(results, r"^registers (\d+)$", results_path)),
        "macros": macros,
        "area_um2": float(field(results, r"^area ([\d.]+)$", results_path)),
        "wns_ps": wns,
        "netlist_wns_ps": netlist_wns,
        "speed_spare_ps": speed_spare(log),
        "relaxed": "yes" if re.search(r"^Note: \[FLOW-042\]", log, re.MULTILINE) else "no",
        "depth": depth,
        "start": start,
        "end": end,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", action="append", required=True, metavar="NAME:TOP:SIZE:FOLDER")
    parser.add_argument("--table", required=True, help="TSV file to write")
    args = parser.parse_args()

    rows, failures = [], []
    for spec in args.run:
        name, top, size, folder = spec.split(":", 3)
        try:
            rows.append(collect(name, top, size, folder))
        except (RunError, ValueError, json.JSONDecodeError) as error:
            failures.append((name, str(error)))

    table = Path(args.table)
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("w") as out:
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")

    # WNS is the layout estimate; the netlist figure takes ideal clocks and no repair.
    print()
    print(f"{'run':<12} {'size':<16} {'cells':>8} {'regs':>7} {'macros':>6} {'area um2':>10} "
          f"{'WNS ps':>7} {'netlist':>8} {'spare':>5} {'depth':>5}  worst path")
    for row in rows:
        state = "MISSED " if row["wns_ps"] < 0 else ""
        note = " (clock relaxed, FLOW-042)" if row["relaxed"] == "yes" else ""
        print(f"{row['run']:<12} {row['size']:<16} {row['cells']:>8} {row['registers']:>7} "
              f"{row['macros']:>6} {row['area_um2']:>10.1f} {row['wns_ps']:>7.1f} "
              f"{row['netlist_wns_ps']:>8.0f} {row['speed_spare_ps']:>5} {row['depth']:>5}  "
              f"{state}{row['start']} -> {row['end']}{note}")
    for name, reason in failures:
        print(f"{name:<12} FAILED: {reason}")
    print(f"table: {table}")

    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
