#!/usr/bin/env python3
"""Sequential equivalence of a mutated unit and its original, with Yosys."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PROOFS = ROOT / "dv/mutants/proofs"
KEYS = ("top", "params", "deps", "boxes", "cut", "compare", "drop", "outputs", "unmatched",
        "depth")


def read_config(path):
    config = {key: "" for key in KEYS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#")[0].strip()
        if not line:
            continue
        key, _, value = line.partition("=")
        key = key.strip()
        if key not in KEYS:
            raise SystemExit(f"prove: {path.name} line {number}: unknown key '{key}'")
        config[key] = value.strip()
    if not config["top"]:
        raise SystemExit(f"prove: {path.name} names no top module")
    return config


def words(text):
    return text.split()


def netlist_script(config, unit, name):
    """Read one side, cut the RAM wrappers out at their pins and write it as RTLIL."""
    deps = " ".join(str(ROOT / d) for d in words(config["deps"]))
    steps = [f"read_verilog -sv -I{ROOT / 'rtl/include'} {deps} {unit}"]
    steps += [f"blackbox {box}" for box in words(config["boxes"])]
    if config["params"]:
        sets = " ".join(f"-set {name} {value}" for name, _, value in
                        (word.partition("=") for word in words(config["params"])))
        steps.append(f"chparam {sets} {config['top']}")
    steps += [f"prep -top {config['top']}", "flatten", "memory_map", "opt_clean"]
    # The wrappers' read data become shared inputs and their request pins compared outputs
    if config["cut"]:
        steps.append("expose -cut " + " ".join(f"w:{w}" for w in words(config["cut"])))
    if config["compare"]:
        cells = " ".join(f"c:{c}" for c in words(config["compare"]))
        steps.append(f"expose {cells} %ci1:+[en,we,addr,wdata,wmask] w:* %i")
    if config["drop"]:
        steps.append("delete " + " ".join(f"c:{c}" for c in words(config["drop"])))
    # Compare only the named outputs, so the logic behind the cuts falls away
    if config["outputs"]:
        names = words(config["outputs"])
        kept = " ".join(f"w:{w}" for w in names) + " %u" * (len(names) - 1)
        steps += [f"delete -port o:* {kept} %d", "opt_clean -purge"]
    steps += ["opt_clean", f"rename {config['top']} {name}", f"write_rtlil ../{name}.il"]
    return "; ".join(steps)


def run(command, cwd, log):
    with open(log, "w") as handle:
        return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT).returncode


def prove(mutant, original, mutated, work, yosys):
    config_path = PROOFS / f"{mutant}.cfg"
    if not config_path.is_file():
        print(f"prove: {config_path} is missing")
        return 1
    config = read_config(config_path)
    if work.exists():
        shutil.rmtree(work)

    # Give both sides the same file name, so that generated names agree
    for side, source in (("gold", original), ("gate", mutated)):
        folder = work / side
        folder.mkdir(parents=True)
        shutil.copy(source, folder / "unit.v")
        print(f"prove: {mutant}: reading the {side} side", flush=True)
        code = run([yosys, "-q", "-p", netlist_script(config, "unit.v", side)], folder,
                   work / f"{side}.log")
        if code != 0:
            print(f"prove: {mutant}: reading the {side} side failed, see {work / side}.log")
            return 1

    # Match by name, leave the named registers unmatched, prove by induction
    blacklist = work / "unmatched.txt"
    blacklist.write_text("".join(f"{n}\n" for n in words(config["unmatched"])))
    depth = int(config["depth"] or 2)
    script = ("read_rtlil gold.il; read_rtlil gate.il; "
              f"equiv_make -blacklist {blacklist.name} gold gate equiv; hierarchy -top equiv; "
              "async2sync; opt_merge -share_all; opt_clean; "
              f"equiv_simple -seq 2; equiv_induct -seq {depth}; equiv_status -assert")
    print(f"prove: {mutant}: proving by induction over {depth} cycles", flush=True)
    code = run([yosys, "-p", script], work, work / "equiv.log")
    if code != 0:
        print(f"prove: {mutant}: not proved, see {work / 'equiv.log'}")
        return 1
    print(f"prove: {mutant}: equivalent", flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant", help="mutant id, with its settings in dv/mutants/proofs/ID.cfg")
    parser.add_argument("original", type=Path)
    parser.add_argument("mutated", type=Path)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()
    return prove(args.mutant, args.original.resolve(), args.mutated.resolve(),
                 args.work.resolve(), args.yosys)


if __name__ == "__main__":
    sys.exit(main())
