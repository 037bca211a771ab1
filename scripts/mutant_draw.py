#!/usr/bin/env python3
"""Draw RTL lines for mutants with shuf and append their rows to the mutant table."""

import argparse
import hashlib
import re
import shlex
import subprocess
import sys
import tempfile
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import listed_sources  # noqa: E402

HEADER = """\
# Mutants: deliberate one-line faults in the RTL, planted only in copies of the
# repository to measure how well the testbench catches them. Rows are only ever
# added. A row leaves the table only if it does not build or its line is gone.
# The test column names the test that must fail with the fault in place.
id\tunit\tfile\tline\tkind\told\tnew\ttest
"""
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Catching test by unit or by file, where the test list does not give the right one.
# Otherwise a row takes the first unit test whose name holds the module's name,
# else the first whose file list reads the file.
TEST_OF_UNIT = {
    "hdr_rx": "hdr_rx_chiptest",
    "dsc": "dsc_full",
    "ehb": "ehb_full",
    "mcam": "mcam_chiptest",
    "qm": "qm_bank_random",
    "rtl/qm/rdg_qm.sv": "qm_random",
    "oarb": "oarb_random_subport_full",
    "rtl/oarb/rdg_oarb_class.sv": "oarb_class_mixed_full",
    "rtl/oarb/rdg_oarb_sched.sv": "oarb_class_mixed_full",
    "drain": "drain_unit_random_full_1",
    "ecrd": "ecrd_random_full",
    "icrd": "icrd_chiptest_group0",
    "fcx": "fcx_full",
    "csr": "csr_full",
    "rtl/common/rdg_ram_1r1w.sv": "common_ram_40x60",
    "rtl/common/rdg_secded_enc.sv": "common_secded",
    "rtl/common/rdg_secded_dec.sv": "common_secded",
    "rtl/common/rdg_crc.sv": "common_crc",
    "rtl/common/rdg_find_first.sv": "common_arb",
    "rtl/common/rdg_rr_arb.sv": "common_arb",
    "rtl/common/rdg_popcount.sv": "common_arb",
}

SKIP_START = re.compile(
    r"^(?:(?:module|endmodule|package|endpackage|interface|endinterface|function|endfunction|task|endtask|"
    r"input|output|inout|logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|"
    r"typedef|import|export|struct|enum|union|generate|endgenerate|always_ff|always_comb|always_latch|always|"
    r"initial|final|assert|assume|cover|property|endproperty|sequence|endsequence|default\s+disable|"
    r"endcase|case|casez|unique|unique0|priority|for)\b|[`$})]|\.\w+\s*\(\s*\w*\s*\)\s*,?$|"
    r"(?:begin|end)\b(?:\s*else)?(?:\s*begin)?(?:\s*:\s*\w+)?$)")
RESET_TEST = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")
RESET_VALUE = re.compile(r"^\s*[\w.\[\]]+\s*<=\s*('0|'1|\d*'[bdhBDH][0-9a-fA-F_xX]+|\d+|[A-Z][A-Z0-9_]*)\s*;")
CONTROL = re.compile(
    r"\b(if|case|while)\b|\?|==|!=|&&|\|\||"
    r"\b(\w+_)?(valid|ready|enable|en|req|grant|state|full|empty|stall|busy|hit|select|commit|pending|flush|drain)"
    r"(_\w+)?\s*(\[[^\]]*\]\s*)*<?=(?!=)")
GENERATE_BLOCK = re.compile(r"\bbegin\s*:\s*g_\w+")


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def depth_change(code):
    return code.count("(") - code.count(")")


def elaboration_condition(code):
    # Generate conditions test parameters only, and those start with a capital.
    match = re.search(r"\bif\s*\((.*)\)", code)
    if not match:
        return False
    names = re.findall(r"(?<!')\b[A-Za-z_]\w*", match.group(1))
    return bool(names) and all(name[0].isupper() for name in names)


def candidate_lines(path):
    in_block = False
    open_call = 0
    checker_depth = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw

        # Checker logic under `ifndef SYNTHESIS is never shipped, so a fault there could
        # only weaken an assertion.
        directive = code_part(raw).strip()
        if checker_depth:
            if re.match(r"^`(ifdef|ifndef)\b", directive):
                checker_depth += 1
            elif re.match(r"^`endif\b", directive) or (checker_depth == 1 and re.match(r"^`else\b", directive)):
                checker_depth -= 1
            continue
        if re.match(r"^`ifndef\s+SYNTHESIS\b", directive):
            checker_depth = 1
            continue
        if in_block:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_block = False
        if "/*" in text:
            before, _, after = text.partition("/*")
            if "*/" not in after:
                in_block = True
            text = before
        code = code_part(text).strip()
        if open_call > 0:
            open_call += depth_change(code)
            continue
        if not code or "\t" in raw:
            continue
        if SKIP_START.match(code):
            if re.match(r"^(`|assert|assume|cover|property|sequence)", code):
                open_call = max(0, depth_change(code))
            continue
        if elaboration_condition(code) or RESET_TEST.search(code) or GENERATE_BLOCK.search(code):
            continue
        yield number, raw


# Operators
# Each takes the code of a line and yields every changed version of it.

def swaps(pattern, table):
    def operator(code):
        for match in re.finditer(pattern, code):
            yield code[:match.start()] + table[match.group(0)] + code[match.end():]
    return operator


def invert_condition(code):
    match = re.search(r"\bif\s*\((.*)\)(\s*begin)?\s*$", code)
    if match:
        yield code[:match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1):]


def drop_inversion(code):
    for match in re.finditer(r"~|!(?!=)", code):
        yield code[:match.start()] + code[match.end():]


def hold_instead_of_constant(code):
    match = re.match(r"^(\s*)([\w.\[\]]+)\s*<=\s*('0|'1|\d*'[bdhBDH][0-9a-fA-F_xX]+|\d+|[A-Z][A-Z0-9_]*)\s*;\s*$", code)
    if match:
        yield f"{match.group(1)}{match.group(2)} <= {match.group(2)};"


OPERATORS = [
    ("eq_ne", swaps(r"==|!=", {"==": "!=", "!=": "=="})),
    ("lt_le", swaps(r"(?<![<>=!\-])(?:<(?![<=])|>(?![>=])|>=)", {"<": "<=", ">": ">=", ">=": ">"})),
    ("and_or", swaps(r"&&|\|\||(?<![&|])[&|](?![&|=-])", {"&&": "||", "||": "&&", "&": "|", "|": "&"})),
    ("plus_minus", swaps(r"(?<![+\-\[:])[+\-](?![+\-:=>])(?!\s*1\s*(?:[:\]]|[+-]:))", {"+": "-", "-": "+"})),
    ("drop_inversion", drop_inversion),
    ("constant_swap", swaps(r"1'b0|1'b1|'0|'1", {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"})),
    ("invert_condition", invert_condition),
    ("drop_reset_value", hold_instead_of_constant),
]


def mutations(raw):
    code = code_part(raw)
    comment = raw[len(code):]
    found = []
    for name, operator in OPERATORS:
        for changed in operator(code):
            if changed != code:
                found.append((name, changed + comment))
    return found


def pick(choices, key):
    digest = hashlib.sha256(key.encode()).digest()
    return choices[int.from_bytes(digest[:8], "big") % len(choices)]


def random_source(seed, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(prefix="mutant-draw-", delete=False)
    counter = 0
    while handle.tell() < size:
        handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
        counter += 1
    handle.close()
    return handle.name


def shuffle(rows, count, source):
    if count <= 0 or not rows:
        return []
    text = "".join(row + "\n" for row in rows)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"error: {path}: row has {len(fields)} fields, not {len(COLUMNS)}: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def added_lines(root, revision, relative):
    """Line numbers of the file that are new since the revision, from git's zero-context diff."""
    result = subprocess.run(["git", "-C", str(root), "diff", "-U0", revision, "--", relative],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"error: git diff against {revision} failed: {result.stderr.strip()}")
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def catching_test(unit, relative, test_list, root):
    for key in (relative, unit):
        if key in TEST_OF_UNIT:
            return TEST_OF_UNIT[key]
    stem = Path(relative).stem.removeprefix("rdg_")
    candidates = []
    for line in test_list.read_text().splitlines():
        words = shlex.split(line, comments=True)
        if len(words) < 2:
            continue
        sources = {path.resolve() for path in listed_sources(root, words[1])}
        if (root / relative).resolve() in sources:
            candidates.append((not words[1].startswith(f"dv/unit/{unit}/"), stem not in words[0],
                               len(candidates), words[0]))
    return min(candidates)[3] if candidates else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="comma-separated units under rtl/")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--seed", default="roding-cicq")
    parser.add_argument("--root", default=".")
    parser.add_argument("--since", help="draw only lines added since this git revision")
    parser.add_argument("--test", help="catching test of every row, for a feature with tests of its own")
    args = parser.parse_args()

    root = Path(args.root)
    table = root / args.table
    test_list = root / args.tests
    rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}
    if args.test and not any(line.split()[:1] == [args.test]
                             for line in test_list.read_text().splitlines()):
        sys.exit(f"error: {args.test} is not in {args.tests}")

    # Candidates
    pools = {"control": [], "data": [], "reset": []}
    tests = {}
    for unit in sorted({u.strip() for u in args.units.split(",") if u.strip()}):
        folder = root / "rtl" / unit
        if unit == "macros" or not folder.is_dir():
            sys.exit(f"error: rtl/{unit} is not a unit folder")
        if not test_list.is_file():
            sys.exit(f"error: {args.tests} is missing")
        for path in sorted(folder.rglob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            relative = path.relative_to(root).as_posix()
            fresh = added_lines(root, args.since, relative) if args.since else None
            for number, raw in candidate_lines(path):
                if (relative, raw.strip()) in taken or not mutations(raw):
                    continue
                if fresh is not None and number not in fresh:
                    continue
                if RESET_VALUE.match(code_part(raw)):
                    kind = "reset"
                elif CONTROL.search(code_part(raw)):
                    kind = "control"
                else:
                    kind = "data"
                pools[kind].append(f"{relative}\t{number}\t{unit}")

    # Half of the draw in control logic
    # Reset values fill a large share of the lines, so they get one row in six.
    wanted = {"control": (args.count + 1) // 2, "reset": args.count // 6}
    wanted["data"] = args.count - wanted["control"] - wanted["reset"]
    counts = {kind: min(wanted[kind], len(pools[kind])) for kind in pools}
    for kind in ("data", "control", "reset"):
        spare = min(args.count - sum(counts.values()), len(pools[kind]) - counts[kind])
        counts[kind] += max(0, spare)
    if sum(counts.values()) < args.count:
        sys.exit(f"error: only {sum(counts.values())} lines can be drawn, not {args.count}")

    source = random_source(f"{args.seed}:{len(rows)}")
    try:
        drawn = []
        for kind in ("control", "data", "reset"):
            drawn += [(kind, row) for row in shuffle(pools[kind], counts[kind], source)]
    finally:
        Path(source).unlink()

    # Rows
    # Ids of rows that left the table are not given again, so every id names one fault.
    used = [int(number) for number in re.findall(r"\bm(\d{3,})\b", table.read_text())] if table.exists() else []
    next_id = 1 + max(used + [int(row["id"][1:]) for row in rows] + [0])
    added = []
    for kind, entry in drawn:
        relative, number, unit = entry.split("\t")
        raw = (root / relative).read_text().splitlines()[int(number) - 1]
        if relative not in tests:
            tests[relative] = args.test or catching_test(unit, relative, test_list, root)
            if not tests[relative]:
                sys.exit(f"error: no test reads {relative}; add one to TEST_OF_UNIT")
        operator, changed = pick(mutations(raw), f"{args.seed}:{relative}:{raw.strip()}")
        added.append("\t".join([f"m{next_id:03d}", unit, relative, number, kind,
                                raw.strip(), changed.strip(), tests[relative]]))
        next_id += 1

    with open(table, "a") as handle:
        if not rows and (not table.exists() or table.stat().st_size == 0):
            handle.write(HEADER)
        since = f", lines added since {args.since}" if args.since else ""
        handle.write(f"# draw: units {args.units}, {len(added)} rows, seed {args.seed}:{len(rows)}{since}\n")
        for row in added:
            handle.write(row + "\n")
    for row in added:
        print(row)
    print(f"{len(added)} rows added to {args.table}")


if __name__ == "__main__":
    main()
