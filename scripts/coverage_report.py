#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

# Figures are taken over the shipped RTL alone.
SHIPPED = re.compile(r"^rtl/(?!macros/)([^/]+)/")
PLAN_FOLDER = "dv/env/"
KINDS = ("line", "branch")
EXCLUSION_RE = re.compile(r"^(?P<path>\S+)\s+\|\s+(?P<kind>\S+)\s+\|\s+(?P<text>.+?)\s+\|\s+(?P<reason>.+)$")


def read_points(path):
    """Points of a coverage file, each a dictionary of its keys and a count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, start=1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise ValueError(f"{path}:{number}: cannot read the line {line[:80]!r}")
            keys = {}
            for field in match.group(1).split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    keys[name] = value
            keys["count"] = int(match.group(2))
            points.append(keys)
    return points


def expand_lines(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines


class Exclusion:
    def __init__(self, number, path, kind, text, reason):
        self.number = number
        self.path = path
        self.kind = kind
        self.text = text
        self.reason = reason
        self.hits = 0
        self.lines = None

    def resolve(self, root):
        """Source lines that the entry names: a text, a range 'A ... B', or '*'.

        The path may be a pattern, such as rtl/*/*.sv."""
        if any(mark in self.path for mark in "*?["):
            paths = sorted(str(path.relative_to(root)) for path in root.glob(self.path))
        else:
            paths = [self.path] if (root / self.path).is_file() else []
        if not paths:
            return f"{self.path} names no file"
        start_text, _, end_text = self.text.partition(" ... ")
        self.lines = {}
        for path in paths:
            text = (root / path).read_text(errors="replace").splitlines()
            if self.text == "*":
                self.lines[path] = set(range(1, len(text) + 1))
                continue
            lines = set()
            index = 0
            while index < len(text):
                if start_text in text[index]:
                    if not end_text:
                        lines.add(index + 1)
                    else:
                        end = index
                        while end < len(text) and end_text not in text[end]:
                            end += 1
                        if end == len(text):
                            return f"no line after line {index + 1} of {path} holds {end_text!r}"
                        lines.update(range(index + 1, end + 2))
                        index = end
                index += 1
            if lines:
                self.lines[path] = lines
        if not self.lines:
            return f"no line of {self.path} holds {start_text!r}"
        return None

    def covers(self, point):
        if int(point["l"]) not in self.lines.get(point["f"], ()):
            return False
        return self.kind in ("any", point["t"], point.get("o", ""))


def read_exclusions(path, root):
    entries, problems = [], []
    if not path.is_file():
        return entries, [f"{path} is missing"]
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = EXCLUSION_RE.match(line.strip())
        if not match:
            problems.append(f"{path.name}:{number}: not 'path | kind | text | reason'")
            continue
        entry = Exclusion(number, **match.groupdict())
        problem = entry.resolve(root)
        if problem:
            problems.append(f"{path.name}:{number}: {problem}")
            continue
        entries.append(entry)
    return entries, problems


def tidy_hierarchy(text, label):
    """A Verilator hierarchy in source terms, without the label at its end."""
    text = text.replace("__DOT__", ".").replace("__BRA__", "[").replace("__KET__", "]")
    return text[:-len(label) - 1] if label and text.endswith("." + label) else text


def add_property(table, point):
    """Add a cover property's count under its source position and module.

    Verilator writes one point for all the instances of a module, and names it
    by a hierarchy that it merges with wildcards, so two properties can carry
    one name and each testbench gives a name of its own. The source line and
    the module, with its parameters, tell them apart."""
    label = point.get("o", "")
    key = (point.get("f", ""), point.get("l", ""), point.get("n", ""), point.get("page", ""), label)
    entry = table.setdefault(key, {"count": 0, "hier": [], "label": label, "file": key[0], "line": key[1],
                                   "variant": key[3].partition("/")[2]})
    entry["count"] += point["count"]
    hier = tidy_hierarchy(point.get("h", ""), label)
    if hier not in entry["hier"]:
        entry["hier"] = sorted(entry["hier"] + [hier])


def describe(entry):
    return f"{entry['label']} in {entry['variant']} ({entry['file']}:{entry['line']}) at {entry['hier'][0]}"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(data_path, root, exclusion_path, minimum, text_path, say, required=()):
    """Print the figures and return True when they meet the minimum."""
    out = []

    def emit(text=""):
        out.append(text)
        say(text)

    ok = True
    try:
        points = read_points(data_path)
    except (OSError, ValueError) as problem:
        emit(f"coverage failed: {problem}")
        return False
    exclusions, problems = read_exclusions(exclusion_path, root)
    for problem in problems:
        emit(f"FAIL   exclusions: {problem}")
        ok = False

    # Code points of every instance add up on their source position.
    code = {}
    plan = {}
    plan_properties = {}
    others = {}
    rtl_by_name = {}
    for point in points:
        page = point.get("page", "")
        path = point.get("f", "")
        if page.startswith(("v_line/", "v_branch/")):
            if not SHIPPED.match(path):
                continue
            point["t"] = "line" if page.startswith("v_line/") else "branch"
            key = (path, point["l"], point.get("n", ""), point["t"], point.get("o", ""))
            if key in code:
                code[key]["count"] += point["count"]
                code[key]["span"] |= expand_lines(point.get("S"), point["l"])
            else:
                code[key] = dict(point, span=expand_lines(point.get("S"), point["l"]))
        elif point.get("bin_type") in ("ignore", "illegal", "default"):
            continue
        elif path.startswith(PLAN_FOLDER) and "bin" in point:
            # a covergroup bin is named by its hierarchy
            name = point.get("h", "")
            plan[name] = plan.get(name, 0) + point["count"]
        elif path.startswith(PLAN_FOLDER):
            add_property(plan_properties, point)
        elif SHIPPED.match(path) and page.startswith("v_user/"):
            add_property(others, point)
            raw = (point.get("h", ""), point.get("o", ""))
            rtl_by_name[raw] = rtl_by_name.get(raw, 0) + point["count"]

    # A cover property is named by the first testbench's instance and its label
    for entry in plan_properties.values():
        name = f"{entry['hier'][0]}.{entry['label']}"
        plan[name] = plan.get(name, 0) + entry["count"]

    if not code:
        emit("coverage failed: the data holds no line or branch point of the shipped RTL")
        return False

    # Exclusions
    excluded = set()
    for key, point in code.items():
        for entry in exclusions:
            if entry.covers(point):
                entry.hits += 1
                excluded.add(key)
                break
    for entry in exclusions:
        if entry.hits == 0:
            emit(f"FAIL   exclusions: line {entry.number} ({entry.path}, {entry.text!r}) matches no point")
            ok = False

    # Lines: a source line is hit when every block point over it is hit.
    # Branches: every arm of an if, case or conditional is one point.
    line_state = defaultdict(dict)
    branch_state = defaultdict(lambda: [0, 0])
    for key, point in code.items():
        if key in excluded:
            continue
        unit = SHIPPED.match(point["f"]).group(1)
        if point["t"] == "line":
            for line in point["span"]:
                where = (point["f"], line)
                line_state[unit][where] = line_state[unit].get(where, True) and point["count"] > 0
        else:
            branch_state[unit][0] += point["count"] > 0
            branch_state[unit][1] += 1

    rows = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(set(line_state) | set(branch_state)):
        lines_hit = sum(line_state[unit].values())
        lines_total = len(line_state[unit])
        branches_hit, branches_total = branch_state[unit]
        rows.append((unit, lines_hit, lines_total, branches_hit, branches_total))
        totals["line"][0] += lines_hit
        totals["line"][1] += lines_total
        totals["branch"][0] += branches_hit
        totals["branch"][1] += branches_total

    emit(f"{'unit':<10} {'lines':>22} {'branches':>22}")
    low_units = []
    for unit, lines_hit, lines_total, branches_hit, branches_total in rows:
        line_figure = percent(lines_hit, lines_total)
        branch_figure = percent(branches_hit, branches_total)
        mark = ""
        if line_figure < minimum or branch_figure < minimum:
            low_units.append(unit)
            mark = "  below"
        emit(f"{unit:<10} {line_figure:6.1f}% {lines_hit:6d}/{lines_total:<6d} "
             f"{branch_figure:6.1f}% {branches_hit:6d}/{branches_total:<6d}{mark}")
    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    emit(f"{'all':<10} {line_figure:6.1f}% {totals['line'][0]:6d}/{totals['line'][1]:<6d} "
         f"{branch_figure:6.1f}% {totals['branch'][0]:6d}/{totals['branch'][1]:<6d}")
    emit(f"excluded: {len(excluded)} points by {len(exclusions)} entries of {exclusion_path.name}")
    if low_units:
        emit(f"units below {minimum:g}%: {', '.join(low_units)}")
    if line_figure < minimum or branch_figure < minimum:
        ok = False

    # Holes, for the annotated listing
    holes = sorted((key for key, point in code.items() if key not in excluded and point["count"] == 0),
                   key=lambda key: (key[0], int(key[1]), key[2]))
    listing = [f"{path}:{line}:{column} {kind} {comment}" for path, line, column, kind, comment in holes]

    # Cover points of the test plan
    zero = sorted(name for name, count in plan.items() if count == 0)
    if not plan:
        emit("FAIL   cover points: the data holds no cover point of the chip environment")
        ok = False
    for name in zero:
        emit(f"FAIL   cover point {name} never hit")
    if zero:
        ok = False

    # RTL cover properties, each by its module and source line. A miss is
    # listed for the test plan's account of it and does not fail the target.
    properties = sorted(others.values(),
                        key=lambda entry: (entry["file"], int(entry["line"] or 0), entry["variant"]))
    missed = [entry for entry in properties if entry["count"] == 0]
    if not others:
        emit("FAIL   RTL cover properties: the data holds none of the shipped RTL")
        ok = False
    else:
        emit(f"RTL cover properties: {len(others) - len(missed)} of {len(others)} hit, {len(missed)} missed")
    for entry in missed:
        emit(f"missed RTL cover property {describe(entry)}")

    # RTL cover properties that the test plan names, hit from the given instances
    for pattern in required:
        hits = sum(count for (instance, label), count in rtl_by_name.items()
                   if fnmatch.fnmatchcase(f"{instance}.{label}", pattern))
        plan[pattern] = hits
        if hits == 0:
            emit(f"FAIL   cover point {pattern} never hit")
            ok = False
            zero.append(pattern)

    verdict = "passed" if ok else "failed"
    emit(f"coverage {verdict}: lines {line_figure:.1f}%, branches {branch_figure:.1f}% "
         f"(least {minimum:g}%), cover points {len(plan) - len(zero)} of {len(plan)} hit")
    if text_path:
        text_path.parent.mkdir(parents=True, exist_ok=True)
        text_path.write_text("\n".join(out) + "\n\nholes\n" + "\n".join(listing) + "\n\ncover points\n" +
                             "\n".join(f"{count:8d} {name}" for name, count in sorted(plan.items())) +
                             "\n\nRTL cover properties\n" +
                             "\n".join(f"{entry['count']:8d} {describe(entry)}" for entry in properties) + "\n")
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--text", help="report file with the holes and the cover point counts")
    parser.add_argument("--require-cover", action="append", default=[],
                        help="pattern of RTL cover properties of which one must be hit")
    args = parser.parse_args()
    root = Path.cwd()
    ok = report(Path(args.data), root, root / args.exclusions, args.min,
                Path(args.text) if args.text else None, lambda text: print(text, flush=True), args.require_cover)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
