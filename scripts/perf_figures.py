#!/usr/bin/env python3
"""Collect the figures of the performance runs and fail a run whose log lacks them."""

import argparse
import fnmatch
import json
import shlex
import sys
from pathlib import Path


def listed_tests(path):
    names = []
    for text in Path(path).read_text().splitlines():
        words = shlex.split(text, comments=True)
        if words:
            names.append(words[0])
    return names


def read_log(path):
    passed = False
    figures = []
    with open(path, errors="replace") as log:
        for line in log:
            text = line.strip()
            if text == "TEST PASSED":
                passed = True
            elif text.startswith("FIGURE "):
                figures.append(text.split(": ", 1)[-1])
    return passed, figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="test list of the performance runs")
    parser.add_argument("--logs", required=True, help="folder of the run logs")
    parser.add_argument("--tests", default="", help="comma-separated names or patterns")
    args = parser.parse_args()

    names = listed_tests(args.list)
    wanted = [pattern.strip() for pattern in args.tests.split(",") if pattern.strip()]
    if wanted:
        names = [name for name in names if any(fnmatch.fnmatchcase(name, pattern) for pattern in wanted)]
    if not names:
        print("FAIL   no performance run was selected")
        return 1

    logs = Path(args.logs)
    try:
        seconds = json.loads((logs / "durations.json").read_text())
    except (OSError, ValueError):
        seconds = {}

    failed = 0
    print()
    print("Figures of the performance runs")
    for name in names:
        log = logs / f"{name}.log"
        if not log.is_file():
            verdict, figures = "no log", []
        else:
            passed, figures = read_log(log)
            # Each run prints its measured figure against its target, so a
            # log without one was cut short or measured nothing.
            if not any("(target" in figure for figure in figures):
                verdict = "log lacks its figures"
            elif not passed:
                verdict = "target missed or run failed"
            else:
                verdict = "met"
        if verdict != "met":
            failed += 1
        took = f"{seconds[name]:.0f} s" if name in seconds else "-"
        print(f"{name:<28} {took:>7}  {verdict}")
        for figure in figures:
            print(f"    {figure}")
    print(f"{len(names) - failed} of {len(names)} runs completed with their targets met")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
