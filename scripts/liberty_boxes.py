#!/usr/bin/env python3
"""Write port-only modules of the memory macros from their Liberty views."""

import argparse
import re
import sys
from pathlib import Path

TOKEN_RE = re.compile(r'(\w+)\s*\(([^)]*)\)\s*\{|(\w+)\s*:\s*("[^"]*"|[^;{}]*?)\s*;|\}')


def read_groups(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S).replace("\\\n", " ")
    root = {"kind": "root", "name": "", "attrs": {}, "children": []}
    stack = [root]
    for match in TOKEN_RE.finditer(text):
        if match.group(1):
            group = {"kind": match.group(1), "name": match.group(2).strip().strip('"'),
                     "attrs": {}, "children": []}
            stack[-1]["children"].append(group)
            stack.append(group)
        elif match.group(3):
            stack[-1]["attrs"][match.group(3)] = match.group(4).strip().strip('"')
        elif len(stack) > 1:
            stack.pop()
    if len(stack) != 1:
        raise ValueError("unbalanced braces")
    return root


def walk(group):
    yield group
    for child in group["children"]:
        yield from walk(child)


def ports_of(library_text, cell_name):
    root = read_groups(library_text)
    widths = {}
    for group in walk(root):
        if group["kind"] == "type":
            first = int(group["attrs"]["bit_from"])
            last = int(group["attrs"]["bit_to"])
            widths[group["name"]] = (first, last)
    cells = [g for g in walk(root) if g["kind"] == "cell" and g["name"] == cell_name]
    if len(cells) != 1:
        raise ValueError(f"the Liberty file has no single cell {cell_name}")
    ports = []
    for pin in cells[0]["children"]:
        if pin["kind"] not in ("pin", "bus"):
            continue
        direction = pin["attrs"].get("direction")
        if direction not in ("input", "output"):
            raise ValueError(f"pin {pin['name']} of {cell_name} has direction {direction}")
        span = ""
        if pin["kind"] == "bus":
            first, last = widths[pin["attrs"]["bus_type"]]
            span = f"[{first}:{last}] "
        ports.append(f"  {direction} wire {span}{pin['name']}")
    if not ports:
        raise ValueError(f"cell {cell_name} has no pins")
    return ports


def macro_names(file_list):
    names = []
    for word in file_list.read_text().split():
        if word.startswith(("+", "-")) or word.startswith("//") or word.startswith("#"):
            continue
        names.append(Path(word).stem)
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--macros", required=True, help="file list of the macro models")
    parser.add_argument("--lib-dir", required=True, help="folder of the macros' Liberty files")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    file_list = Path(args.macros)
    if not file_list.is_file():
        sys.exit(f"error: macro file list {file_list} is missing")
    names = macro_names(file_list)
    if not names:
        sys.exit(f"error: {file_list} names no macro")

    # Files of the list without a Liberty view are parts of the models, not macros.
    modules = []
    for name in names:
        library = Path(args.lib_dir) / f"{name}.lib"
        if not library.is_file():
            continue
        try:
            ports = ports_of(library.read_text(), name)
        except (ValueError, KeyError) as problem:
            sys.exit(f"error: {library}: {problem}")
        modules.append(f"module {name} (\n" + ",\n".join(ports) + "\n);\nendmodule\n")
    if not modules:
        sys.exit(f"error: no macro of {file_list} has a Liberty view in {args.lib_dir} (is FLOW_HOME set?)")

    output = Path(args.output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("// Port-only views of the macros, read from Liberty\n\n" + "\n".join(modules))
    print(f"{len(modules)} macro stubs written to {output}")


if __name__ == "__main__":
    main()
