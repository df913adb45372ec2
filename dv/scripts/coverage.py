#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the unit and top-level tests."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0
UNIT_FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
              "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]


def build_unit(verilator, name, folder, work, jobs, opt, defines):
    """Build one unit testbench with coverage. Returns an error text or ''."""
    work.mkdir(parents=True, exist_ok=True)
    command = [verilator, *UNIT_FLAGS, *[f"+define+{d}" for d in defines],
               "--top-module", f"tb_{name}", "-Mdir", str(work / "obj"),
               "-o", f"tb_{name}", "--build", "-j", str(jobs), "-CFLAGS", opt,
               "-MAKEFLAGS", f"OPT_FAST={opt} OPT_SLOW=-O0",
               "-f", str(folder.relative_to(ROOT) / "files.f")]

    # Name the testbench where the file list leaves it out, as the simulator's runs do
    tb = folder.relative_to(ROOT) / f"tb_{name}.sv"
    if str(tb) not in (folder / "files.f").read_text():
        command.append(str(tb))
    log = work / "build.log"
    code = run_tests.run_command(command, ROOT, log, 3600)
    if code != 0:
        return f"build failed, see {log}"
    return ""


def run_one(kind, name, seed, command, work, timeout, known):
    """Run one test with output to its log. Returns (label, state, detail)."""
    log = work / f"{kind}_{name}_seed_{seed}.log"
    start = time.time()
    code = run_tests.run_command(command, ROOT, log, timeout)
    label = f"{kind} {name} seed {seed}"
    if code is None:
        state, detail = run_tests.TIMED_OUT, f"no end after {timeout} s"
    else:
        test = run_tests.Test(kind, name, seed)
        state, detail = run_tests.classify(test, code, log.read_text(errors="replace"), "")
    if state != run_tests.PASSED and name in known:
        detail = (detail + ", a known failure").lstrip(", ")
    print(f"coverage: {label}: {state} {detail} ({time.time() - start:.0f} s)", flush=True)
    return label, state, detail


def read_points(path):
    """Coverage points of a merged data file as {(file, line, column, type, comment): count}."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            raise SystemExit(f"coverage: unparsed line in {path}: {line[:120]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
               fields.get("t", ""), fields.get("o", ""))
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def unit_table(points):
    """Lines and branches, hit and found, of each RTL file."""
    units = {}
    for (name, line, _, kind, comment), count in points.items():
        if not name.startswith("rtl/"):
            continue
        unit = units.setdefault(name, {"lines": {}, "branches": [0, 0]})
        unit["lines"][line] = unit["lines"].get(line, 0) + count

        # Branches are the if and else arms and the case items
        if kind == "branch" or comment.startswith("case"):
            unit["branches"][0] += 1
            unit["branches"][1] += 1 if count else 0
    rows = []
    for name in sorted(units):
        lines = units[name]["lines"]
        found, hit = units[name]["branches"]
        rows.append((name, len(lines), sum(1 for c in lines.values() if c), found, hit))
    return rows


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def write_table(rows, path):
    """Text table of every unit, with the units under target marked."""
    rule = "=" * 37 + "  " + "=" * 18 + "  " + "=" * 18 + "  " + "=" * 6
    out = [rule, f"{'Unit':<37}  {'Lines':<18}  {'Branches':<18}  Target", rule]
    under = []
    total = [0, 0, 0, 0]
    for name, lines, lines_hit, branches, branches_hit in rows:
        lp = percent(lines_hit, lines)
        bp = percent(branches_hit, branches)
        met = lp >= TARGET and bp >= TARGET
        if not met:
            under.append(name)
        out.append(f"{Path(name).stem:<37}  {lines_hit:>5}/{lines:<5} {lp:5.1f}%"
                   f"  {branches_hit:>5}/{branches:<5} {bp:5.1f}%  {'met' if met else 'under'}")
        for i, v in enumerate((lines, lines_hit, branches, branches_hit)):
            total[i] += v
    out.append(f"{'all units':<37}  {total[1]:>5}/{total[0]:<5} {percent(total[1], total[0]):5.1f}%"
               f"  {total[3]:>5}/{total[2]:<5} {percent(total[3], total[2]):5.1f}%")
    out.append(rule)
    path.write_text("\n".join(out) + "\n")
    return "\n".join(out), under


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/coverage", help="work folder")
    parser.add_argument("--harness", required=True, help="top-level harness built with coverage")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=run_tests.DEFAULT_TIMEOUT)
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the unit builds")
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

    # List the top-level runs, each with its own data file
    runs = []
    harness = Path(args.harness)
    if not harness.is_file():
        problems.append(f"harness {harness} was not built")
    else:
        for name, seed in run_tests.discover_top_tests(ROOT):
            dat = data / f"top_{name}_{seed}.dat"
            runs.append(("top", name, seed, [str(harness), f"+test={name}", f"+seed={seed}",
                                             f"+verilator+coverage+file+{dat}"]))
    units = run_tests.discover_units(ROOT)
    expected_data = len(runs) + sum(len(run_tests.read_seeds(f / "seeds")) for f in units.values())

    # Prepare a unit, then build and run its seeds, once for each set of defines
    def unit_task(name, folder):
        print(f"coverage: building unit {name}", flush=True)
        error = run_tests.prepare_unit(ROOT, name, folder, build / "units", args.timeout)
        by_defines = {}
        for seed, defines in run_tests.read_seeds(folder / "seeds"):
            by_defines.setdefault(tuple(defines), []).append(seed)
        done = []
        for defines, seeds in by_defines.items():
            label = "+".join((name,) + defines)
            work = build / "units" / name / ("_".join(defines) or "plain")
            if not error:
                error = build_unit(args.verilator, name, folder, work, 1, args.opt, defines)
            if error:
                print(f"coverage: unit {label}: {error}", flush=True)
                done += [(f"unit {label} seed {seed}", run_tests.NOT_RUN, error) for seed in seeds]
                continue
            for seed in seeds:
                dat = data / f"unit_{label}_{seed}.dat"
                command = [str(work / "obj" / f"tb_{name}"), f"+verilator+seed+{seed}",
                           "+verilator+rand+reset+2", f"+verilator+coverage+file+{dat}",
                           f"+build_dir={build / 'units' / name}"]
                done.append(run_one("unit", label, seed, command, logs, args.timeout, known))
        return done

    # Run the top-level tests first, because they run longest, and build the units as workers
    # come free
    print(f"coverage: running {len(runs)} top-level tests and {len(units)} units, "
          f"{args.jobs} at a time", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(lambda r=r: [run_one(*r[:4], logs, args.timeout, known)])
                   for r in runs]
        futures += [pool.submit(unit_task, name, folder) for name, folder in units.items()]
        results = [item for f in futures for item in f.result()]
    for label, state, detail in results:
        if state != run_tests.PASSED and "known failure" not in detail:
            problems.append(f"{label}: {state} {detail}")

    # Merge the data and tabulate it by unit
    files = sorted(data.glob("*.dat"))
    if len(files) != expected_data:
        problems.append(f"{expected_data - len(files)} runs wrote no coverage data")
    if not files:
        print("coverage: no coverage data was written")
        return 1
    merged = build / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged), *map(str, files)]
    if subprocess.run(command, cwd=ROOT).returncode != 0:
        print("coverage: verilator_coverage could not merge the data")
        return 1
    subprocess.run(["verilator_coverage", "--write-info", str(build / "merged.info"), str(merged)],
                   cwd=ROOT, check=False)
    text, under = write_table(unit_table(read_points(merged)), build / "coverage.txt")
    print(text)
    print(f"coverage: table in {build / 'coverage.txt'}, lcov data in {build / 'merged.info'}")

    passed = sum(1 for _, state, _ in results if state == run_tests.PASSED)
    print(f"coverage: {passed} of {len(results)} tests passed, {len(under)} units under {TARGET:.0f}%")
    for problem in problems:
        print(f"coverage: {problem}")
    for name in under:
        print(f"coverage: {name} is under {TARGET:.0f}% lines or branches")
    return 1 if problems or under else 0


if __name__ == "__main__":
    sys.exit(main())
