#!/usr/bin/env python3
"""RTL lint with Verilator and slang, and a format check with Verible."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
WAIVERS = ROOT / "dv/scripts/lint.vlt"
SLANG_WAIVERS = ROOT / "dv/scripts/slang_waivers.txt"
LEVELS = ROOT / "pnr/levels.txt"


def slang_waiver_options():
    options = []
    for line in SLANG_WAIVERS.read_text().splitlines():
        option, _, reason = line.partition("#")
        option = option.strip()
        if not option:
            continue
        if not reason.strip():
            sys.exit(f"lint: slang waiver '{option}' has no reason")
        options.append(option)
    return options


def module_names(path):
    return re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)


def builds(models):
    """Shipped file lists, or every RTL module on its own until the top lands."""
    lists = sorted((ROOT / "rtl").glob("*.f"))
    if lists:
        return [(f.stem, ["-f", str(f.relative_to(ROOT))] + models) for f in lists]

    # Find each module's children by file name, so one unit's fault stays its own
    folders = sorted({s.parent for s in (ROOT / "rtl").rglob("*.v")})
    folders += sorted({(ROOT / m).parent for m in models})
    search = ["+incdir+rtl/include"]
    for folder in folders:
        search += ["-y", str(folder.relative_to(ROOT))]
    result = []
    for source in sorted((ROOT / "rtl").rglob("*.v")):
        for name in module_names(source):
            result.append((name, search + [str(source.relative_to(ROOT))]))
    return result


def reduced_levels():
    """(level, module, parameters) of each container level at reduced sizes."""
    if not LEVELS.is_file():
        sys.exit(f"lint: {LEVELS.relative_to(ROOT)} is missing")
    levels = []
    for line in LEVELS.read_text().splitlines():
        words = line.split("#")[0].split()
        if len(words) < 4 or words[2] != "reduced":
            continue
        for word in words[4:]:
            if not re.match(r"^[A-Za-z_]\w*=\S+$", word):
                sys.exit(f"lint: bad parameter '{word}' in {LEVELS.relative_to(ROOT)}: {line}")
        levels.append((words[0], words[1], words[4:]))
    if not levels:
        sys.exit(f"lint: no reduced level in {LEVELS.relative_to(ROOT)}")
    return levels


def run(command, log):
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    output = result.stdout + result.stderr
    log.write_text(output)
    return result.returncode, output


def lint_verilator(top, files, log, parameters=()):
    command = ["verilator", "--lint-only", "-Wall", "--top-module", top, str(WAIVERS)]
    command += [f"-G{p}" for p in parameters] + files
    code, output = run(command, log)
    warnings = [l for l in output.splitlines() if l.startswith("%Warning") or l.startswith("%Error")]
    return code == 0 and not warnings, warnings


def lint_slang(top, files, log, parameters=()):
    command = ["slang", "--top", top, "-Wextra", "--libext", ".v"] + slang_waiver_options()
    for parameter in parameters:
        command += ["-G", parameter]
    command += files
    code, output = run(command, log)
    warnings = [l for l in output.splitlines() if ": warning:" in l or ": error:" in l]
    return code == 0 and not warnings, warnings


def format_check(build):
    """RTL files that the formatter would change, or that it could not read."""
    faults = []
    sources = sorted((ROOT / "rtl").rglob("*.v")) + sorted((ROOT / "rtl").rglob("*.vh"))
    for source in sources:
        name = source.relative_to(ROOT)
        try:
            result = subprocess.run(["verible-verilog-format", str(name)], cwd=ROOT,
                                    capture_output=True, text=True)
        except FileNotFoundError:
            return [f"{name}: verible-verilog-format not found"]
        if result.returncode != 0:
            faults.append(f"{name}: formatter exit {result.returncode}")
        elif result.stdout != source.read_text():
            faults.append(f"{name}: not as the formatter writes it")
    (build / "format.log").write_text("".join(f + "\n" for f in faults))
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/lint")
    parser.add_argument("--models", default="", help="macro models, space separated")
    args = parser.parse_args()

    build = Path(args.build)
    if not build.is_absolute():
        build = ROOT / build
    build.mkdir(parents=True, exist_ok=True)
    models = args.models.split()

    targets = [(top, top, files, []) for top, files in builds(models)]
    if not targets:
        print("lint: no RTL found")
        return 1

    # Lint each container level of the layout at its reduced sizes, from the list that the layout reads
    files = ["-f", "rtl/dfc_top.f"] + models
    for level, module, parameters in reduced_levels():
        targets.append((f"{module}:{level}", module, files, parameters))

    # Check every RTL file against the formatter
    failures = 0
    faults = format_check(build)
    print(f"lint: format    rtl/                     {'FAILED' if faults else 'ok'}", flush=True)
    if faults:
        failures += 1
        for line in faults[:20]:
            print(f"    {line}")

    for name, top, files, parameters in targets:
        for tool, check in (("verilator", lint_verilator), ("slang", lint_slang)):
            log = build / f"{name.replace(':', '.')}.{tool}.log"
            ok, warnings = check(top, files, log, parameters)
            print(f"lint: {tool:9} {name:24} {'ok' if ok else 'FAILED'}", flush=True)
            if not ok:
                failures += 1
                for line in warnings[:20] or [f"see {log}"]:
                    print(f"    {line}")
    print(f"lint: {len(targets)} tops, {failures} failed checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
