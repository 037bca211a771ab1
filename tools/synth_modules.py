#!/usr/bin/env python3
"""Cells, registers and area of each module from gatesyn's report_cell_usage of a run by module."""

import argparse
import re
import sys
from pathlib import Path

REGISTER = re.compile(r"^(DFF|DHL|DLL|SDF)")


class ReportError(Exception):
    pass


def base_name(module):
    """rdg_icrd_input$3 and rdg_icrd_rr__1a2b are variants of rdg_icrd_input and rdg_icrd_rr."""
    return re.split(r"\$|__", module.lstrip("\\"), maxsplit=1)[0]


def parse(text, path):
    modules = {}
    blocks = re.split(r"^=== (.+?) ===$", text, flags=re.MULTILINE)
    for name, body in zip(blocks[1::2], blocks[2::2]):
        if name == "design hierarchy":
            total = re.search(r"^\s+(\d+)\s+([\d.]+) cells$", body, re.MULTILINE)
            if not total:
                raise ReportError(f"{path}: the design hierarchy has no cell total")
            modules[name] = {"cells": int(total.group(1)), "area": float(total.group(2))}
            continue
        own = re.search(r"^\s+(\d+)\s+([\d.]+) cells$", body, re.MULTILINE)
        if not own:
            raise ReportError(f"{path}: module {name} has no cell count")
        cells = {cell: int(count) for count, cell in
                 re.findall(r"^\s+(\d+)\s+[\d.]+\s{3}(\S+)$", body, re.MULTILINE)}
        if sum(cells.values()) != int(own.group(1)):
            raise ReportError(f"{path}: the cells of module {name} do not add up to {own.group(1)}")
        children = {}
        listed = re.search(r"^\s+\d+\s+- submodules\n((?:\s+\d+\s+-\s{3}\S+\n?)*)", body, re.MULTILINE)
        if listed:
            for count, child in re.findall(r"^\s+(\d+)\s+-\s{3}(\S+)$", listed.group(1), re.MULTILINE):
                children[child] = int(count)
        modules[name] = {
            "cells": int(own.group(1)),
            "area": float(own.group(2)),
            "registers": sum(count for cell, count in cells.items() if REGISTER.match(cell)),
            "children": children,
        }
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report")
    parser.add_argument("--top", required=True)
    parser.add_argument("--table", required=True, help="TSV file to write")
    args = parser.parse_args()

    path = Path(args.report)
    try:
        if not path.is_file():
            raise ReportError(f"{path} is missing")
        modules = parse(path.read_text(), path)
        if args.top not in modules or "design hierarchy" not in modules:
            raise ReportError(f"{path} has no module {args.top} or no design hierarchy")

        # Every instance of every variant counts under its base module.
        totals, instances = {}, {}

        def walk(module, copies):
            if module not in modules:
                raise ReportError(f"{path}: submodule {module} has no section")
            entry = modules[module]
            name = base_name(module)
            row = totals.setdefault(name, {"cells": 0, "registers": 0, "area": 0.0})
            row["cells"] += copies * entry["cells"]
            row["registers"] += copies * entry["registers"]
            row["area"] += copies * entry["area"]
            instances[name] = instances.get(name, 0) + copies
            for child, count in entry["children"].items():
                walk(child, copies * count)

        walk(args.top, 1)
        cells = sum(row["cells"] for row in totals.values())
        if cells != modules["design hierarchy"]["cells"]:
            raise ReportError(f"{path}: modules add up to {cells} cells, the design to "
                              f"{modules['design hierarchy']['cells']}")
    except ReportError as error:
        print(f"error: {error}")
        sys.exit(1)

    table = Path(args.table)
    with table.open("w") as out:
        out.write("module\tinstances\tcells\tregisters\tarea_um2\n")
        for name, row in sorted(totals.items(), key=lambda item: -item[1]["cells"]):
            out.write(f"{name}\t{instances[name]}\t{row['cells']}\t{row['registers']}\t{row['area']:.1f}\n")

    print()
    print(f"{'module':<24} {'instances':>9} {'cells':>9} {'registers':>9} {'area um2':>10}")
    for name, row in sorted(totals.items(), key=lambda item: -item[1]["cells"]):
        print(f"{name:<24} {instances[name]:>9} {row['cells']:>9} {row['registers']:>9} {row['area']:>10.1f}")
    print(f"{'total':<24} {'':>9} {cells:>9}")
    print(f"table: {table}")


if __name__ == "__main__":
    main()
