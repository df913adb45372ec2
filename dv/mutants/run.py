#!/usr/bin/env python3
"""Mutant runner."""

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv/mutants/table.tsv"
UNITS = ROOT / "dv/mutants/units"
COLUMNS = ["id", "file", "line", "operator", "old", "new", "test", "note"]
MAX_WAIVED = 2
COPY_SKIP = ("build", ".git", "__pycache__", "obj_dir")


def read_table(path):
    rows = []
    with open(path, newline="") as handle:
        for number, fields in enumerate(csv.reader(handle, delimiter="\t",
                                                   quoting=csv.QUOTE_NONE), 1):
            if not fields or fields[0].startswith("#") or fields[0] == "id":
                continue
            if len(fields) < len(COLUMNS) - 1:
                raise SystemExit(f"mutants: {path.name} line {number} has {len(fields)} columns")
            row = dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields))))
            row["line"] = int(row["line"])
            rows.append(row)
    return rows


def read_units(path):
    if not path.is_file():
        return set()
    return {l.split("#")[0].strip() for l in path.read_text().splitlines()} - {""}


def unit_test(row, unit_names):
    """The unit named by the row's test (unit or unit/seed), or ''."""
    name = row["test"].split("/")[0]
    return name if name in unit_names else ""


def row_unit(row, unit_names):
    """A unit test names its unit. A top-level test's row belongs to its file's unit."""
    if unit_test(row, unit_names):
        return unit_test(row, unit_names)
    stem = Path(row["file"]).stem
    return stem[4:] if stem.startswith("dfc_") else stem


def waiver(row):
    note = row["note"].strip()
    if note.lower().startswith("waived:") and note[7:].strip():
        return note[7:].strip()
    return ""


def proof(row):
    note = row["note"].strip()
    return note.lower().startswith("proved:") and bool(note[7:].strip())


def prove(row, build):
    """Prove a surviving mutant equal to the original. Returns the outcome and its detail."""
    copy = build / row["id"]
    work = build / f"{row['id']}-proof"
    log = build / f"{row['id']}-proof.log"
    command = [sys.executable, str(ROOT / "dv/mutants/prove.py"), row["id"],
               str(ROOT / row["file"]), str(copy / row["file"]), "--work", str(work)]
    with open(log, "w") as handle:
        code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
    if code != 0:
        return "survived", f"equivalence not proved, see {log}"
    return "proved", "equivalent by induction"


def make_copy(row, build):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)

    def skip(folder, names):
        if Path(folder) == ROOT:
            return [n for n in names if n in COPY_SKIP]
        return [n for n in names if n in ("__pycache__", "obj_dir")]

    shutil.copytree(ROOT, copy, ignore=skip, symlinks=True)
    return copy


def apply(row, copy):
    """Replace the old text on its line. Returns an error text or ''."""
    path = copy / row["file"]
    if not path.is_file():
        return f"{row['file']} is missing"
    lines = path.read_text().split("\n")
    index = row["line"] - 1
    if not 0 <= index < len(lines):
        return f"{row['file']} has no line {row['line']}"
    if row["old"] not in lines[index]:
        return f"line {row['line']} of {row['file']} no longer holds '{row['old']}'"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))
    return ""


def build_root(harness):
    """The build folder that holds a harness path of the form BUILD/top/obj/NAME."""
    return Path(harness).parents[2]


def run_row(row, build, harness, timeout, unit_names):
    copy = make_copy(row, build)
    error = apply(row, copy)
    if error:
        return "bad row", error

    # Build the harness of the mutated tree for a top-level test
    unit = unit_test(row, unit_names)
    if not unit:
        log = copy / "build/top-harness.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        code = run_tests.run_command(["make", "-C", str(copy), "top-harness", "BUILD=build"],
                                     copy, log, timeout)
        if code != 0:
            return "build error", f"harness did not build, see {log}"

    # A unit's name means its testbench, even where a top-level test has the same name
    tests = run_tests.collect(copy, [row["test"]])
    if unit:
        tests = [t for t in tests if t.kind == "unit"]
    if not tests:
        return "bad row", f"no test named {row['test']}"
    # Run the copy's own harness, also where the given path points outside the copy
    if harness:
        harness = str(copy / "build" / Path(harness).relative_to(build_root(harness)))
    # Stop at the first failing run, because one failure kills the row
    run_tests.run_all(copy, tests, copy / "build/tests", 1, timeout, harness,
                      stop_on_failure=True)
    tests = [t for t in tests if t.status is not None]
    states = {t.status for t in tests}
    if run_tests.FAILED in states:
        failed = [t for t in tests if t.status == run_tests.FAILED]
        return "killed", f"{failed[0].label}: {failed[0].detail}"
    if run_tests.NOT_RUN in states:
        return "build error", next(t.detail for t in tests if t.status == run_tests.NOT_RUN)
    if run_tests.TIMED_OUT in states:
        return "time-out", next(t.detail for t in tests if t.status == run_tests.TIMED_OUT)
    return "survived", f"{len(tests)} runs passed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=run_tests.DEFAULT_TIMEOUT)
    parser.add_argument("--harness", default="", help="top-level harness binary as BUILD/top/obj/NAME; each copy runs its own")
    parser.add_argument("--only", action="append", help="run only this mutant id")
    parser.add_argument("--table", default=str(TABLE))
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    table = Path(args.table)
    if not table.is_file():
        print(f"mutants: {table} is missing")
        return 1
    rows = read_table(table)
    units_in_ci = read_units(UNITS)
    unit_names = set(run_tests.discover_units(ROOT))

    waived = [r for r in rows if waiver(r)]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows are waived, at most {MAX_WAIVED} may be")
        return 1

    # Skip the rows of units whose share is not in CI yet
    running = []
    for row in rows:
        unit = row_unit(row, unit_names)
        if args.only and row["id"] not in args.only:
            continue
        if unit not in units_in_ci:
            print(f"SKIP      {row['id']:6} {unit}: unit not in CI yet", flush=True)
            continue
        running.append(row)
    print(f"mutants: {len(rows)} rows, {len(running)} to run, {args.jobs} jobs", flush=True)

    lock = threading.Lock()
    outcomes = {}

    def one(row):
        outcome, detail = run_row(row, build, args.harness, args.timeout, unit_names)
        if outcome == "survived" and proof(row):
            outcome, detail = prove(row, build)
        if outcome == "survived" and waiver(row):
            outcome = "waived"
            detail += f"; waived: {waiver(row)}"
        outcomes[row["id"]] = outcome
        with lock:
            print(f"{outcome.upper():12} {row['id']:6} {row['file']}:{row['line']} "
                  f"{row['operator']} ({detail})", flush=True)

    # Start the rows that build a harness or end in a proof first, because they take longest
    running.sort(key=lambda row: bool(unit_test(row, unit_names)) and not proof(row))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(one, running))

    counts = {}
    for outcome in outcomes.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    summary = ", ".join(f"{counts.get(k, 0)} {k}" for k in
                        ("killed", "proved", "survived", "waived", "build error", "time-out",
                         "bad row"))
    print(f"mutants: {summary}, {len(rows) - len(running)} skipped")
    bad = sum(counts.get(k, 0) for k in ("survived", "build error", "time-out", "bad row"))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
