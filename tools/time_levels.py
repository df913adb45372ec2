#!/usr/bin/env python3
"""Timing, buffering and hold repair of the stitched macro levels."""

import argparse
import hashlib
import json
import os
import re
import shutil
import sys
import time

from synth_block import STEP_WALL, TOOLS, descendants, load_blocks, log, post_order, run_steps, run_tool

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (\S+), from (\S+)$")
EMPTY_REPORT = ("no path is found", "no paths found.")
ROUTER_KEYS = {"worst slack": "setup", "worst hold slack": "hold", "cells": "cells"}


def clock_period(sdc):
    text = open(sdc).read()
    values = dict(re.findall(r"^\s*set\s+(\w+)\s+([0-9.]+)\s*$", text, re.M))
    match = re.search(r"create_clock\b[^\n]*-period\s+\$?([0-9.]+|\w+)", text)
    if not match:
        sys.exit(f"synth: {sdc} creates no clock with a period")
    return float(values.get(match.group(1), match.group(1)))


def read_worst(folder, slack_report="wns.rpt", path_report="worst_path.rpt"):
    """The worst slack and the ends of the worst path, or None when a report lacks them."""
    try:
        slacks = [float(line.split()[2]) for line in open(os.path.join(folder, slack_report))
                  if line.startswith("worst slack")]
        text = open(os.path.join(folder, path_report)).read()
    except (OSError, ValueError, IndexError):
        return None
    starts = re.findall(r"^Startpoint (\S+),", text, re.M)
    ends = re.findall(r"^Endpoint (\S+),", text, re.M)
    if len(slacks) != 1 or not starts or not ends:
        return None
    return slacks[0], starts[-1], ends[-1]


def read_endpoints(path):
    """Every endpoint line of a report as (start, end, slack); any other line fails."""
    found = []
    for line in open(path):
        match = ENDPOINT.match(line.strip())
        if match:
            found.append((match.group(3), match.group(1), float(match.group(2))))
        elif line.strip() and not (line.strip().lower() in EMPTY_REPORT and not found):
            raise RuntimeError(f"{path}: line not understood: {line.strip()}")
    return found


def router_figures(folder):
    """Setup, hold and cells of the router as stitched, after buffering and after hold repair."""
    figures = {}
    for when in ("before", "buffered", "after"):
        path = os.path.join(folder, f"{when}_wns.rpt")
        if os.path.exists(path):
            found = {ROUTER_KEYS[key]: float(value) for key, value in
                     re.findall(r"^(worst slack|worst hold slack|cells) (\S+)$", open(path).read(), re.M)}
            if len(found) == len(ROUTER_KEYS):
                figures[when] = found
    return figures


def model_lef(lib):
    """An abstract of a block model, pins only, so that the router can link it before placement."""
    text = open(lib).read()
    cell = re.search(r'cell \("?(\w+)"?\)', text).group(1)
    side = max(1.0, round(float(re.search(r"area : ([0-9.]+);", text).group(1)) ** 0.5, 3))
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', "", f"MACRO {cell}", "  CLASS BLOCK ;",
             "  ORIGIN 0 0 ;", f"  SIZE {side} BY {side} ;"]
    for pin, direction in re.findall(r'pin ?\("([^"]+)"\) \{\s*direction : (\w+);', text):
        lines += [f"  PIN {pin}", f"    DIRECTION {direction.upper()} ;", "    USE SIGNAL ;", "    PORT",
                  "      LAYER M4 ;", "        RECT 0 0 0.024 0.024 ;", "    END", f"  END {pin}"]
    with open(lib[:-4] + ".lef.part", "w") as handle:
        handle.write("\n".join(lines + [f"END {cell}", "", "END LIBRARY", ""]))
    os.replace(lib[:-4] + ".lef.part", lib[:-4] + ".lef")
    return lib[:-4] + ".lef"


class Levels:
    def __init__(self, args, blocks, tree):
        self.args, self.blocks, self.tree = args, blocks, tree
        self.models, self.routers = {}, set()
        for line in open(args.models):
            words = line.split("#", 1)[0].split()
            if words:
                self.models[words[0]] = [word for word in words[1:] if word != "router"]
                if "router" in words[1:]:
                    self.routers.add(words[0])
        self.near = args.near_share * clock_period(args.sdc)
        self.netlists, self.steps = {}, {}

    def path(self, *parts):
        return os.path.join(self.args.out, *parts)

    def libs(self, names, corner=""):
        return [self.path("models", f"{name}{corner}.lib") for name in names]

    def own(self, name):
        """Cells, flops, macros and area of a block without its child blocks."""
        counts = {"cells": 0, "flops": 0, "macros": 0, "area": 0.0}
        for line in open(self.path("units", name, "cells.rpt")):
            words = line.split()
            if len(words) == 3 and words[0].isdigit() and words[1] != "-" and words[2] != "cells" \
                    and not words[2].startswith("dfc_"):
                counts["cells"] += int(words[0])
                counts["area"] += float(words[1])
                counts["flops"] += int(words[0]) if words[2].startswith(("DFF", "ASYNC_DFF")) else 0
                counts["macros"] += int(words[0]) if words[2].startswith(("fakeram", "fakeregfile")) else 0
        return counts

    def total(self, name):
        counts = self.own(name)
        text = open(self.path("units", name, f"{name}.v")).read()
        for child in self.tree[name]:
            copies = len(re.findall(rf"^\s+{re.escape(child)}\s+(?:\\\S+|\w+)\s*\(", text, re.M))
            for key, value in self.total(child).items():
                counts[key] += copies * value
        return counts

    def timing_use(self, name):
        return [model for model in self.models.get(name, []) if model in descendants(self.tree, name)]

    def placed(self, name):
        """The macros that a level places, found through the units between."""
        found = []
        for child in self.tree[name]:
            found += [child] if self.blocks[child]["kind"] == "macro" else self.placed(child)
        return list(dict.fromkeys(found))

    def buffered(self, name):
        """A level with no cells of its own beside its macros has nothing to buffer."""
        return not (self.tree[name] and self.own(name)["cells"] == 0
                    and all(self.blocks[child]["kind"] == "macro" for child in self.tree[name]))

    def repaired(self, name):
        """The repaired netlists that make up a level, the models they use and the levels they come from."""
        if self.buffered(name):
            return [self.path("timing", name, "repair", "repaired.v")], self.placed(name), [name]
        files, fixed, below = [self.path("units", name, f"{name}.v")], [], []
        for child in self.tree[name]:
            for mine, theirs in zip((files, fixed, below), self.repaired(child)):
                mine += [item for item in theirs if item not in mine]
        return files, fixed, below

    def netlist(self, name, use):
        """A level's netlist files with the modelled blocks left as cells.

        Each module goes in a file of its own, because gatesyn reads a very
        large single file through its slow path. A module that two children
        share is written once for each, renamed for the second.
        """
        if not use:
            return [self.path("netlists", f"{name}_full.v")]
        tag = "timing" if use == self.timing_use(name) else "repair"
        folder = self.path("netlists", f"{name}_{tag}")
        if folder in self.netlists:
            return self.netlists[folder]
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        files, written = [], set()
        for child in self.tree[name]:
            if child in use or child in written:
                continue
            parts, queue = [], [child]
            while queue:
                part = queue.pop(0)
                if part not in use and part not in parts:
                    parts.append(part)
                    queue += self.tree[part]
            renames = {part: f"{part}__{child}" for part in parts if part in written}
            for part in reversed(parts):
                source = self.path("units", part, f"{part}.v")
                if renames:
                    text = open(source).read()
                    for old, new in renames.items():
                        text = re.sub(rf"^(module |\s+){re.escape(old)}(\s*\(|\s+(?:\\|[A-Za-z_]))",
                                      lambda match, new=new: match.group(1) + new + match.group(2), text, flags=re.M)
                    source = os.path.join(folder, f"{renames.get(part, part)}.v")
                    with open(source, "w") as handle:
                        handle.write(text)
                files.append(source)
            written.update(parts)
        self.netlists[folder] = files + [self.path("units", name, f"{name}.v")]
        return self.netlists[folder]

    def laypnr(self, label, script, log_path, env):
        run_tool(label, ["laypnr", "-no_init", "-exit", "-threads", str(self.args.threads),
                         os.path.join(TOOLS, script)], log_path, os.path.splitext(log_path)[0] + ".time", env)

    def extract(self, name, below, netlist):
        """Timing models of a block at both corners, written again only when their inputs changed."""
        lib, lib_fast = self.libs([name])[0], self.libs([name], "_fast")[0]
        below_libs, below_fast = self.libs(below), self.libs(below, "_fast")
        digest = hashlib.sha256()
        for path in netlist + below_libs + below_fast + [os.path.join(TOOLS, "block_model.tcl")]:
            digest.update(open(path, "rb").read())
        key = digest.hexdigest()
        if all(map(os.path.exists, (lib, lib_fast, lib + ".key"))) and open(lib + ".key").read() == key:
            log(f"{name}: its timing models are up to date")
        else:
            log(f"{name}: extracting its timing models" + (f" with the models of {', '.join(below)}" if below else ""))
            env = dict(os.environ, MODEL_TOP=name, MODEL_NETLIST=" ".join(netlist), MODEL_SDC=self.args.model_sdc,
                       MODEL_LIB=lib + ".part", MODEL_LIB_FAST=lib_fast + ".part",
                       MODEL_BELOW=" ".join(below_libs), MODEL_BELOW_FAST=" ".join(below_fast))
            self.laypnr(f"{name} models", "block_model.tcl", self.path("models", f"{name}.log"), env)
            os.replace(lib + ".part", lib)
            os.replace(lib_fast + ".part", lib_fast)
            with open(lib + ".key", "w") as handle:
                handle.write(key)
        model_lef(lib)

    def setup(self, name, netlist, use, folder, label):
        """Setup at the slow corner, with every endpoint that has less than the margin."""
        os.makedirs(folder, exist_ok=True)
        libs = " ".join(self.libs(use))
        if name in self.routers:
            env = dict(os.environ, ROUTER_TOP=name, ROUTER_NETLIST=" ".join(netlist), ROUTER_SDC=self.args.sdc,
                       ROUTER_OUT=folder, ROUTER_MODELS=libs, ROUTER_NEAR=f"{self.near}")
            self.laypnr(label, "time_block_router.tcl", os.path.join(folder, "time.log"), env)
        else:
            run_tool(label, ["gatesyn", os.path.join(TOOLS, "time_block.tcl"), name, " ".join(netlist),
                             self.args.sdc, folder, str(self.args.threads), libs, f"{self.near}"],
                     os.path.join(folder, "time.log"), os.path.join(folder, "time.time"))
        figures = read_worst(folder)
        if figures is None:
            raise RuntimeError(f"{label}: no worst slack or path in {folder}")
        log(f"{label}: setup slack {figures[0]:.1f} ps")
        return figures

    def hold(self, name, netlist, use, folder, label):
        """Hold at the fast corner, with every endpoint that misses."""
        os.makedirs(folder, exist_ok=True)
        env = dict(os.environ, HOLD_TOP=name, HOLD_NETLIST=" ".join(netlist), HOLD_SDC=self.args.sdc,
                   HOLD_OUT=folder, HOLD_MODELS=" ".join(self.libs(use, "_fast")))
        self.laypnr(label, "hold_block.tcl", os.path.join(folder, "hold.log"), env)
        figures = read_worst(folder, "hold_wns.rpt", "hold_path.rpt")
        if figures is None:
            raise RuntimeError(f"{label}: no worst hold slack or path in {folder}")
        misses = read_endpoints(os.path.join(folder, "hold_misses.rpt"))
        log(f"{label}: hold slack {figures[0]:.1f} ps, {len(misses)} endpoints miss")

    def classify(self, name, reports, out_path, title, kinds):
        """List the endpoints of the given kinds, grouped by the blocks at either end of the path."""
        paths = {}

        def visit(block, prefix):
            text = open(self.path("units", block, f"{block}.v")).read()
            for child in self.tree[block]:
                for instance in re.findall(rf"^\s+{re.escape(child)}\s+(\\\S+|\w+)\s*\(", text, re.M):
                    paths[prefix + instance.lstrip("\\")] = child
                    visit(child, prefix + instance.lstrip("\\") + ".")

        visit(name, "")
        worst = {}
        for report in reports:
            for start, end, slack in read_endpoints(report):
                worst[(start, end)] = min(slack, worst.get((start, end), slack))
        entries = []
        for (start, end), slack in worst.items():
            sides = []
            for point in (start.replace("\\", ""), end.replace("\\", "")):
                instance = point.rsplit("/", 1)[0].replace("/", ".")
                owners = [path for path in paths if instance.startswith(path + ".")]
                sides.append("port" if "/" not in point else max(owners, key=len, default=name))
            kind = "port" if "port" in sides else "inter-unit" if sides[0] != sides[1] else "in-unit"
            entries.append((slack, kind, sides[0], start, sides[1], end))
        listed = [entry for entry in sorted(entries) if entry[1] in kinds]
        groups = {}
        for slack, kind, start_block, start, end_block, end in listed:
            groups.setdefault((kind, start_block, end_block), [0, slack, start, end])[0] += 1
        with open(out_path, "w") as handle:
            handle.write(f"# {name}: {title}, {len(listed)} endpoints of kinds {', '.join(kinds)} "
                         f"of {len(entries)} in all\n"
                         "# by start and end: kind, start block, end block, endpoints, worst slack, worst path\n")
            for (kind, start_block, end_block), (count, slack, start, end) in groups.items():
                handle.write(f"#   {kind:10s} {start_block:28s} {end_block:28s} {count:6d} {slack:9.1f}  "
                             f"{start} -> {end}\n")
            for slack, kind, start_block, start, end_block, end in listed:
                handle.write(f"{slack:10.1f}  {kind:10s}  {start_block:28s} {start}  ->  {end_block:28s} {end}\n")
        return len(listed), len(entries)

    def time(self, name, netlist, use):
        folder = self.path("timing", name)
        self.setup(name, netlist, use, folder, f"{name} setup")
        near_reports = [os.path.join(folder, f"{kind}.rpt") for kind in ("near", "near_inputs", "near_outputs")]
        listed, _ = self.classify(name, near_reports, os.path.join(folder, "paths_near.txt"),
                                  f"setup at the slow corner with less than {self.near:.1f} ps", ("inter-unit", "port"))
        _, total = self.classify(name, near_reports[:1], os.path.join(folder, "paths_all_near.txt"),
                                 f"setup at the slow corner with less than {self.near:.1f} ps",
                                 ("inter-unit", "port", "in-unit"))
        log(f"{name}: {listed} endpoints between blocks or at ports and {total} in all have less than "
            f"{self.near:.1f} ps")

    def stitched_hold(self, name, netlist, use):
        folder = self.path("timing", name, "hold")
        self.hold(name, netlist, use, folder, f"{name} hold")
        self.classify(name, [os.path.join(folder, "hold_misses.rpt")], os.path.join(folder, "paths_hold.txt"),
                      "hold at the fast corner below 0 ps", ("inter-unit", "port", "in-unit"))

    def repair(self, name, fixed, netlist):
        """Buffer a level in the router and repair its hold, with the macros it places as models."""
        folder = self.path("timing", name, "repair")
        os.makedirs(folder, exist_ok=True)
        libs = self.libs(fixed)
        env = dict(os.environ, REPAIR_TOP=name, REPAIR_NETLIST=" ".join(netlist), REPAIR_SDC=self.args.sdc,
                   REPAIR_OUT=folder, REPAIR_MODELS=" ".join(libs),
                   REPAIR_MODELS_FAST=" ".join(self.libs(fixed, "_fast")),
                   REPAIR_LEFS=" ".join(lib[:-4] + ".lef" for lib in libs))
        self.laypnr(f"{name} repair", "repair_block.tcl", os.path.join(folder, "repair.log"), env)
        figures = router_figures(folder)
        if len(figures) != 3 or not os.path.exists(os.path.join(folder, "repaired.v")):
            raise RuntimeError(f"{name} repair: figures or netlist missing in {folder}")
        log(f"{name} repair: router hold {figures['buffered']['hold']:.1f} ps before and "
            f"{figures['after']['hold']:.1f} ps after, {figures['after']['cells'] - figures['buffered']['cells']:.0f} "
            "cells added")

    def retime(self, name, fixed, repaired):
        folder = self.path("timing", name, "repair")
        slack, start, end = self.setup(name, repaired, fixed, os.path.join(folder, "synthesis"),
                                       f"{name} setup after repair")
        lines = [name + (f" with the models of {', '.join(fixed)}" if fixed else "")]
        figures = router_figures(folder)
        if figures:
            before, buffered, after = figures["before"], figures["buffered"], figures["after"]
            lines += [f"router, no wires: setup {before['setup']:.1f} ps as stitched, {buffered['setup']:.1f} ps "
                      f"after buffering, {after['setup']:.1f} ps after hold repair",
                      f"router, fast corner: hold {before['hold']:.1f} ps as stitched, {buffered['hold']:.1f} ps "
                      f"after buffering, {after['hold']:.1f} ps after hold repair",
                      f"cells: {before['cells']:.0f} as stitched, {buffered['cells'] - before['cells']:.0f} added by "
                      f"buffering, {after['cells'] - buffered['cells']:.0f} by hold repair"]
        else:
            lines.append(f"the repaired netlists of {', '.join(self.repaired(name)[2])}")
        lines.append(f"setup after hold repair: {slack:.1f} ps, {start} -> {end}")
        with open(os.path.join(folder, "summary.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")

    def model(self, name):
        step = f"model:{name}"
        if step not in self.steps:
            below = self.timing_use(name)
            deps = [self.model(child) for child in below]
            netlist = self.netlist(name, below)
            self.steps[step] = (deps, lambda: self.extract(name, below, netlist))
        return step

    def plan(self, levels):
        """Every step of every level, with the steps that each waits for."""

        # Plan the model extractions first, so that the longest chain of steps starts early
        for name in levels:
            for child in self.timing_use(name) + self.repaired(name)[1]:
                self.model(child)

        for name in levels:
            use = self.timing_use(name)
            netlist = self.netlist(name, use)
            deps = [self.model(child) for child in use]
            self.steps[f"time:{name}"] = (deps, lambda name=name, netlist=netlist, use=use:
                                          self.time(name, netlist, use))
            self.steps[f"hold:{name}"] = (deps, lambda name=name, netlist=netlist, use=use:
                                          self.stitched_hold(name, netlist, use))
            repaired, fixed, below = self.repaired(name)
            deps = [self.model(child) for child in fixed]
            if self.buffered(name):
                netlist = self.netlist(name, fixed)
                self.steps[f"repair:{name}"] = (deps, lambda name=name, fixed=fixed, netlist=netlist:
                                                self.repair(name, fixed, netlist))
                deps = [f"repair:{name}"]
            else:
                log(f"{name}: holds no cells of its own beside its macros, so it is timed on their repaired netlists")
                deps += [f"repair:{level}" for level in below]
            self.steps[f"retime:{name}"] = (deps, lambda name=name, fixed=fixed, repaired=repaired:
                                            self.retime(name, fixed, repaired))
            self.steps[f"rehold:{name}"] = (deps, lambda name=name, fixed=fixed, repaired=repaired: self.hold(
                name, repaired, fixed, self.path("timing", name, "repair", "hold"), f"{name} hold after repair"))
        return self.steps

    def table(self, top):
        """One row for each block: its size, its synthesis slack and, for a macro, its timing."""
        ok, rows = True, []
        for name in post_order(self.tree, top, set()):
            macro = self.blocks[name]["kind"] == "macro"
            counts = self.total(name) if macro else self.own(name)
            slacks = [line.split()[2] for line in open(self.path("units", name, "results.rpt"))
                      if line.startswith("worst slack")]
            row = [name, counts["cells"], counts["flops"], counts["macros"], f"{counts['area']:.1f}",
                   slacks[0] if slacks else "missing"]
            ok = ok and bool(slacks)
            if not macro:
                rows.append(row + ["-"] * 6 + [""])
                continue
            folder = self.path("timing", name)
            figures = [read_worst(folder), read_worst(os.path.join(folder, "hold"), "hold_wns.rpt", "hold_path.rpt"),
                       read_worst(os.path.join(folder, "repair", "synthesis")),
                       read_worst(os.path.join(folder, "repair", "hold"), "hold_wns.rpt", "hold_path.rpt")]
            row += ["missing" if figure is None else f"{figure[0]:.1f}" for figure in figures]

            # Count a stitched hold miss only when the repair leaves it
            ok = ok and all(figure is not None for figure in figures)
            ok = ok and all(figure[0] >= 0 for figure in figures[:1] + figures[2:] if figure is not None)
            router = router_figures(os.path.join(folder, "repair"))
            row.append(f"{router['after']['cells'] - router['buffered']['cells']:.0f}" if len(router) == 3 else "-")
            try:
                row.append(sum(1 for line in open(os.path.join(folder, "paths_near.txt")) if not line.startswith("#")))
            except OSError:
                row.append("missing")
                ok = False
            path = "" if figures[0] is None else f"{figures[0][1]} -> {figures[0][2]}"
            if self.timing_use(name):
                path += f" (models of {', '.join(self.timing_use(name))})"
            rows.append(row + [path])
        heads = ["block", "cells", "flops", "macros", "area um2", "synth ps", "setup ps", "hold ps",
                 "repaired", "hold", "hold cells", "near", "worst setup path"]
        widths = [max(len(str(row[column])) for row in rows + [heads]) for column in range(len(heads) - 1)]
        lines = [f"Blocks under {top}: setup at the slow corner, hold at the fast corner, as stitched and after "
                 "buffering and hold repair. A macro counts everything below it, a unit its own cells.", ""]
        for row in [heads] + rows:
            lines.append("  ".join(f"{str(cell):{'<' if column == 0 else '>'}{widths[column]}}"
                                   for column, cell in enumerate(row[:-1])) + "  " + row[-1])
        text = "\n".join(lines) + "\n"
        with open(self.path(f"summary_{top}.txt"), "w") as handle:
            handle.write(text)
        print(text, end="", flush=True)
        return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", default="syn/blocks.txt")
    parser.add_argument("--sdc", default="syn/dfc_top.sdc")
    parser.add_argument("--models", default="syn/block_models.txt")
    parser.add_argument("--model-sdc", default="syn/block_model.sdc")
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", default="dfc_top")
    parser.add_argument("--threads", type=int, default=2, help="threads of one run")
    parser.add_argument("--jobs", type=int, default=3, help="runs at once")
    parser.add_argument("--step-wall", type=int, default=3600, help="seconds for one run")
    parser.add_argument("--near-share", type=float, default=0.1, help="share of the period that counts as near")
    args = parser.parse_args()
    STEP_WALL[0] = args.step_wall
    blocks = load_blocks(args.blocks)
    tree = json.load(open(os.path.join(args.out, "tree.json")))
    if args.top not in tree:
        sys.exit(f"synth: {args.top} has not been synthesized in {args.out}")
    tree = {name: tree[name] for name in [args.top] + descendants(tree, args.top)}

    # Clear the reports of every level, so that a step that does not run leaves its figures missing
    levels = [name for name in post_order(tree, args.top, set()) if blocks[name]["kind"] == "macro"]
    for name in levels:
        shutil.rmtree(os.path.join(args.out, "timing", name), ignore_errors=True)
    os.makedirs(os.path.join(args.out, "models"), exist_ok=True)

    start = time.time()
    flow = Levels(args, blocks, tree)
    failed = run_steps(flow.plan(levels), args.jobs)
    log(f"{len(levels)} levels timed and repaired in {time.time() - start:.0f} s"
        + (f", failed: {' '.join(sorted(failed))}" if failed else ""))
    if not flow.table(args.top) or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
