#!/usr/bin/env python3
"""Unit and top-level tests on synthesized netlists in poppy, from unknown register values."""

import argparse
import concurrent.futures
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


def top_ports(netlist, module):
    """Direction, width and name of each port of a module, read from its declarations."""
    ports = []
    inside = False
    with open(netlist) as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"^module {module}\s*\(", line) is not None
                continue
            match = re.match(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
            if match:
                direction, high, low, name = match.groups()
                width = int(high) - int(low) + 1 if high else 1
                ports.append((direction, width, name))
            elif ports and not re.match(r"^\s*(input|output|inout)\b", line):
                break
    if not ports:
        sys.exit(f"gate-sim: {netlist} declares no ports of {module}")
    return ports


def member_type(width):
    if width <= 8:
        return "CData"
    if width <= 16:
        return "SData"
    if width <= 32:
        return "IData"
    if width <= 64:
        return "QData"
    return f"VlWide<{(width + 31) // 32}>"


def pack_lines(ports, direction, vector, to_vector):
    """C++ lines that move ports of one direction between the bench and a packed vector."""
    lines = []
    offset = 0
    for port_direction, width, name in ports:
        if port_direction != direction:
            continue
        if width > 64:
            call = "put" if to_vector else "get"
            lines.append(f"  {call}({vector}, {offset}, {width}, design->{name}.data());")
        elif to_vector:
            lines.append(f"  {{ uint32_t words[2] = {{static_cast<uint32_t>(design->{name}), "
                         f"static_cast<uint32_t>(static_cast<uint64_t>(design->{name}) >> 32)}};")
            lines.append(f"    put({vector}, {offset}, {width}, words); }}")
        else:
            lines.append(f"  {{ uint32_t words[2] = {{0, 0}};")
            lines.append(f"    get({vector}, {offset}, {width}, words);")
            lines.append(f"    design->{name} = static_cast<{member_type(width)}>"
                         f"(words[0] | static_cast<uint64_t>(words[1]) << 32); }}")
        offset += width
    return lines, offset


def harness_sources(ports, out_dir):
    """The bench's view of the design's ports, and the calls that pass them to the simulator."""
    header = ["// Ports of dfc_top for the bench", "", "#ifndef VDFC_TOP_H", "#define VDFC_TOP_H", "",
              '#include "verilated.h"', "", "class Vdfc_top {", " public:",
              "  Vdfc_top(VerilatedContext* context, const char* name);", "  void eval();",
              "  void final() {}", ""]
    header += [f"  {member_type(width)} {name};" for _, width, name in ports]
    header += ["};", "", "#endif", ""]
    (out_dir / "Vdfc_top.h").write_text("\n".join(header))

    inputs, input_width = pack_lines(ports, "input", "inputs", True)
    outputs, output_width = pack_lines(ports, "output", "outputs", False)
    glue = f"""// Bench run beside the simulator

#include <stdlib.h>
#include <ucontext.h>
#include <unistd.h>

#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "Vdfc_top.h"

typedef uint32_t svBitVecVal;

int dfc_harness_main(int argc, char** argv);

namespace {{

ucontext_t simulator;
ucontext_t bench;
std::vector<char> stack(256u << 20);
Vdfc_top* design = nullptr;
bool ended = false;
bool failed = false;
bool in_bench = false;
int status = 1;
std::vector<std::string> words;
std::vector<char*> arguments;

void put(svBitVecVal* vector, int offset, int width, const uint32_t* words) {{
  for (int bit = 0; bit < width; ++bit) {{
    const int at = offset + bit;
    const uint32_t value = words[bit / 32] >> (bit % 32) & 1u;
    vector[at / 32] = (vector[at / 32] & ~(1u << (at % 32))) | value << (at % 32);
  }}
}}

void get(const svBitVecVal* vector, int offset, int width, uint32_t* words) {{
  for (int bit = 0; bit < width; ++bit) {{
    const int at = offset + bit;
    if (bit % 32 == 0) words[bit / 32] = 0;
    words[bit / 32] |= (vector[at / 32] >> (at % 32) & 1u) << (bit % 32);
  }}
}}

// End the process at once when the bench exits from its own stack, because
// the simulator's exit handlers cannot run there
void leave(int code, void*) {{
  if (!in_bench) return;
  std::fflush(stdout);
  _exit(code);
}}

void run_bench() {{
  status = dfc_harness_main(static_cast<int>(arguments.size()) - 1, arguments.data());
  std::fflush(stdout);
  ended = true;
}}

}}  // namespace

bool VerilatedContext::gotError() const {{ return failed; }}

Vdfc_top::Vdfc_top(VerilatedContext*, const char*) {{
  design = this;
}}

// Hand the inputs to the simulator and wait for its outputs
void Vdfc_top::eval() {{ swapcontext(&bench, &simulator); }}

extern "C" void dfc_gate_start(const char* test, long long seed) {{
  words = {{"harness", std::string("+test=") + test, "+seed=" + std::to_string(seed)}};
  for (std::string& word : words) arguments.push_back(&word[0]);
  arguments.push_back(nullptr);
  getcontext(&bench);
  bench.uc_stack.ss_sp = stack.data();
  bench.uc_stack.ss_size = stack.size();
  bench.uc_link = &simulator;
  makecontext(&bench, run_bench, 0);
  on_exit(leave, nullptr);
}}

// Run the bench up to its next evaluation; 0 once the test has ended
extern "C" int dfc_gate_next(svBitVecVal* inputs) {{
  in_bench = true;
  swapcontext(&simulator, &bench);
  in_bench = false;
  std::fflush(stdout);
  if (ended) return 0;
{chr(10).join(inputs)}
  return 1;
}}

extern "C" void dfc_gate_outputs(const svBitVecVal* outputs) {{
{chr(10).join(outputs)}
}}

extern "C" void dfc_gate_error() {{ failed = true; }}

extern "C" int dfc_gate_status() {{ return status; }}
"""
    (out_dir / "gate_harness.cpp").write_text(glue)
    return input_width, output_width


def qualifier(name, outputs):
    """The valid that qualifies a data output, if the design has one."""
    for data, valid in (("tdata", "tvalid"), ("rdata", "rvalid"), ("rresp", "rvalid"), ("bresp", "bvalid")):
        if name.endswith(data) and name[:-len(data)] + valid in outputs:
            return name[:-len(data)] + valid
    return None


def top_testbench(ports, input_width, output_width, resets, out_dir):
    """A testbench that runs the bench's evaluations on the netlist and checks for unknown outputs."""
    outputs = {name for direction, _, name in ports if direction == "output"}
    lines = ["// Top-level bench on a netlist", "", "module tb_gate_top;", "",
             '  import "DPI-C" context function void dfc_gate_start(input string test, input longint seed);',
             f'  import "DPI-C" context function int dfc_gate_next(output bit [{input_width - 1}:0] inputs);',
             f'  import "DPI-C" function void dfc_gate_outputs(input bit [{output_width - 1}:0] outputs);',
             '  import "DPI-C" function void dfc_gate_error();',
             '  import "DPI-C" function int dfc_gate_status();', ""]
    for direction, width, name in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} {'' if width == 1 else f'[{width - 1}:0] '}{name};")
    lines += ["", "  dfc_top dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines += ["  );", "", f"  bit [{input_width - 1}:0] inputs;", "  string test;", "  longint seed;",
              "  int evaluations;", "  int unknowns;", "  int status;"]
    lines += [f"  bit {instance}_reset_seen;" for instance in resets]
    lines += ["", "  // Report an unknown output once the instance has left its first reset",
              "  function automatic void unknown(string name, string side);",
              "    unknowns++;",
              "    dfc_gate_error();",
              '    $error("%s is unknown in evaluation %0d, after the %s reset", name, evaluations, side);',
              "  endfunction", ""]
    lines.append("  task automatic check_outputs;")
    for instance, reset in resets.items():
        lines.append(f"    if ({reset} === 1'b1) {instance}_reset_seen = 1;")
        checked = f"{instance}_reset_seen && por === 1'b0 && {reset} === 1'b0"
        for direction, _, name in ports:
            if direction != "output" or not (name.startswith(f"{instance}_") or f"_{instance}_" in name):
                continue
            if name.endswith(("valid", "ready", "irq")):
                lines.append(f'    assert (!({checked}) || !$isunknown({name})) else unknown("{name}", "{instance}");')
            elif qualifier(name, outputs):
                valid = qualifier(name, outputs)
                lines.append(f"    assert (!({checked} && {valid} === 1'b1) || !$isunknown({name}))")
                lines.append(f'      else unknown("{name}", "{instance}");')
    lines += ["  endtask", ""]
    lines += ["  initial begin", '    if (!$value$plusargs("test=%s", test)) test = "smoke";',
              '    if (!$value$plusargs("seed=%d", seed)) seed = 1;',
              "    dfc_gate_start(test, seed);",
              "    while (dfc_gate_next(inputs)) begin"]
    offset = 0
    for direction, width, name in ports:
        if direction == "input":
            lines.append(f"      {name} = inputs[{offset} +: {width}];")
            offset += width
    lines += ["      #1;", "      check_outputs();"]
    packed = [name for direction, _, name in ports if direction == "output"]
    lines.append(f"      dfc_gate_outputs({{{', '.join(reversed(packed))}}});")
    lines += ["      evaluations++;",
              "      if (evaluations % 2000 == 0) $display(\"gate-sim: %0d evaluations\", evaluations);",
              "    end",
              "    status = dfc_gate_status();",
              '    $display("gate-sim: %s seed %0d ended after %0d evaluations, bench status %0d, %0d unknown outputs",',
              "             test, seed, evaluations, status, unknowns);",
              "    if (status != 0 || unknowns != 0) $fatal(1, \"gate-sim: %s failed on the netlist\", test);",
              "    $finish;", "  end", "", "endmodule", ""]
    (out_dir / "tb_gate_top.sv").write_text("\n".join(lines))


def run_top_test(args, out, spec):
    """A top-level test of the bench on the netlist of dfc_top, from unknown values."""
    test, seed = spec.split(":")
    work = out / "top"
    work.mkdir(parents=True, exist_ok=True)
    netlist = Path(args.top_netlist).resolve()
    ports = top_ports(netlist, "dfc_top")
    input_width, output_width = harness_sources(ports, work)
    names = {name for _, _, name in ports}
    resets = {instance: f"{instance}_rst" for instance in ("rx", "tx") if f"{instance}_rst" in names}
    top_testbench(ports, input_width, output_width, resets, work)

    # Build the bench as a library beside the simulator
    library = work / "libdfc_gate_harness.so"
    flags = ["-I", str(work), "-I", str(ROOT / "dv" / "gate" / "harness")] + args.harness_flags.split() + ["-fPIC"]
    sources = [str(ROOT / source) for source in args.harness_sources.split()] + [str(work / "gate_harness.cpp")]

    def compile_one(source):
        target = work / (Path(source).stem + ".o")
        extra = ["-Dmain=dfc_harness_main"] if Path(source).name == "main.cpp" else []
        log(f"compiling {Path(source).name}")
        code = subprocess.call(["g++", "-c", "-o", str(target)] + flags + extra + [source], cwd=ROOT)
        return str(target) if code == 0 else None

    with concurrent.futures.ThreadPoolExecutor(max_workers=4) as pool:
        objects = list(pool.map(compile_one, sources))
    if None in objects:
        broken = [Path(source).name for source, target in zip(sources, objects) if target is None]
        return [f"top {test}: the bench did not compile ({', '.join(broken)})"], []
    if subprocess.call(["g++", "-shared", "-o", str(library)] + [str(o) for o in objects]) != 0:
        return [f"top {test}: the bench did not link"], []

    files = work / "files.f"
    files.write_text("\n".join([str(p) for p in cell_models()]
                               + [str(p) for p in sorted((ROOT / "dv" / "models").glob("fake*.v"))]
                               + [str(netlist)]) + "\n")
    log_path = work / f"{test}_seed_{seed}.log"
    status_path = work / f"{test}_seed_{seed}.status"
    status_path.unlink(missing_ok=True)
    command = ["/usr/bin/time", "-v", "-o", str(work / f"{test}_seed_{seed}.time"),
               "poppy", "sim", "-nospecify", "--seed", seed, "--status", str(status_path), "--status-ended",
               "-sv_lib", str(library.with_suffix("")), f"+test={test}", f"+seed={seed}",
               "-f", str(files), str(work / "tb_gate_top.sv"), "--top", "tb_gate_top"]
    log(f"top {test} seed {seed} on {netlist.name}, log in {log_path}")
    code = run_tests.run_command(command, ROOT, log_path, args.timeout)
    if code is None:
        state, detail = run_tests.TIMED_OUT, f"no end after {args.timeout} s"
    else:
        status_text = status_path.read_text() if status_path.is_file() else ""
        state, detail = run_tests.classify(None, code, log_path.read_text(errors="replace"), status_text)
    result = f"top {test} seed {seed}: {state} {detail}".rstrip()
    log(result + f", see {log_path}")
    return ([] if state == run_tests.PASSED else [f"top {test} seed {seed}"]), [result]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", action="append", default=[],
                        help="UNIT:NETLIST:MODULE:SOURCE[:NAME=VALUE..], a unit test and the netlist of its design")
    parser.add_argument("--top-test", action="append", default=[], help="TEST:SEED, a test of the top-level bench")
    parser.add_argument("--top-netlist", help="netlist of dfc_top with everything below it")
    parser.add_argument("--harness-sources", default="", help="C++ sources of the top-level bench and its model")
    parser.add_argument("--harness-flags", default="", help="compiler flags of the top-level bench")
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
    for spec in args.top_test:
        if not args.top_netlist or not Path(args.top_netlist).is_file():
            failed.append(f"top {spec}: no netlist of dfc_top at {args.top_netlist}")
            log(failed[-1])
            continue
        top_failed, top_results = run_top_test(args, out, spec)
        failed += top_failed
        results += top_results
    (out / "summary.txt").write_text("\n".join(results) + "\n")
    if failed:
        log(f"failed: {', '.join(failed)}")
        sys.exit(1)
    log(f"{len(results)} gate-level runs passed")


if __name__ == "__main__":
    main()
