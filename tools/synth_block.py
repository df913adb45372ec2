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
import threading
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


def walk(args, blocks, top, sources, scheduler):
    """Synthesize top down, so that each parent names the parameters of its children.

    A block's children are started as soon as its own netlist is written,
    side by side with the other blocks while their memory fits.
    """
    tree = {}
    queued = set()

    def task(name):
        queued.add(name)

        def then(found):
            tree[name] = found
            return [task(child) for child in found if child not in queued]

        return Task(f"synth:{name}", lambda: synthesize_and_rename(args, blocks, name, sources),
                    scheduler.estimate(f"synth:{name}", 3e9), then=then)

    failed = scheduler.run([task(top)])
    if failed:
        sys.exit(f"synth-block: synthesis failed: {' '.join(sorted(failed))}")
    return tree


def synthesize_and_rename(args, blocks, name, sources):
    synthesize(args, blocks, name, sources)
    return rename(args, blocks, name)


def descendants(tree, name, stop_at_macros, blocks):
    found = []
    for child in tree[name]:
        if stop_at_macros and blocks[child]["kind"] == "macro":
            continue
        found.append(child)
        found.extend(descendants(tree, child, stop_at_macros, blocks))
    return list(dict.fromkeys(found))


def stitch(args, blocks, tree):
    """Write each macro with its units, and each macro with all below it.

    The block tree of the build folder keeps the rows of earlier walks, so a
    walk from a block lower down does not hide the rest of the block.
    """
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
    tree_path = os.path.join(args.out, "tree.json")
    merged = {}
    if os.path.exists(tree_path):
        with open(tree_path) as handle:
            merged = json.load(handle)
    merged.update(tree)
    with open(tree_path + ".part", "w") as handle:
        json.dump(merged, handle, indent=1)
    os.replace(tree_path + ".part", tree_path)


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


def available_memory():
    """Memory that the machine can still give, in bytes."""
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) * 1024
    return 0


class MachineShort(Exception):
    """A step was stopped because the machine ran short of memory."""


CURRENT = threading.local()
RUNNING = {}
RUNNING_LOCK = threading.Lock()
SETTINGS = {"reserve": 1.5e9}


def run_logged(command, log_path, env=None, limit=None):
    """Run with output to a file, and stop a run that grows past the memory limit.

    A run is also stopped when the machine has less than the reserve left and
    it is the largest of the runs of this flow, so that the kernel kills
    nothing of other users. MachineShort then tells the scheduler to start
    the step again alone.
    """
    task = getattr(CURRENT, "task", None)
    with open(log_path, "w") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT, env=env)
        with RUNNING_LOCK:
            RUNNING[process.pid] = 0
        try:
            while True:
                try:
                    return process.wait(timeout=10)
                except subprocess.TimeoutExpired:
                    pass
                rss = tree_rss(process.pid)
                with RUNNING_LOCK:
                    RUNNING[process.pid] = rss
                    largest = rss >= max(RUNNING.values())
                if task is not None:
                    task.rss = rss
                    task.peak = max(task.peak, rss)
                reason = None
                if limit and rss > limit:
                    reason = f"stopped above the memory limit of {limit / 1e9:.1f} GB"
                elif largest and available_memory() < SETTINGS["reserve"]:
                    reason = (f"stopped at {rss / 1e9:.1f} GB, because the machine had less than "
                              f"{SETTINGS['reserve'] / 1e9:.1f} GB left")
                if reason is None:
                    continue
                output.write(f"\nsynth-block: {reason}\n")
                output.flush()
                for pid in sorted(descendant_pids(process.pid), reverse=True):
                    try:
                        os.kill(pid, 9)
                    except OSError:
                        pass
                process.kill()
                process.wait()
                log(f"{os.path.basename(os.path.dirname(log_path))}: {reason}")
                if "machine" in reason:
                    raise MachineShort(reason)
                return -9
        finally:
            with RUNNING_LOCK:
                RUNNING.pop(process.pid, None)


class Task:
    def __init__(self, name, action, estimate, deps=(), then=None):
        self.name = name
        self.action = action
        self.estimate = estimate
        self.deps = list(deps)
        self.then = then
        self.alone = False
        self.rss = 0
        self.peak = 0
        self.start = 0.0


class Scheduler:
    """Runs steps side by side while their expected memory fits.

    A step's expected memory is its peak in the last run of this build
    folder, with a quarter more, or an estimate from its kind and size. A step
    starts only when the sum of the expected memory of the running steps and
    its own stays within the limit, and when the machine has that much left
    beside the growth still expected of the running steps. A step that is
    larger than the limit runs alone.
    """

    def __init__(self, args):
        self.jobs = args.jobs
        self.budget = args.mem_limit * 1e9
        self.reserve = args.mem_reserve * 1e9
        self.path = os.path.join(args.out, "peaks.json")
        self.peaks = {}
        if os.path.exists(self.path):
            with open(self.path) as handle:
                self.peaks = json.load(handle)

    def estimate(self, name, default):
        if name in self.peaks:
            return max(0.3e9, 1.25 * self.peaks[name])
        return default

    def fits(self, task, running):
        if not running:
            return True
        if task.alone:
            return False
        if sum(t.estimate for t in running) + task.estimate > self.budget:
            return False
        growth = sum(max(0.0, t.estimate - t.rss) for t in running)
        return available_memory() - self.reserve - growth >= task.estimate

    def perform(self, task):
        CURRENT.task = task
        try:
            return task.action()
        finally:
            CURRENT.task = None

    def run(self, tasks):
        """Run the tasks and those that they add; return the names of those that failed."""
        pending = {task.name: task for task in tasks}
        running = {}
        done, failed = set(), set()
        with concurrent.futures.ThreadPoolExecutor(max_workers=self.jobs) as pool:
            while pending or running:
                for task in list(pending.values()):
                    if any(dep in failed for dep in task.deps):
                        log(f"{task.name} not run, because a step before it failed")
                        failed.add(task.name)
                        del pending[task.name]
                ready = [task for task in pending.values() if all(dep in done for dep in task.deps)]
                ready.sort(key=lambda task: (task.estimate > self.budget, -task.estimate))
                for task in ready:
                    if len(running) >= self.jobs:
                        break
                    if not self.fits(task, list(running.values())):
                        continue
                    del pending[task.name]
                    task.start = time.time()
                    task.rss = task.peak = 0
                    running[pool.submit(self.perform, task)] = task
                if not running:
                    if pending:
                        names = ", ".join(sorted(pending))
                        sys.exit(f"synth-block: steps wait for one another: {names}")
                    break
                finished, _ = concurrent.futures.wait(list(running), timeout=10,
                                                      return_when=concurrent.futures.FIRST_COMPLETED)
                for future in finished:
                    task = running.pop(future)
                    try:
                        result = future.result()
                    except MachineShort:
                        if task.alone:
                            log(f"{task.name} FAILED: the machine ran short of memory with the step alone")
                            failed.add(task.name)
                        else:
                            log(f"{task.name} is started again once it can run alone")
                            task.alone = True
                            pending[task.name] = task
                        continue
                    except BaseException as error:
                        log(f"{task.name} FAILED: {error}")
                        failed.add(task.name)
                        continue
                    done.add(task.name)
                    if task.peak:
                        self.peaks[task.name] = task.peak
                        self.save()
                    busy = {other.name for other in running.values()}
                    for added in (task.then(result) if task.then else []) or []:
                        if added.name not in set(pending) | done | failed | busy:
                            pending[added.name] = added
        return failed

    def save(self):
        with open(self.path + ".part", "w") as handle:
            json.dump(self.peaks, handle, indent=1, sort_keys=True)
        os.replace(self.path + ".part", self.path)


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


def clock_period(sdc):
    """The period of the first clock of the constraints, with a variable of the file resolved."""
    text = open(sdc).read()
    values = dict(re.findall(r"^\s*set\s+(\w+)\s+([0-9.]+)\s*$", text, re.M))
    match = re.search(r"create_clock\b[^\n]*-period\s+(\$\w+|[0-9.]+)", text)
    if not match:
        sys.exit(f"synth-block: {sdc} creates no clock with a period")
    word = match.group(1)
    if word.startswith("$"):
        if word[1:] not in values:
            sys.exit(f"synth-block: {sdc} does not set {word[1:]}")
        return float(values[word[1:]])
    return float(word)


def point_instance(point):
    """The instance of a timing point, or None for a port."""
    point = point.replace("\\", "")
    if "/" not in point:
        return None
    return point.rsplit("/", 1)[0].replace("/", ".")


def level_ports(args, name):
    text = open(os.path.join(args.out, "units", name, f"{name}.v")).read()
    header = re.search(rf"^module {re.escape(name)}\s*\((.*?)\);", text, re.S | re.M)
    return {word.strip().lstrip("\\") for word in header.group(1).split(",")} if header else set()


def classify(args, tree, name, reports, out_path, title, kinds):
    """Group the endpoints of some reports by start and end block, and list those of the given kinds."""
    paths = instance_paths(args, tree, name)
    worst = {}
    for report in reports:
        if os.path.exists(report):
            for start, end, slack in parse_misses(report):
                worst[(start, end)] = min(slack, worst.get((start, end), slack))
    entries = []
    for (start, end), slack in worst.items():
        sides = []
        for point in (start, end):
            instance = point_instance(point)
            sides.append("port" if instance is None else owner(paths, instance) or name)
        if "port" in sides:
            kind = "port"
        elif sides[0] != sides[1]:
            kind = "inter-unit"
        else:
            kind = "in-unit"
        entries.append((slack, kind, sides[0], start, sides[1], end))
    entries.sort()
    groups = {}
    for slack, kind, start_block, start, end_block, end in entries:
        if kind not in kinds:
            continue
        key = (kind, start_block, end_block)
        if key not in groups:
            groups[key] = [0, slack, start, end]
        groups[key][0] += 1
    listed = [entry for entry in entries if entry[1] in kinds]
    with open(out_path, "w") as handle:
        handle.write(f"# {name}: {title}, {len(listed)} endpoints of kinds {', '.join(kinds)} "
                     f"of {len(entries)} in all\n")
        handle.write("# by start and end: kind, start block, end block, endpoints, worst slack, worst path\n")
        for (kind, start_block, end_block), (count, slack, start, end) in sorted(groups.items(), key=lambda i: i[1][1]):
            handle.write(f"#   {kind:10s} {start_block:28s} {end_block:28s} {count:6d} {slack:9.1f}  "
                         f"{start} -> {end}\n")
        for slack, kind, start_block, start, end_block, end in listed:
            handle.write(f"{slack:10.1f}  {kind:10s}  {start_block:28s} {start}  ->  {end_block:28s} {end}\n")
    return {"count": len(listed), "all": len(entries),
            "groups": [[kind, start_block, end_block, count, slack, start, end]
                       for (kind, start_block, end_block), (count, slack, start, end)
                       in sorted(groups.items(), key=lambda i: i[1][1])]}


class Levels:
    """The timing, hold, model and buffering steps of every macro level, as scheduler tasks."""

    def __init__(self, args, blocks, tree, top, scheduler):
        self.args = args
        self.blocks = blocks
        self.tree = tree
        self.scheduler = scheduler
        self.table = load_models(args.models)
        self.routers = router_levels(args.models)
        self.models_dir = os.path.join(args.out, "models")
        self.netlists = {}
        self.near = args.near_share * clock_period(args.sdc)
        self.levels = [name for name in post_order(tree, top, set()) if blocks[name]["kind"] == "macro"
                       and (not args.levels or name in args.levels.split(","))]

    def timing_use(self, name):
        return [m for m in self.table.get(name, []) if m in descendants(self.tree, name, False, self.blocks)]

    def repair_use(self, name):
        """The macros that the level places, found through the units between."""
        found = []
        for child in self.tree[name]:
            if self.blocks[child]["kind"] == "macro":
                found.append(child)
            else:
                found.extend(self.repair_use(child))
        return list(dict.fromkeys(found))

    def buffered(self, name):
        """A level with no cells of its own beside its blocks has nothing to buffer."""
        return not (self.tree[name] and own_cells(self.args, name)["cells"] == 0
                    and all(self.blocks[c]["kind"] == "macro" for c in self.tree[name]))

    def netlist(self, name, use):
        key = (name, tuple(use))
        if key not in self.netlists:
            if use:
                tag = "timing" if list(use) == self.timing_use(name) else "repair"
                self.netlists[key] = write_timing_netlist(
                    self.args, self.tree, name, use, os.path.join(self.args.out, "netlists", f"{name}_{tag}.v"))
            else:
                self.netlists[key] = [os.path.join(self.args.out, "netlists", f"{name}_full.v")]
        return self.netlists[key]

    def cells(self, name, use):
        total = own_cells(self.args, name)["cells"]
        for child, count in child_counts(self.args, self.tree, name).items():
            if child not in use:
                total += count * self.cells(child, use)
        return total

    def model_libs(self, use, corner="slow"):
        suffix = "" if corner == "slow" else "_fast"
        return [os.path.join(self.models_dir, f"{m}{suffix}.lib") for m in use]

    def tasks(self, steps):
        """Every step of every level, with the model extractions they wait for."""
        os.makedirs(self.models_dir, exist_ok=True)
        tasks = {}

        def model(name):
            task_name = f"model:{name}"
            if task_name not in tasks:
                below = self.timing_use(name)
                deps = [model(m) for m in below]
                netlist = self.netlist(name, below)
                size = self.cells(name, below) / 1e6
                tasks[task_name] = Task(task_name, lambda: block_model(self, name, below, netlist),
                                        self.scheduler.estimate(task_name, 0.5e9 + 4e9 * size), deps)
            return task_name

        for name in self.levels:
            use = self.timing_use(name)
            deps = [model(m) for m in use]
            netlist = self.netlist(name, use)
            size = self.cells(name, use) / 1e6
            if "time" in steps:
                per_cell = 5e9 if name in self.routers else 1.5e9
                tasks[f"time:{name}"] = Task(f"time:{name}", lambda name=name, use=use, netlist=netlist:
                                             time_level(self, name, use, netlist),
                                             self.scheduler.estimate(f"time:{name}", 1e9 + per_cell * size), deps)
            if "hold" in steps:
                tasks[f"hold:{name}"] = Task(f"hold:{name}", lambda name=name, use=use, netlist=netlist:
                                             hold_level(self, name, use, netlist),
                                             self.scheduler.estimate(f"hold:{name}", 0.5e9 + 4e9 * size), deps)
            if "repair" in steps and self.buffered(name):
                fixed = self.repair_use(name)
                fixed_netlist = self.netlist(name, fixed)
                fixed_size = self.cells(name, fixed) / 1e6
                tasks[f"repair:{name}"] = Task(
                    f"repair:{name}", lambda name=name, fixed=fixed, netlist=fixed_netlist:
                    repair_level(self, name, fixed, netlist),
                    self.scheduler.estimate(f"repair:{name}", 2e9 + 15e9 * fixed_size), [model(m) for m in fixed])
                repaired = [os.path.join(self.args.out, "timing", name, "repair", "repaired.v")]
                tasks[f"retime:{name}"] = Task(
                    f"retime:{name}", lambda name=name, fixed=fixed, repaired=repaired:
                    retime_level(self, name, fixed, repaired),
                    self.scheduler.estimate(f"retime:{name}", 1e9 + 1.5e9 * fixed_size), [f"repair:{name}"])
                tasks[f"rehold:{name}"] = Task(
                    f"rehold:{name}", lambda name=name, fixed=fixed, repaired=repaired:
                    rehold_level(self, name, fixed, repaired),
                    self.scheduler.estimate(f"rehold:{name}", 0.5e9 + 4e9 * fixed_size), [f"repair:{name}"])
            elif "repair" in steps:
                log(f"{name}: holds no cells of its own besides its blocks, so nothing is buffered")

                # Time the level again on the repaired netlists of its blocks
                repaired, fixed, below = self.repaired(name)
                fixed_size = self.cells(name, fixed) / 1e6
                deps = [f"repair:{b}" for b in below if f"repair:{b}" in tasks] + [model(m) for m in fixed]
                tasks[f"retime:{name}"] = Task(
                    f"retime:{name}", lambda name=name, fixed=fixed, repaired=repaired:
                    retime_level(self, name, fixed, repaired),
                    self.scheduler.estimate(f"retime:{name}", 1e9 + 5e9 * fixed_size), deps)
                tasks[f"rehold:{name}"] = Task(
                    f"rehold:{name}", lambda name=name, fixed=fixed, repaired=repaired:
                    rehold_level(self, name, fixed, repaired),
                    self.scheduler.estimate(f"rehold:{name}", 0.5e9 + 4e9 * fixed_size), deps)
        return list(tasks.values())

    def repaired(self, name):
        """The repaired netlists that make up a level, the models they use and the levels they come from."""
        if self.buffered(name):
            return ([os.path.join(self.args.out, "timing", name, "repair", "repaired.v")],
                    self.repair_use(name), [name])
        files = [os.path.join(self.args.out, "units", name, f"{name}.v")]
        fixed, below = [], []
        for child in self.tree[name]:
            parts = self.repaired(child)
            files += [f for f in parts[0] if f not in files]
            fixed += [m for m in parts[1] if m not in fixed]
            below += [b for b in parts[2] if b not in below]
        return files, fixed, below


def block_model(levels, name, below, netlist):
    """Extract the timing models of a block at both corners from its whole netlist.

    A block that is itself timed with the models of its own children is
    modelled from the netlist with those models in place.
    """
    args = levels.args
    lib, lib_fast = levels.model_libs([name])[0], levels.model_libs([name], "fast")[0]
    below_libs, below_fast = levels.model_libs(below), levels.model_libs(below, "fast")
    digest = hashlib.sha256()
    for path in netlist + below_libs + below_fast + [os.path.join(TOOLS, "block_model.tcl")]:
        with open(path, "rb") as handle:
            digest.update(handle.read())
    key = digest.hexdigest()
    key_path = lib + ".key"
    if all(os.path.exists(p) for p in (lib, lib_fast, key_path)) and open(key_path).read() == key:
        log(f"{name}: its timing models are up to date")
        return
    env = dict(os.environ, MODEL_TOP=name, MODEL_NETLIST=" ".join(netlist), MODEL_SDC=args.model_sdc,
               MODEL_LIB=lib + ".part", MODEL_LIB_FAST=lib_fast + ".part", MODEL_BELOW=" ".join(below_libs),
               MODEL_BELOW_FAST=" ".join(below_fast))
    how = f" with the models of {', '.join(below)}" if below else ""
    log(f"{name}: extracting its timing models{how}")
    start = time.time()
    status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(levels.models_dir, f"{name}.time"),
                         "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                         os.path.join(TOOLS, "block_model.tcl")],
                        os.path.join(levels.models_dir, f"{name}.log"), env, limit=args.mem_limit * 1e9)
    if status != 0 or not os.path.exists(lib + ".part") or not os.path.exists(lib_fast + ".part"):
        raise RuntimeError(f"the models of {name} failed, see {levels.models_dir}/{name}.log")
    os.replace(lib + ".part", lib)
    os.replace(lib_fast + ".part", lib_fast)
    with open(key_path, "w") as handle:
        handle.write(key)
    peak = peak_memory_file(os.path.join(levels.models_dir, f"{name}.time"))
    log(f"{name}: models written in {time.time() - start:.0f} s, peak {peak / 1e9:.2f} GB")


def clear(folder, names):
    os.makedirs(folder, exist_ok=True)
    for stale in names:
        if os.path.exists(os.path.join(folder, stale)):
            os.remove(os.path.join(folder, stale))


def time_level(levels, name, use, netlist):
    """Setup at the slow corner, with every endpoint that has less than the margin."""
    args = levels.args
    libs = levels.model_libs(use)
    out_dir = os.path.join(args.out, "timing", name)
    clear(out_dir, ("wns.rpt", "worst_path.rpt", "near.rpt", "near_inputs.rpt", "near_outputs.rpt",
                    "power.rpt", "paths_missed.txt", "paths_near.txt", "setup.json"))
    how = f" with the models of {', '.join(use)}" if use else ""
    start = time.time()
    if name in levels.routers:
        log(f"{name}: timing the stitched netlist with the router's timer, without wires{how}")
        env = dict(os.environ, ROUTER_TOP=name, ROUTER_NETLIST=" ".join(netlist), ROUTER_SDC=args.sdc,
                   ROUTER_OUT=out_dir, ROUTER_MODELS=" ".join(libs), ROUTER_NEAR=f"{levels.near}")
        status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(out_dir, "time.txt"),
                             "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                             os.path.join(TOOLS, "time_block_router.tcl")],
                            os.path.join(out_dir, "time.log"), env, limit=args.mem_limit * 1e9)
    else:
        log(f"{name}: timing the stitched netlist{how}")
        status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(out_dir, "time.txt"),
                             "gatesyn", os.path.join(TOOLS, "time_block.tcl"), name, " ".join(netlist), args.sdc,
                             out_dir, str(args.threads), " ".join(libs), f"{levels.near}"],
                            os.path.join(out_dir, "time.log"), limit=args.mem_limit * 1e9)
    if status != 0 or read_timing_dir(out_dir) is None:
        raise RuntimeError(f"timing {name} failed after {time.time() - start:.0f} s (exit {status}), "
                           f"see {out_dir}/time.log")
    reports = [os.path.join(out_dir, f) for f in ("near.rpt", "near_inputs.rpt", "near_outputs.rpt")]
    near = classify(args, levels.tree, name, reports, os.path.join(out_dir, "paths_near.txt"),
                    f"setup at the slow corner with less than {levels.near:.1f} ps", ("inter-unit", "port"))
    missed = classify(args, levels.tree, name, [os.path.join(out_dir, "near.rpt")],
                      os.path.join(out_dir, "paths_all_near.txt"),
                      f"setup at the slow corner with less than {levels.near:.1f} ps",
                      ("inter-unit", "port", "in-unit"))
    with open(os.path.join(out_dir, "setup.json"), "w") as handle:
        json.dump({"near": near, "all_near": missed["all"], "margin": levels.near}, handle, indent=1)
    peak = peak_memory(out_dir)
    timing = read_timing_dir(out_dir)
    log(f"{name}: setup slack {timing[0]:.1f} ps, {near['count']} endpoints between blocks or at ports and "
        f"{missed['all']} in all with less than {levels.near:.1f} ps, {time.time() - start:.0f} s, "
        f"peak {peak / 1e9:.2f} GB; see timing/{name}")


def hold_level(levels, name, use, netlist):
    """Hold at the fast corner on the stitched netlist, with every endpoint that misses."""
    args = levels.args
    libs = levels.model_libs(use, "fast")
    out_dir = os.path.join(args.out, "timing", name, "hold")
    clear(out_dir, ("hold_wns.rpt", "hold_path.rpt", "hold_misses.rpt", "paths_hold.txt", "hold.json"))
    how = f" with the fast models of {', '.join(use)}" if use else ""
    log(f"{name}: timing hold at the fast corner{how}")
    start = time.time()
    env = dict(os.environ, HOLD_TOP=name, HOLD_NETLIST=" ".join(netlist), HOLD_SDC=args.sdc,
               HOLD_OUT=out_dir, HOLD_MODELS=" ".join(libs))
    status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(out_dir, "time.txt"),
                         "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                         os.path.join(TOOLS, "hold_block.tcl")],
                        os.path.join(out_dir, "hold.log"), env, limit=args.mem_limit * 1e9)
    figures = read_hold(out_dir)
    if status != 0 or figures is None:
        raise RuntimeError(f"hold timing of {name} failed after {time.time() - start:.0f} s (exit {status}), "
                           f"see {out_dir}/hold.log")
    missed = classify(args, levels.tree, name, [os.path.join(out_dir, "hold_misses.rpt")],
                      os.path.join(out_dir, "paths_hold.txt"), "hold at the fast corner below 0 ps",
                      ("inter-unit", "port", "in-unit"))
    with open(os.path.join(out_dir, "hold.json"), "w") as handle:
        json.dump(missed, handle, indent=1)
    peak = peak_memory(out_dir)
    log(f"{name}: hold slack {figures[0]:.1f} ps, {missed['all']} endpoints miss hold, "
        f"{time.time() - start:.0f} s, peak {peak / 1e9:.2f} GB")


def read_hold(folder):
    figures = read_worst(folder, "hold_wns.rpt", "hold_path.rpt")
    if figures is None or figures[0] is None:
        return None
    return figures


def repair_level(levels, name, fixed, netlist):
    """Buffer a macro at its own level in the router and repair its hold, with its child macros as models."""
    args = levels.args
    libs, libs_fast = levels.model_libs(fixed), levels.model_libs(fixed, "fast")
    lefs = [model_lef(lib, lib[:-4] + ".lef") for lib in libs]
    out_dir = os.path.join(args.out, "timing", name, "repair")
    if os.path.exists(out_dir):
        shutil.rmtree(out_dir)
    os.makedirs(out_dir)
    how = f" with the models of {', '.join(fixed)}" if fixed else ""
    log(f"{name}: buffering and repairing hold of the stitched netlist in the router{how}")
    start = time.time()
    env = dict(os.environ, REPAIR_TOP=name, REPAIR_NETLIST=" ".join(netlist), REPAIR_SDC=args.sdc,
               REPAIR_OUT=out_dir, REPAIR_MODELS=" ".join(libs), REPAIR_MODELS_FAST=" ".join(libs_fast),
               REPAIR_LEFS=" ".join(lefs))
    status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(out_dir, "time.txt"),
                         "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                         os.path.join(TOOLS, "repair_block.tcl")],
                        os.path.join(out_dir, "repair.log"), env, limit=args.mem_limit * 1e9)
    figures = router_figures(out_dir)
    if status != 0 or len(figures) != 3 or not os.path.exists(os.path.join(out_dir, "repaired.v")):
        raise RuntimeError(f"buffering {name} failed after {time.time() - start:.0f} s (exit {status}), "
                           f"see {out_dir}/repair.log")
    before, buffered, after = figures["before"], figures["buffered"], figures["after"]
    log(f"{name}: router setup {before['setup']:.1f} ps as stitched, {buffered['setup']:.1f} ps after buffering, "
        f"{after['setup']:.1f} ps after hold repair; hold {buffered['hold']:.1f} ps before and "
        f"{after['hold']:.1f} ps after hold repair, {after['cells'] - buffered['cells']:.0f} cells added; "
        f"{time.time() - start:.0f} s, peak {peak_memory(out_dir) / 1e9:.2f} GB")


def router_figures(out_dir):
    """Setup, hold and cell count of the router at each point of the repair."""
    figures = {}
    keys = {"worst slack": "setup", "worst hold slack": "hold", "cells": "cells"}
    for when in ("before", "buffered", "after"):
        found = {}
        try:
            for line in open(os.path.join(out_dir, f"{when}_wns.rpt")):
                for prefix, key in keys.items():
                    if line.startswith(prefix + " "):
                        found[key] = float(line.split()[-1])
        except (OSError, ValueError):
            pass
        if len(found) == len(keys):
            figures[when] = found
    return figures


def retime_level(levels, name, fixed, repaired):
    """Time the repaired netlist for setup again, with the wires by fan-out of the stitched timing."""
    args = levels.args
    libs = levels.model_libs(fixed)
    out_dir = os.path.join(args.out, "timing", name, "repair")
    retime = os.path.join(out_dir, "synthesis")
    if os.path.exists(retime):
        shutil.rmtree(retime)
    os.makedirs(retime)
    start = time.time()
    if name in levels.routers:
        env = dict(os.environ, ROUTER_TOP=name, ROUTER_NETLIST=" ".join(repaired), ROUTER_SDC=args.sdc,
                   ROUTER_OUT=retime, ROUTER_MODELS=" ".join(libs), ROUTER_NEAR=f"{levels.near}")
        status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(retime, "time.txt"),
                             "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                             os.path.join(TOOLS, "time_block_router.tcl")],
                            os.path.join(retime, "time.log"), env, limit=args.mem_limit * 1e9)
    else:
        status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(retime, "time.txt"),
                             "gatesyn", os.path.join(TOOLS, "time_block.tcl"), name, " ".join(repaired), args.sdc,
                             retime, str(args.threads), " ".join(libs), f"{levels.near}"],
                            os.path.join(retime, "time.log"), limit=args.mem_limit * 1e9)
    timing = read_timing_dir(retime)
    if status != 0 or timing is None or timing[0] is None:
        raise RuntimeError(f"timing the repaired {name} failed (exit {status}), see {retime}/time.log")
    how = f" with the models of {', '.join(fixed)}" if fixed else ""
    lines = [f"{name}{how}"]
    figures = router_figures(out_dir)
    if figures:
        before, buffered, after = figures["before"], figures["buffered"], figures["after"]
        lines += [f"router, no wires: setup {before['setup']:.1f} ps as stitched, {buffered['setup']:.1f} ps "
                  f"after buffering, {after['setup']:.1f} ps after hold repair",
                  f"router, fast corner: hold {before['hold']:.1f} ps as stitched, {buffered['hold']:.1f} ps "
                  f"after buffering, {after['hold']:.1f} ps after hold repair",
                  f"cells: {before['cells']:.0f} as stitched, {buffered['cells'] - before['cells']:.0f} added by "
                  f"buffering, {after['cells'] - buffered['cells']:.0f} by hold repair"]
    else:
        lines.append(f"the repaired netlists of {', '.join(levels.repaired(name)[2])}")
    lines.append(f"setup after hold repair: {timing[0]:.1f} ps, {timing[1]} -> {timing[2]}")
    with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    log(f"{name}: {timing[0]:.1f} ps setup after hold repair, {time.time() - start:.0f} s")


def rehold_level(levels, name, fixed, repaired):
    """Time the repaired netlist for hold again at the fast corner."""
    args = levels.args
    libs = levels.model_libs(fixed, "fast")
    out_dir = os.path.join(args.out, "timing", name, "repair", "hold")
    if os.path.exists(out_dir):
        shutil.rmtree(out_dir)
    os.makedirs(out_dir)
    start = time.time()
    env = dict(os.environ, HOLD_TOP=name, HOLD_NETLIST=" ".join(repaired), HOLD_SDC=args.sdc,
               HOLD_OUT=out_dir, HOLD_MODELS=" ".join(libs))
    status = run_logged(["/usr/bin/time", "-v", "-o", os.path.join(out_dir, "time.txt"),
                         "laypnr", "-no_init", "-exit", "-threads", str(args.threads),
                         os.path.join(TOOLS, "hold_block.tcl")],
                        os.path.join(out_dir, "hold.log"), env, limit=args.mem_limit * 1e9)
    figures = read_hold(out_dir)
    if status != 0 or figures is None:
        raise RuntimeError(f"hold timing of the repaired {name} failed (exit {status}), see {out_dir}/hold.log")
    misses = len(parse_misses(os.path.join(out_dir, "hold_misses.rpt")))
    log(f"{name}: hold slack {figures[0]:.1f} ps after hold repair, {misses} endpoints miss hold, "
        f"{time.time() - start:.0f} s, peak {peak_memory(out_dir) / 1e9:.2f} GB")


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
                      f"threads: {args.equiv_threads}\n")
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
    return read_worst(folder, "wns.rpt", "worst_path.rpt")


def read_worst(folder, slack_report, path_report):
    """The worst slack and the ends of the worst path, from a level's reports."""
    slack, start, end = None, "", ""
    try:
        for line in open(os.path.join(folder, slack_report)):
            if line.startswith("worst slack"):
                slack = float(line.split()[2])
        for line in open(os.path.join(folder, path_report)):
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
    """One table of every level, the paths near the clock, and the area of every unit."""
    memo = {}
    models = load_models(args.models)
    lines = [f"Level table (setup at the slow corner, hold at the fast corner, {args.sdc})", ""]
    lines.append(f"{'level':18s} {'cells':>10s} {'flops':>9s} {'macros':>7s} {'area um2':>11s} "
                 f"{'setup ps':>9s} {'hold ps':>8s} {'repaired':>9s} {'hold':>8s} {'buffers':>8s} {'near':>5s}  "
                 "worst setup path; worst hold path; after the repair")
    status = True
    repairing = "repair" in args.steps.split(",")
    near_lines = []
    for name in post_order(tree, top, set()):
        if blocks[name]["kind"] != "macro" or (args.levels and name not in args.levels.split(",")):
            continue
        total = total_cells(args, tree, name, memo)
        timing = read_timing(args, name)
        if timing is None or timing[0] is None:
            slack_text, path = "missing", "timing report missing"
            status = False
        else:
            slack_text = f"{timing[0]:.1f}"
            path = f"{timing[1]} -> {timing[2]}"
            if timing[0] < 0:
                status = False
        used = [m for m in models.get(name, []) if m in descendants(tree, name, False, blocks)]
        if used:
            path += f" (with the models of {', '.join(used)})"

        # Hold at the fast corner on the stitched netlist, which the repair may still mend
        hold = read_hold(os.path.join(args.out, "timing", name, "hold"))
        if hold is None:
            hold_text, path = "missing", path + "; hold report missing"
            status = False
        else:
            hold_text = f"{hold[0]:.1f}"
            path += f"; hold: {hold[1]} -> {hold[2]}"
            if hold[0] < 0 and not repairing:
                status = False

        # Setup and hold after buffering and hold repair
        repair_dir = os.path.join(args.out, "timing", name, "repair")
        repaired = read_timing_dir(os.path.join(repair_dir, "synthesis"))
        repaired_hold = read_hold(os.path.join(repair_dir, "hold"))
        figures = router_figures(repair_dir)
        buffers_text = f"{figures['after']['cells'] - figures['buffered']['cells']:.0f}" if figures else "none"
        if not repairing:
            repaired_text = repaired_hold_text = buffers_text = "-"
        else:
            if repaired is None or repaired[0] is None:
                repaired_text = "missing"
                status = False
            else:
                repaired_text = f"{repaired[0]:.1f}"
                path += f"; repaired: {repaired[1]} -> {repaired[2]}"
                if repaired[0] < 0:
                    status = False
            if repaired_hold is None:
                repaired_hold_text = "missing"
                status = False
            else:
                repaired_hold_text = f"{repaired_hold[0]:.1f}"
                path += f"; repaired hold: {repaired_hold[1]} -> {repaired_hold[2]}"
                if repaired_hold[0] < 0:
                    status = False

        # Paths between blocks or at ports with less than the margin
        try:
            with open(os.path.join(args.out, "timing", name, "setup.json")) as handle:
                near = json.load(handle)
            near_text = f"{near['near']['count']}"
            near_lines.append(f"{name}: {near['near']['count']} endpoints between blocks or at ports with less "
                              f"than {near['margin']:.1f} ps ({near['all_near']} in all), "
                              f"timing/{name}/paths_near.txt")
            for kind, start_block, end_block, count, slack, start, end in near["near"]["groups"]:
                near_lines.append(f"  {kind:10s} {start_block:28s} {end_block:28s} {count:6d} {slack:9.1f}  "
                                  f"{start} -> {end}")
        except (OSError, ValueError, KeyError):
            near_text = "missing"
            status = False
        lines.append(f"{name:18s} {total['cells']:10d} {total['flops']:9d} {total['macros']:7d} "
                     f"{total['area']:11.1f} {slack_text:>9s} {hold_text:>8s} {repaired_text:>9s} "
                     f"{repaired_hold_text:>8s} {buffers_text:>8s} {near_text:>5s}  {path}")
    lines += ["", "Paths between blocks or at ports near the clock, by start and end block "
              "(kind, start, end, endpoints, worst slack, worst path)", ""] + near_lines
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
    parser.add_argument("--steps", default="synth,time", help="synth, time, hold, repair, table, equiv")
    parser.add_argument("--reuse", action="store_true", help="use every netlist at hand without checking its sources")
    parser.add_argument("--mem-limit", type=float, default=20.0,
                        help="GB for one step, and for all the steps that run side by side")
    parser.add_argument("--mem-reserve", type=float, default=1.5,
                        help="GB that the machine keeps free for others; the largest step is stopped below it")
    parser.add_argument("--near-share", type=float, default=0.1,
                        help="share of the clock period below which a path is listed as near")
    parser.add_argument("--levels", default="", help="time only these macros, by name")
    parser.add_argument("--equiv-only", default="", help="prove only these blocks")
    parser.add_argument("--equiv-skip", default="", help="leave these blocks to another run")
    parser.add_argument("--equiv-wall", type=int, default=1800, help="seconds for one proof")
    parser.add_argument("--equiv-threads", type=int, default=4, help="threads of one proof")
    args = parser.parse_args()
    steps = args.steps.split(",")
    blocks = load_blocks(args.blocks)
    args.blocks_table = blocks
    if args.top not in blocks:
        sys.exit(f"synth-block: {args.top} is not in {args.blocks}")
    sources = read_sources(args.file_list)
    SETTINGS["reserve"] = args.mem_reserve * 1e9
    scheduler = Scheduler(args)
    tree_path = os.path.join(args.out, "tree.json")
    if args.reuse and "synth" not in steps and os.path.exists(tree_path):
        with open(tree_path) as handle:
            tree = json.load(handle)
        below = set([args.top] + descendants(tree, args.top, False, blocks))
        tree = {name: children for name, children in tree.items() if name in below}
        log(f"{len(tree)} blocks under {args.top} taken as stitched before")
    else:
        start = time.time()
        tree = walk(args, blocks, args.top, sources, scheduler)
        stitch(args, blocks, tree)
        log(f"{len(tree)} blocks under {args.top} synthesized and stitched in {args.out}, "
            f"{time.time() - start:.0f} s")
    ok = True
    level_steps = [step for step in ("time", "hold", "repair") if step in steps]
    if level_steps:
        start = time.time()
        levels = Levels(args, blocks, tree, args.top, scheduler)
        failed = scheduler.run(levels.tasks(level_steps))
        log(f"{', '.join(level_steps)} of {len(levels.levels)} levels took {time.time() - start:.0f} s"
            + (f", failed: {' '.join(sorted(failed))}" if failed else ""))
        ok = not failed
    if "table" in steps:
        ok = summary(args, blocks, tree, args.top) and ok
    if "equiv" in steps:
        ok = equivalence(args, blocks, tree, args.top) and ok
    if not ok:
        sys.exit(1)


if __name__ == "__main__":
    main()
