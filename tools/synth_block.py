#!/usr/bin/env python3
"""Hierarchical synthesis of the block with gatesyn."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

TOOLS = os.path.dirname(os.path.abspath(__file__))
BOX_LINE = re.compile(r"^// (\S+): (\w+)(?: #\((.*)\))?\s*$")
PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")
NUMBER = re.compile(r"^(\d+)'s?([hdbo])([0-9a-fA-F_]+)$")
MODULE_LINE = re.compile(r"^module (\S+?)\s*\(")


def log(text):
    print(f"synth-block: {text}", flush=True)


def load_blocks(path):
    blocks = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            name, module, kind = line[0], line[1], line[2]
            if kind not in ("macro", "unit"):
                sys.exit(f"synth-block: {path}: {name} has kind {kind}, not macro or unit")
            params = {}
            for word in line[3:]:
                key, value = word.split("=", 1)
                params[key] = int(value)
            blocks[name] = {"name": name, "module": module, "kind": kind, "params": params}
    return blocks


def parse_value(text):
    text = text.strip()
    match = NUMBER.match(text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        return int(match.group(3).replace("_", ""), base)
    return int(text)


def find_block(blocks, module, params):
    for block in blocks.values():
        if block["module"] == module and block["params"] == params:
            return block["name"]
    words = " ".join(f"{key}={value}" for key, value in sorted(params.items()))
    sys.exit(f"synth-block: no row in the block table for {module} {words}")


def children(blocks, unit_dir):
    """Map each black box of a block's netlist to the block row that builds it."""
    found = {}
    boxes = os.path.join(unit_dir, "ref.v.boxes")
    with open(boxes) as handle:
        for line in handle:
            match = BOX_LINE.match(line)
            if not match:
                continue
            box, module, text = match.groups()
            params = {}
            for key, value in PARAM.findall(text or ""):
                params[key] = parse_value(value)
            found[box] = find_block(blocks, module, params)
    # A box without parameters keeps its module name
    with open(boxes) as handle:
        for line in handle:
            match = MODULE_LINE.match(line)
            if match and match.group(1) not in found:
                module = match.group(1)
                found[module] = find_block(blocks, module, {})
    return found


def block_sources(blocks, block, sources):
    """The files that a block's own netlist depends on.

    These are the include files, the file of its module, the files of the
    modules it instantiates below it, and for each child block only the file
    that declares the child's ports.
    """
    defined = {}
    texts = {}
    for path in sources:
        if not path.endswith((".v", ".sv")) or "/include/" in path:
            continue
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", open(path).read(), flags=re.S)
        texts[path] = text
        for module in re.findall(r"^\s*module\s+(\w+)", text, re.M):
            defined[module] = path
    boxes = {other["module"] for other in blocks.values()} - {block["module"]}
    needed = [path for path in sources if "/include/" in path]
    queue = [block["module"]]
    seen = set()
    while queue:
        module = queue.pop(0)
        if module in seen or module not in defined:
            continue
        seen.add(module)
        path = defined[module]
        if path not in needed:
            needed.append(path)
        if module in boxes:
            continue
        words = set(re.findall(r"\b(\w+)\b", texts[path]))
        queue.extend(sorted(words & (set(defined) - seen)))
    return needed


def stamp(args, block, sources):
    digest = hashlib.sha256()
    for path in [args.sdc, os.path.join(TOOLS, "synth_unit.tcl")] + block_sources(args.blocks_table, block, sources):
        digest.update(path.encode())
        with open(path, "rb") as handle:
            digest.update(handle.read())
    digest.update(json.dumps(block, sort_keys=True).encode())
    return digest.hexdigest()


def read_sources(file_list):
    sources = []
    with open(file_list) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                for folder in line.split("+")[2:]:
                    if folder:
                        for name in sorted(os.listdir(folder)):
                            sources.append(os.path.join(folder, name))
            elif not line.startswith("+") and not line.startswith("-"):
                sources.append(line)
    return sources


def synthesize(args, blocks, name, sources):
    block = blocks[name]
    unit_dir = os.path.join(args.out, "units", name)
    os.makedirs(unit_dir, exist_ok=True)
    key = stamp(args, block, sources)
    stamp_path = os.path.join(unit_dir, "stamp")
    if args.reuse and os.path.exists(os.path.join(unit_dir, "net.v")):
        log(f"{name}: the netlist at hand is used, whatever its sources")
        return
    if os.path.exists(stamp_path) and open(stamp_path).read() == key:
        log(f"{name} is up to date")
        return
    if os.path.exists(stamp_path):
        os.remove(stamp_path)
    params = " ".join(f"{k}={v}" for k, v in block["params"].items())
    boxes = " ".join(sorted({b["module"] for b in blocks.values()}))
    log(f"{name}: {block['module']} {params}")
    start = time.time()
    command = ["/usr/bin/time", "-v", "-o", os.path.join(unit_dir, "time.txt"),
               "gatesyn", os.path.join(TOOLS, "synth_unit.tcl"), block["module"], args.file_list,
               args.sdc, unit_dir, str(args.threads), params, boxes]
    status = run_logged(command, os.path.join(unit_dir, "synth.log"), limit=args.mem_limit * 1e9)
    peak = peak_memory(unit_dir)
    log(f"{name} took {time.time() - start:.0f} s, peak {peak / 1e9:.2f} GB")
    if status != 0:
        sys.exit(f"synth-block: {name} failed, see {unit_dir}/synth.log")
    with open(stamp_path, "w") as handle:
        handle.write(key)


def peak_memory(unit_dir):
    return peak_memory_file(os.path.join(unit_dir, "time.txt"))


def peak_memory_file(path):
    try:
        with open(path) as handle:
            for line in handle:
                if "Maximum resident set size" in line:
                    return int(line.split(":")[1]) * 1000
    except OSError:
        pass
    return 0


def rename(args, blocks, name):
    """Write the block's netlist under its own module name, its boxes named as blocks."""
    unit_dir = os.path.join(args.out, "units", name)
    mapping = children(blocks, unit_dir)
    module = blocks[name]["module"]
    text = open(os.path.join(unit_dir, "net.v")).read()
    defined = re.findall(r"^module (\S+?)\s*\(", text, re.M)
    names = {module: name}
    for other in defined:
        if other != module:
            names[other] = f"{name}__{other}"
    names.update(mapping)

    def swap(match):
        return match.group(1) + names.get(match.group(2), match.group(2)) + match.group(3)

    text = re.sub(r"^(module )(\S+?)(\s*\()", swap, text, flags=re.M)
    text = re.sub(r"^(\s+)([A-Za-z_]\w*)(\s+(?:#\(|\\|[A-Za-z_]))", swap, text, flags=re.M)
    path = os.path.join(unit_dir, f"{name}.v")
    with open(path + ".part", "w") as handle:
        handle.write(text)
    os.replace(path + ".part", path)
    return sorted(set(mapping.values()))


def walk(args, blocks, top, sources):
    """Synthesize top down, so that each parent names the parameters of its children.

    The blocks of one level are independent, so up to --jobs of them run at
    once.
    """
    tree = {}
    level = [top]
    while level:
        level = [name for name in dict.fromkeys(level) if name not in tree]
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for future in [pool.submit(synthesize, args, blocks, name, sources) for name in level]:
                future.result()
        following = []
        for name in level:
            tree[name] = rename(args, blocks, name)
            following.extend(tree[name])
        level = following
    return tree


def descendants(tree, name, stop_at_macros, blocks):
    found = []
    for child in tree[name]:
        if stop_at_macros and blocks[child]["kind"] == "macro":
            continue
        found.append(child)
        found.extend(descendants(tree, child, stop_at_macros, blocks))
    return list(dict.fromkeys(found))


def stitch(args, blocks, tree):
    """Write each macro with its units, and each macro with all below it."""
    folder = os.path.join(args.out, "netlists")
    os.makedirs(folder, exist_ok=True)
    for name in tree:
        if blocks[name]["kind"] != "macro":
            continue
        for suffix, stop in (("_full", False), ("", True)):
            parts = [name] + descendants(tree, name, stop, blocks)
            path = os.path.join(folder, f"{name}{suffix}.v")
            with open(path + ".part", "w") as output:
                for part in reversed(parts):
                    with open(os.path.join(args.out, "units", part, f"{part}.v")) as handle:
                        output.write(handle.read())
            os.replace(path + ".part", path)
        log(f"{name}: netlists/{name}.v holds {', '.join(parts[1:]) or 'nothing below'}")
    with open(os.path.join(args.out, "tree.json"), "w") as handle:
        json.dump(tree, handle, indent=1)


def load_models(path):
    """Blocks whose parents are timed with their extracted models."""
    models = {}
    if not os.path.exists(path):
        return models
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                models[words[0]] = [word for word in words[1:] if word != "router"]
    return models


def router_levels(path):
    """Blocks that are timed with the router's timer, marked router in the models table."""
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split()[0] for line in handle
                if "router" in line.split("#", 1)[0].split()[1:]}


def instance_paths(args, tree, top):
    """The instance path of every block below top."""
    paths = {"": top}

    def visit(name, prefix):
        text = open(os.path.join(args.out, "units", name, f"{name}.v")).read()
        for child in tree.get(name, []):
            pattern = rf"^\s+{re.escape(child)}\s+(\\\S+|\w+)\s*\("
            for instance in re.findall(pattern, text, re.M):
                path = prefix + instance.lstrip("\\")
                paths[path] = child
                visit(child, path + ".")

    visit(top, "")
    return paths


def owner(paths, point):
    """The instance path of the innermost block that holds a timing point."""
    best = ""
    for path in paths:
        if path and point.startswith(path + ".") and len(path) > len(best):
            best = path
    return best


def post_order(tree, name, seen):
    order = []
    if name in seen:
        return order
    seen.add(name)
    for child in tree[name]:
        order.extend(post_order(tree, child, seen))
    order.append(name)
    return order


def tree_rss(root):
    """Resident memory of a process and all its descendants, in bytes."""
    parents = {}
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                with open(f"/proc/{entry}/stat") as handle:
                    parents[int(entry)] = int(handle.read().rsplit(")", 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                pass
    members = {root}
    grown = True
    while grown:
        grown = False
        for pid, parent in parents.items():
            if parent in members and pid not in members:
                members.add(pid)
                grown = True
    total = 0
    for pid in members:
        try:
            with open(f"/proc/{pid}/status") as handle:
                for line in handle:
                    if line.startswith("VmRSS:"):
                        total += int(line.split()[1]) * 1024
        except OSError:
            pass
    return total


def run_logged(command, log_path, env=None, limit=None):
    """Run with output to a file. A run that grows past the memory limit is stopped."""
    with open(log_path, "w") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT, env=env)
        while True:
            try:
                return process.wait(timeout=10)
            except subprocess.TimeoutExpired:
                pass
            if limit and tree_rss(process.pid) > limit:
                output.write(f"\nsynth-block: stopped above the memory limit of {limit / 1e9:.1f} GB\n")
                output.flush()
                for pid in sorted(descendant_pids(process.pid), reverse=True):
                    try:
                        os.kill(pid, 9)
                    except OSError:
                        pass
                process.kill()
                process.wait()
                return -9


def descendant_pids(root):
    found = []
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        pid = int(entry)
        walk_pid = pid
        for _ in range(32):
            try:
                with open(f"/proc/{walk_pid}/stat") as handle:
                    walk_pid = int(handle.read().rsplit(")", 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                break
            if walk_pid == root:
                found.append(pid)
                break
            if walk_pid <= 1:
                break
    return found


def block_model(args, blocks, tree, name, models_dir):
    """Extract the timing model of a block from its whole netlist.

    A block that is itself timed with the models of its own children is
    modelled from the netlist with those models in place.
    """
    os.makedirs(models_dir, exist_ok=True)
    lib = os.path.join(models_dir, f"{name}.lib")
    below = [m for m in load_models(args.models).get(name, []) if m in descendants(tree, name, False, blocks)]
    below_libs = [block_model(args, blocks, tree, m, models_dir) for m in below]
    if below:
        netlist = write_timing_netlist(args, tree, name, below,
                                       os.path.join(args.out, "netlists", f"{name}_timing.v"))
    else:
        netlist = [os.path.join(args.out, "netlists", f"{name}_full.v")]
    digest = hashlib.sha256()
    for path in netlist + below_libs:
        with open(path, "rb") as handle:
            digest.update(handle.read())
    key = digest.hexdigest()
    key_path = lib + ".key"
    if os.path.exists(lib) and os.path.exists(key_path) and open(key_path).read() == key:
        log(f"{name}: its timing model is up to date")
        return lib
    env = dict(os.environ, MODEL_TOP=name, MODEL_NETLIST=" ".join(netlist), MODEL_SDC=args.model_sdc,
               MODEL_LIB=lib + ".part", MODEL_BELOW=" ".join(below_libs))
    how = f" with the models of {', '.join(below)}" if below else ""
    log(f"{name}: extracting its timing model{how}")
    start = time.time()
    status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(models_dir, f"{name}.time"),
                         "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                         os.path.join(TOOLS, "block_model.tcl")],
                        os.path.join(models_dir, f"{name}.log"), env, limit=args.mem_limit * 1e9)
    if status != 0 or not os.path.exists(lib + ".part"):
        sys.exit(f"synth-block: the model of {name} failed, see {models_dir}/{name}.log")
    os.replace(lib + ".part", lib)
    with open(key_path, "w") as handle:
        handle.write(key)
    log(f"{name}: model written in {time.time() - start:.0f} s, peak {peak_memory_file(os.path.join(models_dir, f'{name}.time')) / 1e9:.2f} GB")
    return lib


def build_models(args, blocks, tree, names, models_dir):
    """Extract the models of several blocks, up to --jobs at once.

    The models that these blocks are extracted with come first, one at a
    time, so that no two runs write the same model.
    """
    table = load_models(args.models)
    below = []
    for name in names:
        below += [m for m in table.get(name, []) if m in descendants(tree, name, False, blocks)]
    for name in dict.fromkeys(below):
        block_model(args, blocks, tree, name, models_dir)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(block_model, args, blocks, tree, name, models_dir) for name in dict.fromkeys(names)]
        return [future.result() for future in futures]


def parse_misses(path):
    """Every missed endpoint with the start of its worst path."""
    misses = []
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^Endpoint (\S+), slack (\S+), from (\S+)", line)
            if match:
                misses.append((match.group(3), match.group(1), float(match.group(2))))
    return misses


def write_timing_netlist(args, tree, name, use, netlist):
    """The netlist files of a block with its modelled children left as cells.

    Each module goes in a file of its own, because the netlist reader takes a
    very large single file through its slow path. A module that two children
    of the block share is written once for each, renamed in the second.
    """
    folder = netlist[:-2]
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    emitted = set()
    files = []
    for child in tree[name]:
        if child in use or child in emitted:
            continue
        subtree = []
        stack = [child]
        while stack:
            part = stack.pop(0)
            if part in use or part in subtree:
                continue
            subtree.append(part)
            stack.extend(tree[part])
        renames = {part: f"{part}__{child}" for part in subtree if part in emitted}
        for part in reversed(subtree):
            source = os.path.join(args.out, "units", part, f"{part}.v")
            if not renames:
                files.append(source)
            else:
                text = open(source).read()
                for old, new in renames.items():
                    text = re.sub(rf"^(module |\s+){re.escape(old)}(\s*\(|\s+(?:\\|[A-Za-z_]))",
                                  lambda m, new=new: m.group(1) + new + m.group(2), text, flags=re.M)
                path = os.path.join(folder, f"{renames.get(part, part)}.v")
                with open(path, "w") as output:
                    output.write(text)
                files.append(path)
            emitted.add(part)
        if renames:
            log(f"{name}: {len(renames)} modules of {child} renamed for the timing netlist")
    files.append(os.path.join(args.out, "units", name, f"{name}.v"))
    return files


def time_blocks(args, blocks, tree, top):
    models = load_models(args.models)
    models_dir = os.path.join(args.out, "models")
    results = {}
    for name in post_order(tree, top, set()):
        if blocks[name]["kind"] != "macro":
            continue
        if args.levels and name not in args.levels.split(","):
            continue
        use = [m for m in models.get(name, []) if m in descendants(tree, name, False, blocks)]
        libs = build_models(args, blocks, tree, use, models_dir)
        if use:
            netlist = " ".join(write_timing_netlist(
                args, tree, name, use, os.path.join(args.out, "netlists", f"{name}_timing.v")))
        else:
            netlist = os.path.join(args.out, "netlists", f"{name}_full.v")
        out_dir = os.path.join(args.out, "timing", name)
        os.makedirs(out_dir, exist_ok=True)
        how = f" with the models of {', '.join(use)}" if use else ""
        log(f"{name}: timing the stitched netlist{how}")
        start = time.time()
        for stale in ("wns.rpt", "worst_path.rpt", "misses.rpt", "power.rpt", "paths_missed.txt"):
            if os.path.exists(os.path.join(out_dir, stale)):
                os.remove(os.path.join(out_dir, stale))
        if name in router_levels(args.models):
            log(f"{name}: timed with the router's timer, without wires")
            env = dict(os.environ, ROUTER_TOP=name, ROUTER_NETLIST=netlist, ROUTER_SDC=args.sdc,
                       ROUTER_OUT=out_dir, ROUTER_MODELS=" ".join(libs))
            status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(out_dir, "time.txt"),
                                 "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                                 os.path.join(TOOLS, "time_block_router.tcl")],
                                os.path.join(out_dir, "time.log"), env, limit=args.mem_limit * 1e9)
        else:
            status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(out_dir, "time.txt"),
                                 "gatesyn", os.path.join(TOOLS, "time_block.tcl"), name, netlist, args.sdc,
                                 out_dir, str(args.threads), " ".join(libs)],
                                os.path.join(out_dir, "time.log"), limit=args.mem_limit * 1e9)
        peak = peak_memory(out_dir)
        if status != 0:
            log(f"timing {name} FAILED after {time.time() - start:.0f} s (exit {status}), "
                f"see {out_dir}/time.log")
            results[name] = {"failed": True}
            continue
        paths = instance_paths(args, tree, name)
        misses = parse_misses(os.path.join(out_dir, "misses.rpt"))
        lines = []
        groups = {}
        crossing = 0
        for start_point, end_point, slack in misses:
            start_owner = owner(paths, start_point)
            end_owner = owner(paths, end_point)
            kind = "inter-unit" if start_owner != end_owner else "in-unit"
            crossing += kind == "inter-unit"
            key = (kind, paths[start_owner], paths[end_owner])
            worst = groups.get(key, (0, 0.0, "", ""))
            groups[key] = (worst[0] + 1, min(worst[1], slack),
                           start_point if slack <= worst[1] else worst[2],
                           end_point if slack <= worst[1] else worst[3])
            lines.append(f"{slack:10.1f}  {kind:10s}  {paths[start_owner]:18s} {start_point}  ->  "
                         f"{paths[end_owner]:18s} {end_point}")
        with open(os.path.join(out_dir, "paths_missed.txt"), "w") as handle:
            handle.write(f"# {name}: {len(misses)} missed endpoints, {crossing} between blocks{how}\n")
            handle.write("# by start and end block: kind, start, end, endpoints, worst slack, worst path\n")
            for key, (count, worst, start_point, end_point) in sorted(groups.items(), key=lambda i: i[1][1]):
                handle.write(f"#   {key[0]:10s} {key[1]:18s} {key[2]:18s} {count:6d} {worst:9.1f}  "
                             f"{start_point} -> {end_point}\n")
            handle.write("\n".join(lines) + ("\n" if lines else ""))
        results[name] = {"models": use, "peak": peak, "misses": len(misses), "inter_unit": crossing}
        log(f"{name}: {len(misses)} missed endpoints, {crossing} between blocks, "
            f"{time.time() - start:.0f} s, peak {peak / 1e9:.2f} GB; see timing/{name}")
    return results


def model_lef(lib, lef):
    """An abstract for a block model, so that the router can link it unplaced.

    The pins carry no real place: the netlist is buffered and timed without
    placement, where only the pins' names and directions count.
    """
    text = open(lib).read()
    cell = re.search(r'cell \("?(\w+)"?\)', text).group(1)
    area = float(re.search(r"area : ([0-9.]+);", text).group(1))
    side = max(1.0, round(area ** 0.5, 3))
    pins = re.findall(r'pin ?\("([^"]+)"\) \{\s*direction : (\w+);', text)
    lines = ["VERSION 5.8 ;", "BUSBITCHARS \"[]\" ;", "DIVIDERCHAR \"/\" ;", "",
             f"MACRO {cell}", "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", f"  SIZE {side} BY {side} ;"]
    for name, direction in pins:
        lines += [f"  PIN {name}", f"    DIRECTION {direction.upper()} ;", "    USE SIGNAL ;",
                  "    PORT", "      LAYER M4 ;", "        RECT 0 0 0.024 0.024 ;", "    END", f"  END {name}"]
    lines += [f"END {cell}", "", "END LIBRARY", ""]
    with open(lef, "w") as handle:
        handle.write("\n".join(lines))
    return lef


def repair_blocks(args, blocks, tree, top):
    """Time each macro with the router before and after buffering its own nets.

    The macros below a level are placed in it as hard blocks, so each level
    is buffered with their models and the nets inside them are left to the
    level below.
    """
    models_dir = os.path.join(args.out, "models")
    results = {}
    for name in post_order(tree, top, set()):
        if blocks[name]["kind"] != "macro":
            continue
        if args.levels and name not in args.levels.split(","):
            continue
        use = [child for child in tree[name] if blocks[child]["kind"] == "macro"]
        if use and own_cells(args, name)["cells"] == 0 and all(blocks[c]["kind"] == "macro" for c in tree[name]):
            log(f"{name}: holds no cells of its own besides its blocks, so nothing is buffered")
            continue
        libs = build_models(args, blocks, tree, use, models_dir)
        lefs = [model_lef(lib, lib[:-4] + ".lef") for lib in libs]
        if use:
            netlist = write_timing_netlist(args, tree, name, use,
                                           os.path.join(args.out, "netlists", f"{name}_timing.v"))
        else:
            netlist = [os.path.join(args.out, "netlists", f"{name}_full.v")]
        out_dir = os.path.join(args.out, "timing", name, "repair")
        if os.path.exists(out_dir):
            shutil.rmtree(out_dir)
        os.makedirs(out_dir)
        how = f" with the models of {', '.join(use)}" if use else ""
        log(f"{name}: buffering and timing the stitched netlist in the router{how}")
        start = time.time()
        env = dict(os.environ, REPAIR_TOP=name, REPAIR_NETLIST=" ".join(netlist), REPAIR_SDC=args.sdc,
                   REPAIR_OUT=out_dir, REPAIR_MODELS=" ".join(libs), REPAIR_LEFS=" ".join(lefs))
        status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(out_dir, "time.txt"),
                             "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                             os.path.join(TOOLS, "repair_block.tcl")],
                            os.path.join(out_dir, "repair.log"), env, limit=args.mem_limit * 1e9)
        peak = peak_memory(out_dir)
        figures = {}
        for when in ("before", "after"):
            try:
                for line in open(os.path.join(out_dir, f"{when}_wns.rpt")):
                    if line.startswith("worst slack"):
                        figures[when] = float(line.split()[-1])
            except (OSError, ValueError):
                pass
        if status != 0 or len(figures) != 2:
            log(f"buffering {name} FAILED after {time.time() - start:.0f} s (exit {status}), "
                f"see {out_dir}/repair.log")
            results[name] = {"failed": True}
            continue
        log(f"{name}: router slack {figures['before']:.1f} ps as stitched, {figures['after']:.1f} ps "
            f"after buffering, {time.time() - start:.0f} s, peak {peak / 1e9:.2f} GB")

        # Time the buffered netlist again with the wires by fan-out of the stitched timing
        retime = os.path.join(out_dir, "synthesis")
        os.makedirs(retime)
        status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(retime, "time.txt"),
                             "gatesyn", os.path.join(TOOLS, "time_block.tcl"), name,
                             os.path.join(out_dir, "repaired.v"), args.sdc, retime, str(args.threads),
                             " ".join(libs)],
                            os.path.join(retime, "time.log"), limit=args.mem_limit * 1e9)
        timing = read_timing_dir(retime)
        if status != 0 or timing is None or timing[0] is None:
            log(f"timing the buffered {name} FAILED (exit {status}), see {retime}/time.log")
            results[name] = {"failed": True}
            continue
        figures["retimed"] = timing[0]
        with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
            handle.write(f"{name}{how}\n"
                         f"router, no wires: {figures['before']:.1f} ps as stitched, "
                         f"{figures['after']:.1f} ps after buffering\n"
                         f"synthesis, wires by fan-out: {timing[0]:.1f} ps after buffering, "
                         f"{timing[1]} -> {timing[2]}\n")
        results[name] = figures
        log(f"{name}: {timing[0]:.1f} ps after buffering with wires by fan-out, "
            f"{time.time() - start:.0f} s in all")
    return results


def equivalence(args, blocks, tree, top):
    """Prove each block's netlist against its RTL, child blocks compared at their pins."""
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "lib", "NLDM")
    libs = []
    for group in ("SIMPLE", "AO", "OA", "INVBUF", "SEQ"):
        found = sorted(f for f in os.listdir(lib_dir)
                       if f.startswith(f"asap7sc7p5t_{group}_RVT_SS_nldm_") and ".lib" in f)
        libs.append(os.path.join(lib_dir, found[0]))
    for macro in ("fakeram7_256x256", "fakeram7_256x32", "fakeregfile_128x64"):
        libs.append(os.path.join(lib_dir, f"{macro}.lib"))
    results = {}
    for name in post_order(tree, top, set()):
        if name in args.equiv_skip.split(","):
            continue
        if args.equiv_only and name not in args.equiv_only.split(","):
            continue
        unit_dir = os.path.join(args.out, "units", name)
        work = os.path.join(args.out, "equiv", name)
        inputs = os.path.join(work, "in")
        digest = hashlib.sha256()
        for part in ("ref.v", "net.v"):
            with open(os.path.join(unit_dir, part), "rb") as handle:
                digest.update(handle.read())
        key = digest.hexdigest()
        passed = os.path.join(args.out, "equiv", f"{name}.passed")
        if os.path.exists(passed) and open(passed).read().split("\n")[0] == key:
            verdict = open(passed).read().split("\n", 1)[1].strip()
            results[name] = ("pass", 0, 0, verdict)
            log(f"{name}: proved before for the same netlist and reference")
            continue
        if os.path.exists(work):
            shutil.rmtree(work)
        os.makedirs(inputs)
        for part in ("ref.v", "ref.v.boxes", "net.v"):
            shutil.copy(os.path.join(unit_dir, part), inputs)
        shutil.copytree(os.path.join(unit_dir, "stages"), os.path.join(inputs, "stages"))
        module = blocks[name]["module"]
        quoted = ", ".join(f"'{lib}'" for lib in libs)
        with open(os.path.join(work, "job.yaml"), "w") as job:
            job.write("input_paths:\n"
                      "  - ['in/ref.v', 'in/ref.v.boxes']\n"
                      "  - ['in/net.v', 'in/ref.v.boxes']\n"
                      f"verilog_design1_top: '{module}'\n"
                      f"verilog_design2_top: '{module}'\n"
                      f"liberty_files: [{quoted}]\n"
                      "mode: replace\n"
                      "golden_x: free\n"
                      "coarse_cells: true\n"
                      "clock: ['clk']\n"
                      "hints: ['in/stages']\n"
                      f"budget_wall_s: {args.equiv_wall}\n"
                      f"threads: {args.threads}\n")
        log(f"{name}: proving the netlist against the RTL")
        start = time.time()
        status = subprocess.call(["/usr/bin/time", "-v", "-o", "time.txt", "eqcheck", "--config", "job.yaml"],
                                 cwd=work, stdout=open(os.path.join(work, "eqcheck.log"), "w"),
                                 stderr=subprocess.STDOUT)
        verdict = ""
        for line in open(os.path.join(work, "eqcheck.log"), errors="replace"):
            if "Verdict:" in line:
                verdict = line.split("Verdict:", 1)[1].strip()
        word = "pass" if status == 0 else "FAIL"
        if status == 0:
            with open(passed, "w") as handle:
                handle.write(f"{key}\n{verdict}\n")
        results[name] = (word, status, round(time.time() - start), verdict)
        log(f"{name}: {word} (exit {status}) in {time.time() - start:.0f} s: {verdict[:120]}")
    with open(os.path.join(args.out, "equiv", f"summary_{top}.txt"), "w") as handle:
        for name, (word, status, seconds, verdict) in results.items():
            handle.write(f"{name:20s} {word:5s} exit {status}  {seconds:5d} s  {verdict}\n")
    failed = [name for name, result in results.items() if result[0] != "pass"]
    log(f"equivalence: {len(results) - len(failed)} of {len(results)} blocks proved"
        + (f", failed: {' '.join(failed)}" if failed else ""))
    return not failed


def own_cells(args, name):
    """Cells, flops, macros and area of a block without its child blocks."""
    counts = {"cells": 0, "flops": 0, "macros": 0, "area": 0.0, "macro_area": 0.0}
    with open(os.path.join(args.out, "units", name, "cells.rpt")) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 3 or not words[0].isdigit() or words[1] == "-":
                continue
            count, area, cell = int(words[0]), float(words[1]), words[2]
            if cell == "cells" or cell.startswith("dfc_"):
                continue
            counts["cells"] += count
            counts["area"] += area
            if cell.startswith("DFF") or cell.startswith("ASYNC_DFF"):
                counts["flops"] += count
            if cell.startswith("fakeram") or cell.startswith("fakeregfile"):
                counts["macros"] += count
                counts["macro_area"] += area
    return counts


def child_counts(args, tree, name):
    text = open(os.path.join(args.out, "units", name, f"{name}.v")).read()
    found = {}
    for child in tree[name]:
        found[child] = len(re.findall(rf"^\s+{re.escape(child)}\s+(?:\\\S+|\w+)\s*\(", text, re.M))
    return found


def total_cells(args, tree, name, memo):
    if name in memo:
        return memo[name]
    total = own_cells(args, name)
    for child, count in child_counts(args, tree, name).items():
        below = total_cells(args, tree, child, memo)
        for key in total:
            total[key] += count * below[key]
    memo[name] = total
    return total


def read_timing(args, name):
    return read_timing_dir(os.path.join(args.out, "timing", name))


def read_timing_dir(folder):
    slack, start, end = None, "", ""
    try:
        for line in open(os.path.join(folder, "wns.rpt")):
            if line.startswith("worst slack"):
                slack = float(line.split()[2])
        for line in open(os.path.join(folder, "worst_path.rpt")):
            match = re.match(r"^Endpoint (\S+),", line)
            if match:
                end = match.group(1)
            match = re.match(r"^Startpoint (\S+),", line)
            if match:
                start = match.group(1)
    except (OSError, ValueError, IndexError):
        return None
    return slack, start, end


def read_power(args, name):
    try:
        for line in open(os.path.join(args.out, "timing", name, "power.rpt")):
            words = line.split()
            if words and words[0] == "total":
                return float(words[-1])
    except (OSError, ValueError):
        pass
    return None


def summary(args, blocks, tree, top):
    """One table of every level, and the area of every unit."""
    memo = {}
    models = load_models(args.models)
    lines = ["Level table (slow corner, syn/dfc_top.sdc)", ""]
    lines.append(f"{'level':18s} {'cells':>10s} {'flops':>9s} {'macros':>7s} {'area um2':>11s} "
                 f"{'slack ps':>9s} {'buffered':>9s}  worst path")
    status = True
    for name in post_order(tree, top, set()):
        if blocks[name]["kind"] != "macro":
            continue
        total = total_cells(args, tree, name, memo)
        timing = read_timing(args, name)
        if timing is None or timing[0] is None:
            slack_text, path = "missing", "timing report missing"
            status = False
        else:
            slack_text = f"{timing[0]:.1f}"
            path = f"{timing[1]} -> {timing[2]}"
        used = [m for m in models.get(name, []) if m in descendants(tree, name, False, blocks)]
        if used:
            path += f" (timed with the models of {', '.join(used)})"

        # Take the slack after buffering, where the level has cells of its own to buffer
        buffered = read_timing_dir(os.path.join(args.out, "timing", name, "repair", "synthesis"))
        if buffered is not None and buffered[0] is not None:
            buffered_text = f"{buffered[0]:.1f}"
            path += f"; buffered: {buffered[1]} -> {buffered[2]}"
        elif own_cells(args, name)["cells"] == 0:
            buffered_text = "none"
        else:
            buffered_text = "missing"
            status = False
        lines.append(f"{name:18s} {total['cells']:10d} {total['flops']:9d} {total['macros']:7d} "
                     f"{total['area']:11.1f} {slack_text:>9s} {buffered_text:>9s}  {path}")
    lines += ["", "Unit table (each block once, without its child blocks)", ""]
    lines.append(f"{'unit':18s} {'cells':>10s} {'flops':>9s} {'macros':>7s} {'area um2':>11s} {'synth slack':>11s}")
    for name in post_order(tree, top, set()):
        own = own_cells(args, name)
        slack = ""
        for line in open(os.path.join(args.out, "units", name, "results.rpt")):
            if line.startswith("worst slack"):
                slack = line.split()[2]
        lines.append(f"{name:18s} {own['cells']:10d} {own['flops']:9d} {own['macros']:7d} "
                     f"{own['area']:11.1f} {slack:>11s}")
    segment = args.memory_block
    lines += ["", f"Area of {segment} in each level", ""]
    share_memo = {}

    def segment_area(name):
        if name in share_memo:
            return share_memo[name]
        if name == segment:
            value = own_cells(args, name)["area"]
        else:
            value = sum(count * segment_area(child) for child, count in child_counts(args, tree, name).items())
        share_memo[name] = value
        return value

    for name in post_order(tree, top, set()):
        if blocks[name]["kind"] == "macro" and name != segment:
            total = total_cells(args, tree, name, memo)["area"]
            lines.append(f"{name:18s} {segment_area(name):11.1f} of {total:11.1f} um2, "
                         f"{100 * segment_area(name) / total:5.1f} %")
    lines += ["", "Power without vectors at the clock of the constraints (W)", ""]
    power_memo = {}

    def level_power(name):
        """A level's own estimate, with that of each modelled block added for every instance."""
        if name in power_memo:
            return power_memo[name]
        if own_cells(args, name)["cells"] == 0 and blocks[name]["kind"] == "macro" and tree[name]:
            parts = [(count, level_power(child)) for child, count in child_counts(args, tree, name).items()]
            power_memo[name] = None if any(p is None for _, p in parts) else sum(c * p for c, p in parts)
            return power_memo[name]
        power = read_power(args, name)
        used = [m for m in models.get(name, []) if m in descendants(tree, name, False, blocks)]
        for model in used:
            model_power = level_power(model)
            if power is None or model_power is None:
                power = None
                break
            power += instances_below(args, tree, name, model, used) * model_power
        power_memo[name] = power
        return power

    for name in post_order(tree, top, set()):
        if blocks[name]["kind"] != "macro":
            continue
        power = level_power(name)
        used = [m for m in models.get(name, []) if m in descendants(tree, name, False, blocks)]
        if own_cells(args, name)["cells"] == 0 and tree[name]:
            note = " (the sum of its blocks)"
        else:
            note = "".join(f" (with {instances_below(args, tree, name, m, used)} x {m} from its own estimate)"
                           for m in used)
        lines.append(f"{name:18s} {'missing' if power is None else f'{power:.3f}'}{note}")
    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.out, f"summary_{top}.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    return status


def instances_below(args, tree, name, target, stop):
    total = 0
    for child, count in child_counts(args, tree, name).items():
        if child == target:
            total += count
        elif child not in stop:
            total += count * instances_below(args, tree, child, target, stop)
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", default="syn/blocks.txt")
    parser.add_argument("--file-list", default="rtl/dfc_top.f")
    parser.add_argument("--sdc", default="syn/dfc_top.sdc")
    parser.add_argument("--out", required=True)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=1, help="synthesis runs at once")
    parser.add_argument("--models", default="syn/block_models.txt")
    parser.add_argument("--model-sdc", default="syn/block_model.sdc")
    parser.add_argument("--top", default="dfc_top", help="block to start from")
    parser.add_argument("--memory-block", default="dfc_wcam_segment", help="block whose share of the area is given")
    parser.add_argument("--steps", default="synth,time", help="synth, time, repair, table, equiv")
    parser.add_argument("--reuse", action="store_true", help="use every netlist at hand without checking its sources")
    parser.add_argument("--mem-limit", type=float, default=8.0, help="GB for one synthesis or timing run")
    parser.add_argument("--levels", default="", help="time only these macros, by name")
    parser.add_argument("--equiv-only", default="", help="prove only these blocks")
    parser.add_argument("--equiv-skip", default="", help="leave these blocks to another run")
    parser.add_argument("--equiv-wall", type=int, default=1800, help="seconds for one proof")
    args = parser.parse_args()
    steps = args.steps.split(",")
    blocks = load_blocks(args.blocks)
    args.blocks_table = blocks
    if args.top not in blocks:
        sys.exit(f"synth-block: {args.top} is not in {args.blocks}")
    sources = read_sources(args.file_list)
    tree_path = os.path.join(args.out, "tree.json")
    if args.reuse and "synth" not in steps and os.path.exists(tree_path):
        with open(tree_path) as handle:
            tree = json.load(handle)
        below = set([args.top] + descendants(tree, args.top, False, blocks))
        tree = {name: children for name, children in tree.items() if name in below}
        log(f"{len(tree)} blocks under {args.top} taken as stitched before")
    else:
        tree = walk(args, blocks, args.top, sources)
        stitch(args, blocks, tree)
        log(f"{len(tree)} blocks under {args.top} synthesized and stitched in {args.out}")
    ok = True
    if "time" in steps:
        timed = time_blocks(args, blocks, tree, args.top)
        ok = not any(result.get("failed") for result in timed.values())
    if "repair" in steps:
        repaired = repair_blocks(args, blocks, tree, args.top)
        ok = not any(result.get("failed") for result in repaired.values()) and ok
    if "table" in steps:
        ok = summary(args, blocks, tree, args.top) and ok
    if "equiv" in steps:
        ok = equivalence(args, blocks, tree, args.top) and ok
    if not ok:
        sys.exit(1)


if __name__ == "__main__":
    main()
