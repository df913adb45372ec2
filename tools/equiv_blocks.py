#!/usr/bin/env python3
"""Equivalence of each synthesized block with its RTL in eqcheck."""

import argparse
import hashlib
import json
import os
import shutil
import sys
import time

from synth_block import STEP_WALL, load_blocks, log, post_order, run_tool

MACROS = ("fakeram7_256x256", "fakeram7_256x32", "fakeram7_2048x39")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", default="syn/blocks.txt")
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", default="dfc_top")
    parser.add_argument("--wall", type=int, default=7200, help="seconds for one proof")
    parser.add_argument("--threads", type=int, default=4, help="threads of one proof")
    args = parser.parse_args()
    blocks = load_blocks(args.blocks)
    tree = json.load(open(os.path.join(args.out, "tree.json")))
    if args.top not in tree:
        sys.exit(f"equiv: {args.top} has not been synthesized in {args.out}")

    # Give eqcheck some time past its own budget before the proof is stopped
    STEP_WALL[0] = args.wall + 600

    # Read the slow-corner cells and the RAM macros
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "lib", "NLDM")
    libs = [os.path.join(lib_dir, sorted(name for name in os.listdir(lib_dir)
                                         if name.startswith(f"asap7sc7p5t_{group}_RVT_SS_nldm_") and ".lib" in name)[0])
            for group in ("SIMPLE", "AO", "OA", "INVBUF", "SEQ")]
    libs += [os.path.join(lib_dir, f"{macro}.lib") for macro in MACROS]

    results = {}
    for name in post_order(tree, args.top, set()):
        unit_dir = os.path.join(args.out, "units", name)
        work = os.path.join(args.out, "equiv", name)
        digest = hashlib.sha256()
        for part in ("ref.v", "net.v"):
            digest.update(open(os.path.join(unit_dir, part), "rb").read())
        key = digest.hexdigest()
        passed = os.path.join(args.out, "equiv", f"{name}.passed")
        if os.path.exists(passed) and open(passed).read().split("\n")[0] == key:
            results[name] = ("pass", 0, 0, open(passed).read().split("\n", 1)[1].strip())
            log(f"{name}: proved before for the same netlist and reference")
            continue

        # Copy the inputs one folder below the job, as eqcheck expects
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(os.path.join(work, "in"))
        for part in ("ref.v", "ref.v.boxes", "net.v"):
            shutil.copy(os.path.join(unit_dir, part), os.path.join(work, "in"))
        shutil.copytree(os.path.join(unit_dir, "stages"), os.path.join(work, "in", "stages"))
        module = blocks[name]["module"]
        with open(os.path.join(work, "job.yaml"), "w") as job:
            job.write("input_paths:\n"
                      "  - ['in/ref.v', 'in/ref.v.boxes']\n"
                      "  - ['in/net.v', 'in/ref.v.boxes']\n"
                      f"verilog_design1_top: '{module}'\n"
                      f"verilog_design2_top: '{module}'\n"
                      f"liberty_files: [{', '.join(repr(lib) for lib in libs)}]\n"
                      "mode: replace\n"
                      "golden_x: free\n"
                      "coarse_cells: true\n"
                      "clock: ['clk']\n"
                      "hints: ['in/stages']\n"
                      f"budget_wall_s: {args.wall}\n"
                      f"threads: {args.threads}\n")

        # Prove, and count only exit 0 as a pass
        log(f"{name}: proving the netlist against the RTL")
        start = time.time()
        try:
            status = run_tool(f"{name} proof", ["eqcheck", "--config", "job.yaml"], os.path.join(work, "eqcheck.log"),
                              os.path.join(work, "time.txt"), cwd=work, check=False)
        except RuntimeError as error:
            log(str(error))
            status = -9
        verdict = ""
        for line in open(os.path.join(work, "eqcheck.log"), errors="replace"):
            if "Verdict:" in line:
                verdict = line.split("Verdict:", 1)[1].strip()
        if status == 0:
            with open(passed, "w") as handle:
                handle.write(f"{key}\n{verdict}\n")
        results[name] = ("pass" if status == 0 else "FAIL", status, round(time.time() - start), verdict)
        log(f"{name}: {results[name][0]} in {time.time() - start:.0f} s: {verdict[:120]}")

    with open(os.path.join(args.out, "equiv", f"summary_{args.top}.txt"), "w") as handle:
        for name, (word, status, seconds, verdict) in results.items():
            handle.write(f"{name:20s} {word:5s} exit {status}  {seconds:5d} s  {verdict}\n")
    failed = [name for name, result in results.items() if result[0] != "pass"]
    log(f"{len(results) - len(failed)} of {len(results)} blocks proved" + (f", failed: {' '.join(failed)}" if failed else ""))
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
