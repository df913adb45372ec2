#!/usr/bin/env python3
"""Many-seed top-level runs and the functional coverage table."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FCOV_LINE = re.compile(r"^FCOV (\S+)\s+(\d+)$")
DEFAULT_TIMEOUT = 2400


def read_list(path):
    runs = []
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if words:
            runs.append((words[0], int(words[1])))
    return runs


def run_one(harness, test, seed, logs, timeout):
    """Run one test into its log. Returns (passed, detail)."""
    log = logs / f"{test}_seed_{seed}.log"
    with open(log, "w") as out:
        try:
            code = subprocess.run([str(harness), f"+test={test}", f"+seed={seed}"], stdout=out,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return False, f"no end after {timeout} s"
    text = log.read_text(errors="replace")
    if "TEST FAILED" in text or code != 0:
        return False, f"failed, see {log}"
    if "TEST PASSED" not in text:
        return False, f"no TEST PASSED line, see {log}"
    return True, ""


def bins_of(log):
    """Bins of one log; a log with no FCOV line gives None."""
    bins = {}
    for line in log.read_text(errors="replace").splitlines():
        match = FCOV_LINE.match(line)
        if match:
            bins[match.group(1)] = int(match.group(2))
    return bins or None


def write_table(path, runs, logs):
    names = set()
    per_run = {}
    for test, seed in runs:
        log = logs / f"{test}_seed_{seed}.log"
        bins = bins_of(log) if log.is_file() else None
        if bins is None:
            raise SystemExit(f"top_runs: no coverage lines in {log}")
        per_run[(test, seed)] = bins
        names.update(bins)
    tests = sorted({t for t, _ in runs})
    width = max(len(n) for n in names)
    lines = [f"{'bin':{width}}  {'total':>9}  reached by"]
    missed = []
    for name in sorted(names):
        total = sum(b.get(name, 0) for b in per_run.values())
        by = [t for t in tests if any(per_run[(t, s)].get(name, 0) for tt, s in runs if tt == t)]
        lines.append(f"{name:{width}}  {total:9}  {' '.join(by)}")
        if total == 0:
            missed.append(name)
    path.write_text("\n".join(lines) + "\n")
    return missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--harness", required=True, help="top-level harness binary")
    parser.add_argument("--build", default="build/top_runs", help="work folder")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT, help="seconds per run")
    parser.add_argument("--test", action="append",
                        help="run this test over --seeds seeds instead of the list (repeatable)")
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--table", help="write the summed coverage table here")
    parser.add_argument("--no-run", action="store_true", help="sum the logs already in --build")
    args = parser.parse_args()

    if args.test:
        runs = [(t, args.first_seed + i) for t in args.test for i in range(args.seeds)]
    else:
        runs = read_list(ROOT / "dv/top/tests.list")
    logs = Path(args.build).resolve()
    logs.mkdir(parents=True, exist_ok=True)
    failed = []

    if not args.no_run:
        harness = Path(args.harness).resolve()
        if not harness.is_file():
            print(f"top_runs: harness {harness} was not built")
            return 1
        print(f"top_runs: {len(runs)} runs, {args.jobs} jobs", flush=True)
        lock = threading.Lock()

        def one(run):
            passed, detail = run_one(harness, run[0], run[1], logs, args.timeout)
            with lock:
                print(f"{'PASS' if passed else 'FAIL':5} {run[0]} seed {run[1]} {detail}", flush=True)
            if not passed:
                failed.append(run)

        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            list(pool.map(one, runs))

    if args.table:
        missed = write_table(Path(args.table), runs, logs)
        print(f"top_runs: coverage table in {args.table}, {len(missed)} bins not reached")
        for name in missed:
            print(f"  not reached: {name}")

    if not args.no_run:
        print(f"{len(runs) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
