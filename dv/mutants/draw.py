#!/usr/bin/env python3
"""Mutant draw."""

import argparse
import fnmatch
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
HEADER = "id\tfile\tline\toperator\told\tnew\ttest\tnote\n"

SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|"
    r"function|endfunction|generate|endgenerate|`|end\b|begin\b|else\s*$|endcase|default\s*:\s*;)")
CONTROL = re.compile(r"\b(if|case|casez)\b|state|valid|ready|==|!=|>=|\s<\s|\s>\s")
ASSIGNMENT = re.compile(r"\bassign\b|<=|[^=!<>]=[^=]")


def plain(text):
    return text.split("//")[0].rstrip()


# Fixed operator list: name and a function giving (old, new) or None
def swap(old, new):
    return lambda line: (old, new) if old in line else None


def remove_invert(line):
    match = re.search(r"~\s*(\w+)", line)
    return (match.group(0), match.group(1)) if match else None


def negate_condition(line):
    match = re.search(r"\bif\s*\((.*)\)", line)
    if not match or match.group(1).strip() == "rst":
        return None
    return match.group(0), f"if (!({match.group(1)}))"


def shift_index(line):
    match = re.search(r"\[(\d+)\]", line)
    if not match:
        return None
    return match.group(0), f"[{int(match.group(1)) + 1}]"


OPERATORS = [
    ("eq-to-ne", swap("==", "!=")),
    ("ne-to-eq", swap("!=", "==")),
    ("and-to-or", swap(" & ", " | ")),
    ("or-to-and", swap(" | ", " & ")),
    ("land-to-lor", swap(" && ", " || ")),
    ("lor-to-land", swap(" || ", " && ")),
    ("plus-to-minus", swap(" + ", " - ")),
    ("minus-to-plus", swap(" - ", " + ")),
    ("lt-to-le", swap(" < ", " <= ")),
    ("gt-to-ge", swap(" > ", " >= ")),
    ("ge-to-gt", swap(" >= ", " > ")),
    ("invert-removed", remove_invert),
    ("zero-to-one", swap("1'b0", "1'b1")),
    ("one-to-zero", swap("1'b1", "1'b0")),
    ("condition-negated", negate_condition),
    ("index-shifted", shift_index),
]


def group_of(relative, groups):
    """Index of the first group whose patterns match the file, or None."""
    for index, patterns in enumerate(groups):
        if any(fnmatch.fnmatch(str(relative), pattern) for pattern in patterns):
            return index
    return None


def candidates(groups):
    """Every RTL line that can carry a fault, split into control and datapath."""
    control, datapath = [], []
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        relative = path.relative_to(ROOT)
        if groups and group_of(relative, groups) is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = plain(text)
            if not code.strip() or code.strip().startswith("//") or SKIP_LINE.match(code):
                continue
            entry = f"{relative}:{number}"
            if CONTROL.search(code):
                control.append(entry)
            elif ASSIGNMENT.search(code):
                datapath.append(entry)
    return control, datapath


def shuffled(entries, seed):
    """Shuffle with shuf, fed a random source made from the seed."""
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as listing:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        listing.write("\n".join(entries) + "\n")
        listing.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}", listing.name],
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def pick_operator(code, rng):
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, operator in order:
        change = operator(code)
        if change and change[0] != change[1]:
            return name, change
    return None


def unit_lists():
    lists = {}
    for files in sorted((ROOT / "dv/unit").glob("*/files.f")):
        entries = {l.strip() for l in files.read_text().splitlines()}
        lists[files.parent.name] = entries
    return lists


# Units whose files have no testbench of their own, by the top-level test that drives them
TOP_TESTS = {
    "keybuild": "jumps/1",
    "resolve": "jumps/1",
    "stage": "jumps/1",
}


def test_for(relative, lists, top_test):
    """The unit test of the file's own unit, else a top-level test."""
    stem = Path(relative).stem.removeprefix("dfc_")
    owners = [unit for unit, entries in lists.items() if relative in entries]
    for unit in owners:
        if unit != "core" and (stem.startswith(unit) or unit.startswith(stem.split("_")[0])):
            return unit
    own = [unit for unit in owners if unit != "core"]
    if len(own) == 1:
        return own[0]
    for prefix, test in TOP_TESTS.items():
        if stem.startswith(prefix):
            return test
    return top_test


def next_id(table):
    numbers = [int(m.group(1)) for m in re.finditer(r"^M(\d+)\t", table, re.MULTILINE)]
    return max(numbers, default=0) + 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--top-test", required=True, help="test for files without a unit test")
    parser.add_argument("--group", action="append", default=[],
                        help="comma-separated file patterns drawn from together; with groups, "
                        "only their files are drawn and each group gets an even share")
    args = parser.parse_args()
    groups = [[p.strip() for p in g.split(",") if p.strip()] for g in args.group]

    table = TABLE.read_text() if TABLE.is_file() else HEADER
    taken = {tuple(l.split("\t")[1:3]) for l in table.splitlines()[1:] if l}
    lists = unit_lists()
    rng = random.Random(args.seed)
    control, datapath = candidates(groups)
    print(f"draw: {len(control)} control and {len(datapath)} datapath lines")

    # Take half from each class, in the order shuf gives
    rows = []
    identifier = next_id(table)
    for entries, wanted in ((control, args.count // 2), (datapath, args.count - args.count // 2)):
        # Cap each group's share of this class so that the rows spread over the groups
        cap = -(-wanted // len(groups)) if groups else wanted
        drawn = {}
        for entry in shuffled(entries, rng.randrange(1 << 30)):
            if wanted == 0:
                break
            relative, number = entry.rsplit(":", 1)
            if (relative, number) in taken:
                continue
            group = group_of(relative, groups) if groups else None
            if drawn.get(group, 0) >= cap:
                continue
            code = plain((ROOT / relative).read_text().splitlines()[int(number) - 1])
            choice = pick_operator(code, rng)
            if not choice:
                continue
            name, (old, new) = choice
            test = test_for(relative, lists, args.top_test)
            rows.append(f"M{identifier:03d}\t{relative}\t{number}\t{name}\t{old}\t{new}\t{test}\t")
            identifier += 1
            wanted -= 1
            drawn[group] = drawn.get(group, 0) + 1

    with open(TABLE, "w") as handle:
        handle.write(table if table.endswith("\n") else table + "\n")
        handle.write("".join(r + "\n" for r in rows))
    print(f"draw: {len(rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
