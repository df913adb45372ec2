#!/usr/bin/env python3
"""Layout summary table"""

import argparse
import json
import sys
from pathlib import Path

FIELDS = [
    ("design", str, "Design"),
    ("cells", int, "Cells"),
    ("macros", int, "Macros"),
    ("cell_area_um2", float, "Cell area (um2)"),
    ("core_area_um2", float, "Core area (um2)"),
    ("die_area_um2", float, None),
    ("utilization_pct", float, "Util. (%)"),
    ("setup_wns_wc_ps", float, "WNS WC (ps)"),
    ("setup_tns_wc_ps", float, "TNS WC (ps)"),
    ("hold_wns_bc_ps", float, "Hold WNS BC (ps)"),
    ("hold_tns_bc_ps", float, None),
    ("setup_wns_bc_ps", float, "WNS BC (ps)"),
    ("hold_wns_wc_ps", float, "Hold WNS WC (ps)"),
    ("unrouted_nets", int, "Unrouted"),
    ("route_drc", int, "DRC"),
    ("antenna_nets", int, "Antenna"),
    ("power_wc_w", float, "Power WC (mW)"),
    ("unit_latency_ps", float, "Unit latency (ps)"),
    ("hold_cells", int, "Hold cells"),
]


def read_summary(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != 2:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        values[words[0]] = words[1]
    summary = {}
    for key, kind, _ in FIELDS:
        if key not in values:
            raise ValueError(f"{path}: no {key}")
        summary[key] = kind(values[key])
    extra = set(values) - {key for key, _, _ in FIELDS}
    if extra:
        raise ValueError(f"{path}: unknown {', '.join(sorted(extra))}")
    return summary


def read_equivalence(path):
    words = path.read_text().split()
    if words[:1] != ["equivalence"] or len(words) != 2 or words[1] not in ("pass", "fail"):
        raise ValueError(f"{path}: cannot parse '{' '.join(words)}'")
    return words[1]


def read_sizes(path):
    sizes = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            sizes[words[0]] = words[2]
    return sizes


def failures(summary):
    found = []
    if summary["setup_wns_wc_ps"] < 0:
        found.append("setup at WC")
    if summary["hold_wns_bc_ps"] < 0:
        found.append("hold at BC")
    if summary["unrouted_nets"]:
        found.append("unrouted nets")
    if summary["route_drc"]:
        found.append("router DRC")
    if summary["antenna_nets"]:
        found.append("antennas")
    if summary["equivalence"] != "pass":
        found.append("equivalence")
    return found


# Flow steps that write metrics, in order, with the prefix of their keys
STEPS = [
    ("2_1_floorplan", "floorplan"),
    ("3_3_place_gp", "globalplace"),
    ("3_4_place_resized", "placeopt"),
    ("3_5_place_dp", "detailedplace"),
    ("4_1_cts", "cts"),
    ("5_1_grt", "globalroute"),
    ("6_report", "finish"),
]

STEP_FIELDS = [
    ("design__instance__count__stdcell", int, "Cells"),
    ("design__instance__count__macros", int, "Macros"),
    ("design__instance__area__stdcell", float, "Cell area (um2)"),
    ("design__instance__utilization", float, "Util. with macros (%)"),
    ("timing__setup__ws", float, "Setup WNS (ps)"),
    ("timing__setup__tns", float, "Setup TNS (ps)"),
    ("timing__hold__ws", float, "Hold WNS (ps)"),
    ("power__total", float, "Power (mW)"),
]


def steps_reached(logs):
    """Steps with metrics, last first, and the last step that wrote a log"""
    reached = []
    for step, prefix in STEPS:
        path = logs / f"{step}.json"
        if path.is_file():
            reached.insert(0, (step, prefix, path))
    started = sorted(path.stem for path in logs.glob("[0-9]_*.log"))
    return reached, started[-1] if started else None


def read_step(step, prefix, path):
    metrics = json.loads(path.read_text())
    row = [step]
    for key, kind, _ in STEP_FIELDS:
        name = f"{prefix}__{key}"
        if name not in metrics:
            raise ValueError(f"{path}: no {name}")
        value = kind(metrics[name])
        if key == "design__instance__utilization":
            value *= 100
        if key == "power__total":
            value *= 1000
        row.append(f"{value:,.1f}" if kind is float else f"{value:,}")
    return row


def print_table(header, rows):
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(text.rjust(width) for text, width in zip(row, widths)))


def cell(key, value):
    if key == "power_wc_w":
        return f"{value * 1000:.1f}"
    if isinstance(value, float):
        return f"{value:,.1f}"
    if isinstance(value, int):
        return f"{value:,}"
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--levels", required=True, type=Path)
    parser.add_argument("levels_run", nargs="+", metavar="level")
    args = parser.parse_args()

    sizes = read_sizes(args.levels)
    unknown = [level for level in args.levels_run if level not in sizes]
    if unknown:
        print(f"report: no level {', '.join(unknown)} in {args.levels}")
        return 1
    columns = [(key, title) for key, _, title in FIELDS if title] + [("equivalence", "Equiv.")]
    rows = []
    partial = []
    status = 0
    for level in args.levels_run:
        reports = args.work / "reports" / args.platform / level / args.variant
        path = reports / "level_summary.rpt"
        print(f"report: reading {path}")
        if not path.is_file():
            print(f"report: {level} has no summary, so it did not finish")
            status = 1
            logs = args.work / "logs" / args.platform / level / args.variant
            reached, started = steps_reached(logs)
            if started:
                print(f"report: {level} last started {started}")
            for step, prefix, step_path in reached:
                print(f"report: reading {step_path}")
                try:
                    partial.append([level] + read_step(step, prefix, step_path))
                    break
                except ValueError as error:
                    print(f"report: {error}")
            continue
        try:
            summary = read_summary(path)
            equivalence = reports / "level_equiv.rpt"
            if not equivalence.is_file():
                raise ValueError(f"{equivalence} is missing")
            summary["equivalence"] = read_equivalence(equivalence)
        except ValueError as error:
            print(f"report: {error}")
            status = 1
            continue
        failed = failures(summary)
        if failed:
            print(f"report: {level} fails {', '.join(failed)}")
            status = 1
        rows.append([level, sizes[level]] + [cell(key, summary[key]) for key, _ in columns] +
                    ["fail" if failed else "pass"])

    header = ["Level", "Size"] + [title for _, title in columns] + ["Result"]
    print_table(header, rows)
    if partial:
        print("report: levels that did not finish, at the last step with metrics")
        print_table(["Level", "Step"] + [title for _, _, title in STEP_FIELDS], partial)
    skipped = [level for level in sizes if level not in args.levels_run]
    if skipped:
        print(f"report: not run in this call: {' '.join(skipped)}")
    if status:
        print("report: layout FAILED")
    else:
        print("report: every level passed")
    return status


if __name__ == "__main__":
    sys.exit(main())
