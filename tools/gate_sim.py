#!/usr/bin/env python3
"""Unit tests on synthesized netlists in poppy, from unknown register values."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import run_tests  # noqa: E402

CELL_GROUPS = ("SIMPLE", "AO", "OA", "INVBUF", "SEQ")


def log(text):
    print(f"gate-sim: {text}", flush=True)


def cell_models():
    folder = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = []
    for group in CELL_GROUPS:
        found = sorted(folder.glob(f"asap7sc7p5t_{group}_RVT_*.v"))
        if not found:
            sys.exit(f"gate-sim: no cell model for {group} in {folder}")
        models.append(found[0])
    return models


def rtl_parameters(source, module):
    """Parameters and their defaults as the RTL declares them."""
    text = Path(source).read_text()
    header = re.search(rf"module\s+{module}\s*#\((.*?)\)\s*\(", text, re.S)
    if not header:
        return []
    return re.findall(r"parameter\s+(\w+)\s*=\s*([^,\n)]+)", header.group(1))


def wrap(netlist, module, source, fixed, out_dir):
    """Rename the netlist's module and put a module of the RTL's name and parameters around it."""
    text = Path(netlist).read_text()
    gates = f"{module}_gates"
    text, count = re.subn(rf"^module {module}\s*\(", f"module {gates}(", text, flags=re.M)
    if count != 1:
        sys.exit(f"gate-sim: {netlist} holds no module {module}")
    header = re.search(rf"^module {gates}\((.*?)\);(.*?)^endmodule", text, re.S | re.M)
    ports = [p.strip() for p in header.group(1).split(",")]
    declarations = re.findall(r"^\s*((?:input|output|inout)\b[^;]*;)", header.group(2), re.M)
    params = rtl_parameters(source, module)
    lines = [f"// Netlist of {module}, with the parameters of its RTL around it", ""]
    if params:
        lines.append(f"module {module} #(")
        lines.append(",\n".join(f"    parameter {name} = {value.strip()}" for name, value in params))
        lines.append(f") ({', '.join(ports)});")
    else:
        lines.append(f"module {module} ({', '.join(ports)});")
    lines += [f"  {d}" for d in declarations]
    lines.append("")
    # Refuse parameters that the netlist was not built for
    if fixed:
        checks = " || ".join(f"({name} != {value})" for name, value in fixed.items())
        lines += ["  initial begin",
                  f"    if ({checks}) begin",
                  f'      $fatal(1, "{module}: the netlist was built for {fixed}");',
                  "    end",
                  "  end", ""]
    lines.append(f"  {gates} u_gates (")
    lines.append(",\n".join(f"      .{p}({p})" for p in ports))
    lines += ["  );", "endmodule", ""]
    net_path = out_dir / f"{gates}.v"
    net_path.write_text(text)
    wrapper = out_dir / f"{module}_wrapper.v"
    wrapper.write_text("\n".join(lines))
    return [net_path, wrapper]


def strip_bind(source, out_dir):
    """A copy of a checker file without its bind, which probes RTL registers."""
    text = (ROOT / source).read_text()
    cut = re.search(r"^bind\s", text, re.M)
    if not cut:
        sys.exit(f"gate-sim: {source} holds no bind")
    path = out_dir / Path(source).name
    path.write_text(text[:cut.start()])
    return str(path)


def file_list(unit_dir, replaced, out_dir, extra, rebind):
    """The unit's file list with its RTL in place of the netlist and the cell models added."""
    words = []
    for line in (unit_dir / "files.f").read_text().splitlines():
        word = line.split("//")[0].strip()
        if not word:
            continue
        if word.startswith("-y") or word.startswith("+libext"):
            continue
        if word.startswith("rtl/") and word.endswith(".v"):
            continue
        if word in replaced:
            continue
        if word in rebind:
            words.append(strip_bind(word, out_dir))
            words.append(rebind[word])
            continue
        words.append(word)
    tb = [w for w in words if w.endswith(f"tb_{unit_dir.name}.sv")]
    words = [w for w in words if w not in tb]
    words += [str(p) for p in cell_models()] + [str(p) for p in extra]
    path = out_dir / "files.f"
    path.write_text("\n".join(words) + "\n")
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", action="append", required=True,
                        help="UNIT:NETLIST:MODULE:SOURCE[:NAME=VALUE..], a unit test and the netlist of its design")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--drop", action="append", default=[], help="a file of the unit's list that binds into RTL")
    parser.add_argument("--rebind", action="append", default=[],
                        help="CHECKER=BIND: the checker without its own bind, and this bind in its place")
    args = parser.parse_args()
    out = Path(args.out).resolve()
    failed = []
    results = []
    for spec in args.test:
        unit, netlist, module, source, *fixed_words = spec.split(":")
        fixed = dict(word.split("=", 1) for word in fixed_words)
        unit_dir = ROOT / "dv" / "unit" / unit
        work = out / unit
        work.mkdir(parents=True, exist_ok=True)
        extra = wrap(netlist, module, source, fixed, work)
        rebind = dict(item.split("=", 1) for item in args.rebind)
        files = file_list(unit_dir, set(args.drop), work, extra, rebind)
        error = run_tests.prepare_unit(ROOT, unit, unit_dir, out / "prepared", args.timeout)
        if error:
            failed.append(f"{unit}: {error}")
            continue
        for seed, defines in run_tests.read_seeds(unit_dir / "seeds"):
            label = "_".join([str(seed)] + defines)
            log_path = work / f"seed_{label}.log"
            status_path = work / f"seed_{label}.status"
            status_path.unlink(missing_ok=True)
            command = ["poppy", "sim", "-nospecify", "--seed", str(seed), "--status", str(status_path),
                       "--status-ended", f"+build_dir={out / 'prepared' / unit}", "-f", str(files)]
            command += [f"+define+{define}" for define in defines]
            command += [str(unit_dir / f"tb_{unit}.sv"), "--top", f"tb_{unit}"]
            seed = " ".join([str(seed)] + defines)
            log(f"{unit} seed {seed} on {Path(netlist).name}")
            code = run_tests.run_command(command, ROOT, log_path, args.timeout)
            if code is None:
                state, detail = run_tests.TIMED_OUT, f"no end after {args.timeout} s"
            else:
                status_text = status_path.read_text() if status_path.is_file() else ""
                state, detail = run_tests.classify(None, code, log_path.read_text(errors="replace"),
                                                   status_text)
            results.append(f"{unit} seed {seed}: {state} {detail}".rstrip())
            log(results[-1] + f", see {log_path}")
            if state != run_tests.PASSED:
                failed.append(f"{unit} seed {seed}")
    (out / "summary.txt").write_text("\n".join(results) + "\n")
    if failed:
        log(f"failed: {', '.join(failed)}")
        sys.exit(1)
    log(f"{len(results)} gate-level runs passed")


if __name__ == "__main__":
    main()
