#!/usr/bin/env python3
"""Hierarchical synthesis of the block with gatesyn."""

import argparse
import concurrent.futures
import contextlib
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import time

TOOLS = os.path.dirname(os.path.abspath(__file__))
BOX_LINE = re.compile(r"^// (\S+): (\w+)(?: #\((.*)\))?[ \t]*$", re.M)
NUMBER = re.compile(r"^(\d+)'s?([hdbo])([0-9a-fA-F_]+)$")
STEP_WALL = [3600]
GROUPS = set()


def log(text):
    print(f"synth: {text}", flush=True)


def run_tool(label, command, log_path, time_path, env=None, cwd=None, check=True):
    """Run one tool with its output in a file, and stop it at the wall budget."""
    start = time.time()
    with open(log_path, "w") as output:
        process = subprocess.Popen(["/usr/bin/time", "-v", "-o", time_path] + command, stdout=output,
                                   stderr=subprocess.STDOUT, env=env, cwd=cwd, start_new_session=True)
        GROUPS.add(process.pid)
        try:
            status = process.wait(timeout=STEP_WALL[0])
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            raise RuntimeError(f"{label} stopped at the wall budget of {STEP_WALL[0]} s, see {log_path}")
        finally:
            GROUPS.discard(process.pid)
    peak = 0
    if os.path.exists(time_path):
        for line in open(time_path):
            if "Maximum resident set size" in line:
                peak = int(line.split(":")[1]) * 1000
    log(f"{label}: exit {status} after {time.time() - start:.0f} s, peak {peak / 1e9:.2f} GB")
    if check and status != 0:
        raise RuntimeError(f"{label} failed with exit {status}, see {log_path}")
    return status


def run_steps(steps, jobs):
    """Run steps (name: (names it waits for, action)) a fixed number at a time.

    An action may return further steps. The names of the failed steps and of
    those that waited for them are returned.
    """
    pending, running, done, failed = dict(steps), {}, set(), set()
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        try:
            while pending or running:
                for name, (deps, action) in list(pending.items()):
                    if any(dep in failed for dep in deps):
                        log(f"{name} not run, because a step before it failed")
                        failed.add(name)
                        del pending[name]
                    elif len(running) < jobs and all(dep in done for dep in deps):
                        running[pool.submit(action)] = name
                        del pending[name]
                if not running:
                    if pending:
                        sys.exit(f"synth: steps wait for one another: {' '.join(sorted(pending))}")
                    break
                finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in finished:
                    name = running.pop(future)
                    try:
                        pending.update(future.result() or {})
                        done.add(name)
                    except Exception as error:
                        log(f"{name} FAILED: {error}")
                        failed.add(name)
        except BaseException:
            # Stop the tools too, because each runs in a session of its own
            for group in list(GROUPS):
                with contextlib.suppress(OSError):
                    os.killpg(group, signal.SIGKILL)
            raise
    return failed


def load_blocks(path):
    blocks = {}
    for line in open(path):
        words = line.split("#", 1)[0].split()
        if words:
            if words[2] not in ("macro", "unit"):
                sys.exit(f"synth: {path}: {words[0]} has kind {words[2]}, not macro or unit")
            params = {key: int(value) for key, value in (word.split("=", 1) for word in words[3:])}
            blocks[words[0]] = {"name": words[0], "module": words[1], "kind": words[2], "params": params}
    return blocks


def find_block(blocks, module, params):
    for block in blocks.values():
        if block["module"] == module and block["params"] == params:
            return block["name"]
    words = " ".join(f"{key}={value}" for key, value in sorted(params.items()))
    raise RuntimeError(f"no row in the block table for {module} {words}")


def box_rows(blocks, unit_dir):
    """Map each black box of a block's netlist to the row that builds it."""
    found = {}
    text = open(os.path.join(unit_dir, "ref.v.boxes")).read()
    for box, module, values in BOX_LINE.findall(text):
        params = {}
        for key, value in re.findall(r"\.(\w+)\(([^()]*)\)", values):
            match = NUMBER.match(value.strip())
            params[key] = int(match.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[
                match.group(2)]) if match else int(value)
        found[box] = find_block(blocks, module, params)

    # Keep the module name of a box without parameters
    for module in re.findall(r"^module (\S+?)\s*\(", text, re.M):
        if module not in found:
            found[module] = find_block(blocks, module, {})
    return found


def read_sources(file_list):
    sources = []
    for line in open(file_list):
        line = line.split("//", 1)[0].strip()
        if line.startswith("+incdir+"):
            for folder in filter(None, line.split("+")[2:]):
                sources += [os.path.join(folder, name) for name in sorted(os.listdir(folder))]
        elif line and line[0] not in "+-":
            sources.append(line)
    return sources


def stamp(args, blocks, block, sources):
    """A key of the files that a block's netlist depends on.

    These are the include files, the files of the modules below it, and of
    each child block only the file that declares its ports.
    """
    defined, texts = {}, {}
    for path in sources:
        if path.endswith((".v", ".sv")) and "/include/" not in path:
            texts[path] = re.sub(r"//[^\n]*|/\*.*?\*/", "", open(path).read(), flags=re.S)
            for module in re.findall(r"^\s*module\s+(\w+)", texts[path], re.M):
                defined[module] = path
    boxes = {other["module"] for other in blocks.values()} - {block["module"]}
    needed = [path for path in sources if "/include/" in path]
    queue, seen = [block["module"]], set()
    while queue:
        module = queue.pop(0)
        if module in seen or module not in defined:
            continue
        seen.add(module)
        path = defined[module]
        if path not in needed:
            needed.append(path)
        if module not in boxes:
            queue += sorted(set(re.findall(r"\b(\w+)\b", texts[path])) & (set(defined) - seen))
    digest = hashlib.sha256()
    for path in [args.sdc, os.path.join(TOOLS, "synth_unit.tcl")] + needed:
        digest.update(path.encode() + open(path, "rb").read())
    digest.update(json.dumps(block, sort_keys=True).encode())
    return digest.hexdigest()


def synthesize(args, blocks, name, sources):
    """Synthesize one block if its sources changed, and name its module and boxes after their rows."""
    block = blocks[name]
    unit_dir = os.path.join(args.out, "units", name)
    os.makedirs(unit_dir, exist_ok=True)
    key = stamp(args, blocks, block, sources)
    stamp_path = os.path.join(unit_dir, "stamp")
    if os.path.exists(stamp_path) and open(stamp_path).read() == key:
        log(f"{name} is up to date")
    else:
        if os.path.exists(stamp_path):
            os.remove(stamp_path)
        params = " ".join(f"{key}={value}" for key, value in block["params"].items())
        log(f"{name}: synthesizing {block['module']} {params}")
        run_tool(name, ["gatesyn", os.path.join(TOOLS, "synth_unit.tcl"), block["module"], args.file_list,
                        args.sdc, unit_dir, str(args.threads), params,
                        " ".join(sorted({other["module"] for other in blocks.values()}))],
                 os.path.join(unit_dir, "synth.log"), os.path.join(unit_dir, "time.txt"))
        with open(stamp_path, "w") as handle:
            handle.write(key)

    # Rename the module to its row, its own submodules after it and its boxes to their rows
    rows = box_rows(blocks, unit_dir)
    text = open(os.path.join(unit_dir, "net.v")).read()
    names = {other: f"{name}__{other}" for other in re.findall(r"^module (\S+?)\s*\(", text, re.M)}
    names.update(rows)
    names[block["module"]] = name
    swap = lambda match: match.group(1) + names.get(match.group(2), match.group(2)) + match.group(3)
    text = re.sub(r"^(module )(\S+?)(\s*\()", swap, text, flags=re.M)
    text = re.sub(r"^(\s+)([A-Za-z_]\w*)(\s+(?:#\(|\\|[A-Za-z_]))", swap, text, flags=re.M)
    path = os.path.join(unit_dir, f"{name}.v")
    with open(path + ".part", "w") as handle:
        handle.write(text)
    os.replace(path + ".part", path)
    return sorted(set(rows.values()))


def descendants(tree, name, blocks=None):
    """Every block below name, or with blocks given, those down to the next macros."""
    found = []
    for child in tree[name]:
        if blocks is None or blocks[child]["kind"] != "macro":
            found += [child] + descendants(tree, child, blocks)
    return list(dict.fromkeys(found))


def post_order(tree, name, seen):
    if name in seen:
        return []
    seen.add(name)
    return [part for child in tree[name] for part in post_order(tree, child, seen)] + [name]


def synthesize_tree(args, blocks, top):
    """Synthesize top down, so that each parent names the parameters of its children."""
    sources = read_sources(args.file_list)
    tree = {}

    def step(name):
        def action():
            tree[name] = synthesize(args, blocks, name, sources)
            fresh = [child for child in tree[name] if child not in queued]
            queued.update(fresh)
            return {f"synth:{child}": ([], step(child)) for child in fresh}
        return action

    queued = {top}
    if run_steps({f"synth:{top}": ([], step(top))}, args.jobs):
        sys.exit("synth: synthesis failed")
    return tree


def stitch(args, blocks, tree):
    """Write each macro with its units, and with everything below it.

    tree.json keeps the rows of earlier walks, so a walk from a lower block
    does not drop the rest of the block.
    """
    os.makedirs(os.path.join(args.out, "netlists"), exist_ok=True)
    for name in tree:
        if blocks[name]["kind"] == "macro":
            for suffix, parts in (("_full", descendants(tree, name)), ("", descendants(tree, name, blocks))):
                path = os.path.join(args.out, "netlists", f"{name}{suffix}.v")
                with open(path + ".part", "w") as output:
                    for part in reversed([name] + parts):
                        output.write(open(os.path.join(args.out, "units", part, f"{part}.v")).read())
                os.replace(path + ".part", path)
    tree_path = os.path.join(args.out, "tree.json")
    merged = json.load(open(tree_path)) if os.path.exists(tree_path) else {}
    merged.update(tree)
    with open(tree_path + ".part", "w") as handle:
        json.dump(merged, handle, indent=1)
    os.replace(tree_path + ".part", tree_path)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", default="syn/blocks.txt")
    parser.add_argument("--file-list", default="rtl/dfc_top.f")
    parser.add_argument("--sdc", default="syn/dfc_top.sdc")
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", default="dfc_top", help="block to start from")
    parser.add_argument("--threads", type=int, default=2, help="threads of one run")
    parser.add_argument("--jobs", type=int, default=3, help="runs at once")
    parser.add_argument("--step-wall", type=int, default=3600, help="seconds for one run")
    args = parser.parse_args()
    STEP_WALL[0] = args.step_wall
    blocks = load_blocks(args.blocks)
    if args.top not in blocks:
        sys.exit(f"synth: {args.top} is not in {args.blocks}")
    start = time.time()
    tree = synthesize_tree(args, blocks, args.top)
    stitch(args, blocks, tree)
    log(f"{len(tree)} blocks under {args.top} synthesized and stitched in {args.out}, {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
