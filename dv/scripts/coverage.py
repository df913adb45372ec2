#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the unit and top-level tests."""

import argparse
import concurrent.futures
import re
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0
UNIT_FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
              "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]

# Unroll only short loops. Verilator's default unrolling of the update testbench's model loops
# takes more than 4 GB, and 0.4 GB with these limits.
UNROLL_FLAGS = ["--unroll-count", "4", "--unroll-stmts", "100"]
GAPS_TITLE = "Uncovered RTL lines and branches"


def build_unit(verilator, name, folder, work, jobs, opt, split, defines):
    """Build one unit testbench with coverage. Returns an error text or ''."""
    work.mkdir(parents=True, exist_ok=True)
    command = [verilator, *UNIT_FLAGS, *UNROLL_FLAGS, *split, *[f"+define+{d}" for d in defines],
               "--top-module", f"tb_{name}", "-Mdir", str(work / "obj"),
               "-o", f"tb_{name}", "--build", "-j", str(jobs), "-CFLAGS", opt,
               "-MAKEFLAGS", f"OPT_FAST={opt} OPT_SLOW=-O0",
               "-f", str(folder.relative_to(ROOT) / "files.f")]

    # Name the testbench where the file list leaves it out, as the simulator's runs do
    tb = folder.relative_to(ROOT) / f"tb_{name}.sv"
    if str(tb) not in (folder / "files.f").read_text():
        command.append(str(tb))
    log = work / "build.log"
    start = time.time()
    code = run_tests.run_command(command, ROOT, log, 3600)
    if code != 0:
        return f"build failed, see {log}"
    print(f"coverage: built unit {name} {' '.join(defines)} in {time.time() - start:.0f} s",
          flush=True)
    return ""


def run_one(kind, name, seed, command, logs, timeout, known):
    """Run one test with output to its log. Returns (label, state, detail)."""
    log = logs / f"{kind}_{name}_seed_{seed}.log"
    start = time.time()
    code = run_tests.run_command(command, ROOT, log, timeout)
    label = f"{kind} {name} seed {seed}"
    if code is None:
        state, detail = run_tests.TIMED_OUT, f"no end after {timeout} s"
    else:
        test = run_tests.Test(kind, name, seed)
        state, detail = run_tests.classify(test, code, log.read_text(errors="replace"), "")
    if state != run_tests.PASSED:
        detail = f"{detail}, see {log}".lstrip(", ")
        if name in known or name.split("+")[0] in known:
            detail += ", a known failure"
    print(f"coverage: {label}: {state} {detail} ({time.time() - start:.0f} s)", flush=True)
    return label, state, detail


def parse_info(path):
    """Lines {(file, line): count} of lcov data."""
    lines = {}
    source = None
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            key = (source, int(number))
            lines[key] = max(lines.get(key, 0), int(count))
        elif text == "end_of_record" or text.startswith(("TN:", "LF:", "LH:", "BRDA:", "BRF:",
                                                         "BRH:", "FN")):
            continue
        elif text.strip():
            raise SystemExit(f"coverage: unparsed line in {path}: {text[:120]}")
    return lines


def parse_branches(path):
    """Branches of a merged data file as {(file, line, id): count}, summed over instances.

    The branches are the if and else arms, the arms of ?: and the case items.
    """
    items = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("#") or not text.strip():
            continue
        match = pattern.match(text)
        if not match:
            raise SystemExit(f"coverage: unparsed line in {path}: {text[:120]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        arm = fields.get("o", "")
        if fields.get("t") != "branch" and arm != "case":
            continue
        key = (fields.get("f", ""), int(fields.get("l", "0")), f"{fields.get('n', '')}.{arm}")
        items[key] = items.get(key, 0) + int(match.group(2))
    return items


def rtl_files():
    return sorted((str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.v")),
                  key=lambda name: Path(name).stem)


def read_reasons(path):
    """Written reasons as [(file, first, last, kind, text)].

    Each line is 'FILE LINES KIND TEXT', where LINES is N, N-M or 'all' and KIND is 'excluded'
    (the uncovered points of the lines cannot be reached in the built design and are not
    counted) or 'uncovered' (the reason why the points stay uncovered, still counted).
    """
    reasons = []
    if not path.is_file():
        return reasons
    for text in path.read_text().splitlines():
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = re.match(r"^(\S+)\s+(all|\d+(?:-\d+)?)\s+(excluded|uncovered)\s+(.+)$", text)
        if not match:
            raise SystemExit(f"coverage: bad line in {path}: {text}")
        span = match.group(2)
        first, _, last = ("1-1000000" if span == "all" else span).partition("-")
        reasons.append((match.group(1), int(first), int(last or first), match.group(3),
                        match.group(4)))
    return reasons


def reason_of(reasons, name, number):
    for file, first, last, kind, text in reasons:
        if file == name and first <= number <= last:
            return kind, text
    return None, None


def source_cause(text):
    """Cause of a gap that no written reason covers, read from the source line."""
    code = text.strip()
    if code.startswith("default"):
        return "default arm of a case, reached by no test (no reason written)"
    return "reached by no test of the suite (no reason written)"


def unit_rows(lines, branches, reasons):
    """Per RTL file: lines found and hit, branches found and hit, points excluded."""
    rows = []
    for name in rtl_files():
        counts = [0, 0, 0, 0, 0]
        for points, index in ((lines, 0), (branches, 2)):
            for key, count in points.items():
                if key[0] != name:
                    continue
                if not count and reason_of(reasons, name, key[1])[0] == "excluded":
                    counts[4] += 1
                    continue
                counts[index] += 1
                counts[index + 1] += 1 if count else 0
        rows.append((name, *counts))
    return rows


def percent(hit, found):
    return 100.0 * hit / found if found else 0.0


def status(lines, lines_hit, branches, branches_hit):
    """A file with no line point has not been measured, so it does not meet the target."""
    if not lines:
        return "no points"
    met = (percent(lines_hit, lines) >= TARGET
           and (not branches or percent(branches_hit, branches) >= TARGET))
    return "met" if met else "under"


def format_table(rows):
    """Table of every RTL file in reStructuredText, with the files under target marked."""
    widths = (24, 19, 19, 8, 9)
    rule = "  ".join("=" * w for w in widths)
    heads = ("Unit", "Lines", "Branches", "Excluded", "Target")
    out = [rule, "  ".join(f"{h:<{w}}" for h, w in zip(heads, widths)).rstrip(), rule]
    under = []
    total = [0, 0, 0, 0, 0]
    for name, lines, lines_hit, branches, branches_hit, excluded in rows:
        state = status(lines, lines_hit, branches, branches_hit)
        if state != "met":
            under.append(name)
        line_text = f"{lines_hit}/{lines} {percent(lines_hit, lines):5.1f}%" if lines else "none"
        branch_text = (f"{branches_hit}/{branches} {percent(branches_hit, branches):5.1f}%"
                       if branches else "none")
        out.append(f"{Path(name).stem:<24}  {line_text:<19}  {branch_text:<19}  "
                   f"{excluded:<8}  {state}")
        for i, value in enumerate((lines, lines_hit, branches, branches_hit, excluded)):
            total[i] += value
    line_text = f"{total[1]}/{total[0]} {percent(total[1], total[0]):5.1f}%"
    branch_text = f"{total[3]}/{total[2]} {percent(total[3], total[2]):5.1f}%"
    out.append(f"{'all units':<24}  {line_text:<19}  {branch_text:<19}  {total[4]}")
    out.append(rule)
    return out, under, total


def gap_groups(name, lines, branches, reasons):
    """Consecutive uncovered lines and branches of one file that share a cause."""
    source = (ROOT / name).read_text(errors="replace").splitlines()
    misses = {}
    for (file, number), count in lines.items():
        if file == name and not count:
            misses.setdefault(number, []).append("line")
    for (file, number, arm), count in branches.items():
        if file == name and not count:
            misses.setdefault(number, []).append(arm)

    groups = []
    covered = {number for (file, number), count in lines.items() if file == name and count}
    for number in sorted(misses):
        kind, reason = reason_of(reasons, name, number)
        if not reason:
            kind = "uncovered"
            reason = source_cause(source[number - 1] if number <= len(source) else "")
        points = misses[number]
        last = groups[-1] if groups else None

        # A group runs on over lines without a point of their own, but not over a covered line
        if (last and (last["kind"], last["reason"]) == (kind, reason)
                and not any(n in covered for n in range(last["last"] + 1, number))):
            last["last"] = number
        else:
            last = {"first": number, "last": number, "kind": kind, "reason": reason,
                    "lines": 0, "branches": 0}
            groups.append(last)
        last["lines"] += points.count("line")
        last["branches"] += len(points) - points.count("line")
    return groups


def gap_table(rows):
    widths = (30, 11, 5, 8, 60)
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "File                            Lines        Lines  Branches  Reason", rule]
    for name, group in rows:
        span = (f"{group['first']}" if group["first"] == group["last"]
                else f"{group['first']}-{group['last']}")
        out.append(f"{Path(name).name:<30}  {span:<11}  {group['lines']:>5}  "
                   f"{group['branches']:>8}  {group['reason']}")
    return out + [rule, ""]


def write_gaps(path, table, under, lines, branches, reasons, commit, run_text, problems):
    out = [GAPS_TITLE, "=" * len(GAPS_TITLE), "",
           "This file is generated by ``make coverage`` (``dv/scripts/coverage.py``) and is",
           "not edited by hand. The reasons come from ``dv/scripts/coverage_reasons.txt``.",
           f"It was written from a run on commit {commit}.", "", run_text, ""]
    if problems:
        out += ["These runs failed, and their coverage is counted only as far as they wrote it:",
                "", *[f"* {problem}" for problem in problems], ""]
    out += [
           "Coverage by unit", "----------------", "",
           "Each unit is one RTL file. A point counts as covered when any instance of the",
           "file reached it. Excluded points cannot be reached in the built design and are",
           "not counted.", "", *table, ""]
    excluded = []
    uncovered = []
    for name in rtl_files():
        for group in gap_groups(name, lines, branches, reasons):
            (excluded if group["kind"] == "excluded" else uncovered).append((name, group))
    unmeasured = [name for name in under if not any(f == name for f, _ in lines)]
    if unmeasured:
        out += ["Units without coverage points", "-----------------------------", ""]
        for name in unmeasured:
            reason = reason_of(reasons, name, 1)[1] or "no reason written"
            out += [f"* ``{name}``: {reason}"]
        out += [""]
    out += ["Uncovered lines and branches", "----------------------------", "",
            "Each row is a run of uncovered lines and branches of one file with one reason.",
            "Lines between the first and the last that carry no coverage point belong to the",
            "run. The counts are the uncovered points of the run.", ""]
    out += gap_table(uncovered) if uncovered else ["No point is left uncovered.", ""]
    out += ["Excluded lines and branches", "---------------------------", ""]
    out += gap_table(excluded) if excluded else ["No point is excluded.", ""]
    path.write_text("\n".join(out).rstrip() + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/coverage", help="work folder")
    parser.add_argument("--harness", required=True, help="top-level harness built with coverage")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--jobs", type=int, default=3, help="tests run at a time")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="compile jobs of the unit build, which runs beside the tests")
    parser.add_argument("--timeout", type=int, default=run_tests.DEFAULT_TIMEOUT)
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the unit builds")
    parser.add_argument("--split", default="", help="Verilator options that split the output")
    parser.add_argument("--gaps", help="generated list of the gaps of units under target")
    parser.add_argument("--reasons", default=str(ROOT / "dv/scripts/coverage_reasons.txt"))
    parser.add_argument("--only", action="append",
                        help="run only this test or unit; the table is then partial and no gaps "
                        "file is written")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    data = build / "data"
    logs = build / "logs"
    for folder in (data, logs):
        folder.mkdir(parents=True, exist_ok=True)
    for old in data.glob("*.dat"):
        old.unlink()
    known = run_tests.known_failures(ROOT)
    problems = []
    start = time.time()

    # List the top-level runs, each with its own data file
    runs = []
    harness = Path(args.harness)
    if not harness.is_file():
        problems.append(f"harness {harness} was not built, so no top-level test ran")
    else:
        for name, seed in run_tests.discover_top_tests(ROOT):
            if args.only and name not in args.only:
                continue
            dat = data / f"top_{name}_{seed}.dat"
            runs.append(("top", name, seed, [str(harness), f"+test={name}", f"+seed={seed}",
                                             f"+verilator+coverage+file+{dat}"], dat))
    units = {name: folder for name, folder in run_tests.discover_units(ROOT).items()
             if not args.only or name in args.only}
    unit_runs = sum(len(run_tests.read_seeds(f / "seeds")) for f in units.values())
    print(f"coverage: {len(runs)} top-level runs and {unit_runs} unit runs of {len(units)} units, "
          f"{args.jobs} at a time", flush=True)

    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    lock = threading.Lock()
    futures = []
    expected = []

    def submit(kind, name, seed, command, dat):
        with lock:
            expected.append((f"{kind} {name} seed {seed}", dat))
            futures.append(pool.submit(run_one, kind, name, seed, command, logs, args.timeout,
                                       known))

    # Start the top-level tests first, because they run longest
    for kind, name, seed, command, dat in runs:
        submit(kind, name, seed, command, dat)

    # Build the unit testbenches one at a time beside the tests, and queue each one's seeds
    not_built = []
    split = shlex.split(args.split)
    for name, folder in units.items():
        print(f"coverage: building unit {name}", flush=True)
        error = run_tests.prepare_unit(ROOT, name, folder, build / "units", args.timeout)
        by_defines = {}
        for seed, defines in run_tests.read_seeds(folder / "seeds"):
            by_defines.setdefault(tuple(defines), []).append(seed)
        for defines, seeds in by_defines.items():
            label = "+".join((name,) + defines)
            work = build / "units" / name / ("_".join(defines) or "plain")
            build_error = error or build_unit(args.verilator, name, folder, work,
                                              args.build_jobs, args.opt, split, defines)
            if build_error:
                print(f"coverage: unit {label}: {build_error}", flush=True)
                not_built += [(f"unit {label} seed {seed}", run_tests.NOT_RUN, build_error)
                              for seed in seeds]
                continue
            for seed in seeds:
                dat = data / f"unit_{label}_{seed}.dat"
                command = [str(work / "obj" / f"tb_{name}"), f"+verilator+seed+{seed}",
                           "+verilator+rand+reset+2", f"+verilator+coverage+file+{dat}",
                           f"+build_dir={build / 'units' / name}"]
                submit("unit", label, seed, command, dat)
    results = [f.result() for f in futures] + not_built
    pool.shutdown()
    for label, state, detail in results:
        if state != run_tests.PASSED and "known failure" not in detail:
            problems.append(f"{label}: {state} {detail}")
    for label, dat in expected:
        if not dat.is_file():
            problems.append(f"{label} wrote no coverage data")

    # Merge the data and tabulate it by unit
    files = sorted(data.glob("*.dat"))
    if not files:
        print("coverage: no coverage data was written")
        return 1
    merged = build / "merged.dat"
    info = build / "merged.info"
    for command in (["verilator_coverage", "--write", str(merged), *map(str, files)],
                    ["verilator_coverage", "--write-info", str(info), str(merged)]):
        if subprocess.run(command, cwd=ROOT).returncode != 0:
            print(f"coverage: {' '.join(command[:2])} failed")
            return 1
    lines = parse_info(info)
    branches = parse_branches(merged)
    reasons = read_reasons(Path(args.reasons))
    table, under, _ = format_table(unit_rows(lines, branches, reasons))
    (build / "coverage.txt").write_text("\n".join(table) + "\n")
    print("\n".join(table))

    passed = sum(1 for _, state, _ in results if state == run_tests.PASSED)
    run_text = (f"{passed} of {len(results)} runs passed and {len(files)} wrote coverage data. "
                f"The builds of the unit testbenches and the runs took "
                f"{(time.time() - start) / 60:.0f} minutes after the harness build.")
    print(f"coverage: {run_text}")
    print(f"coverage: {len(under)} of {len(rtl_files())} units under {TARGET:.0f}%")
    if args.only:
        problems.append(f"only {', '.join(args.only)} ran, so the table is partial")
    elif args.gaps:
        commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                                capture_output=True, text=True).stdout.strip() or "unknown"
        write_gaps(Path(args.gaps), table, under, lines, branches, reasons, commit, run_text,
                   problems)
        print(f"coverage: gaps written to {args.gaps}")
    for problem in problems:
        print(f"coverage: {problem}")
    for name in under:
        print(f"coverage: {name} is under {TARGET:.0f}% of lines or branches, or has no point")
    return 1 if problems or under else 0


if __name__ == "__main__":
    sys.exit(main())
