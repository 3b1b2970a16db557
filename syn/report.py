#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and layout summaries from flow reports
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
DESIGN = "bk_dtof_sensor"
TOP = "bk_dtof_sensor"
CORE = "bk_dtof_core"
CORNERS = ("slow", "fast")
MACRO_PREFIX = "RM_IHPSG13_"
FLOP_PREFIXES = ("sg13g2_dfrbp", "sg13g2_sdfbbp", "sg13g2_sdfrbp")
LATCH_PREFIXES = ("sg13g2_dlh", "sg13g2_dll")
STAT_ROW = re.compile(r"^\s+(\d+)\s+(\S+) (.*)$")


class ReportError(Exception):
    pass


def base_name(module):
    return module.lstrip("\\").split("$")[0]


def print_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)))
    print(rule)
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    print(rule)


# =============================================================================
# Report files
# =============================================================================

def parse_stat(path):
    """Cells of each module and its submodule counts from synth_stat.txt."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    modules = {}
    current = group = None
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1).lstrip("\\")
            current = None if name == "design hierarchy" else name
            if current:
                modules[current] = {"types": {}, "subs": {}}
            continue
        row = STAT_ROW.match(line) if current else None
        if not row:
            continue
        count, label = int(row.group(1)), row.group(3)
        if not label.startswith(" "):
            group = label.strip()
        elif group in ("cells", "submodules"):
            modules[current]["types" if group == "cells" else "subs"][label.strip().lstrip("\\")] = count
    if TOP not in modules:
        raise ReportError(f"{path} has no section for {TOP}")
    return modules


def totals(modules, name):
    """Cells, flops, latches and macros below one module."""
    module = modules.get(name)
    if module is None:
        raise ReportError(f"module {name} is instantiated but has no statistics")
    count = {"cells": 0, "flops": 0, "latches": 0, "macros": 0}
    for cell, number in module["types"].items():
        if cell.startswith(MACRO_PREFIX):
            count["macros"] += number
        elif cell not in modules:
            count["cells"] += number
            count["flops"] += number * cell.startswith(FLOP_PREFIXES)
            count["latches"] += number * cell.startswith(LATCH_PREFIXES)
    for sub, number in module["subs"].items():
        if not sub.startswith(MACRO_PREFIX):
            for key, value in totals(modules, sub).items():
                count[key] += number * value
    return count


def parse_sta(path):
    """Key and value lines of the summary section written by sta.tcl."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    for section in ("== summary", "== detail", "== end"):
        if section not in text:
            raise ReportError(f"{path} has no '{section}' section")
    summary, units = {}, []
    for line in text.split("== detail")[0].splitlines()[1:]:
        fields = line.split()
        if len(fields) == 2:
            summary[fields[0]] = fields[1]
        elif len(fields) == 8 and fields[0] == "unit":
            units.append(fields[1:])
        elif not (len(fields) == 5 and fields[0] == "path"):
            raise ReportError(f"{path}: unparsed line '{line}'")
    for delay in ("max", "min"):
        for key in (f"worst_{delay}", f"endpoints_{delay}", f"violators_{delay}"):
            if key not in summary:
                raise ReportError(f"{path} summary lacks {key}")
        if summary[f"worst_{delay}"] == "none":
            raise ReportError(f"{path} has no {delay} paths, the constraints did not apply")
    return summary, units


# =============================================================================
# Synthesis: cells per unit and slack before placement
# =============================================================================

def synth(reports):
    modules = parse_stat(reports / "synth_stat.txt")
    core = [name for name in modules if base_name(name) == CORE]
    if len(core) != 1:
        raise ReportError(f"expected one {CORE} in the statistics, found {len(core)}")
    units = {}
    for parent in (TOP, core[0]):
        for sub, number in modules[parent]["subs"].items():
            if base_name(sub) != CORE and not sub.startswith(MACRO_PREFIX):
                row = units.setdefault(base_name(sub), {"inst": 0, "cells": 0, "flops": 0, "macros": 0})
                row["inst"] += number
                for key, value in totals(modules, sub).items():
                    if key in row:
                        row[key] += number * value
    glue = totals(dict(modules, **{core[0]: dict(modules[core[0]], subs={})}), core[0])
    units["core glue"] = dict(glue, inst=1)
    whole = totals(modules, TOP)
    rows = [[name, row["inst"], row["cells"], row["flops"], row["macros"]]
            for name, row in sorted(units.items(), key=lambda item: -item[1]["cells"])]
    rows.append(["total", "", whole["cells"], whole["flops"], whole["macros"]])
    print_table(["Unit", "Inst", "Cells", "Flops", "Macros"], rows)
    print(f"latches {whole['latches']}")

    failing = whole["latches"] > 0
    for corner in CORNERS:
        summary, unit_rows = parse_sta(reports / f"sta_synth_{corner}.rpt")
        print(f"\n{corner}: setup {summary['worst_max']} ns "
              f"({summary['violators_max']} of {summary['endpoints_max']} failing), "
              f"hold {summary['worst_min']} ns "
              f"({summary['violators_min']} of {summary['endpoints_min']} failing)")
        print_table(["Unit", "Setup (ns)", "Start", "End"],
                    [[unit, slack, start, end] for delay, unit, slack, _, _, start, end
                     in sorted(unit_rows, key=lambda row: float(row[2])) if delay == "max"])
        failing |= float(summary["worst_max"]) < 0
    return failing


# =============================================================================
# Layout: one row per block
# =============================================================================

def layout(build, blocks):
    rows, failing, missing = [], False, []
    for block in blocks:
        try:
            row, block_failing = layout_row(build, block)
        except ReportError as error:
            missing.append(str(error))
            continue
        rows.append(row)
        failing |= block_failing
    if rows:
        print_table(["Block", "Cells", "Macros", "Cell um2", "Slow setup", "Slow hold",
                     "Fast setup", "Fast hold", "DRC", "Unrouted"], rows)
    if missing:
        raise ReportError("\n".join(missing))
    return failing


def layout_row(build, block):
    """Figures of one routed block and whether it fails."""
    failing = False
    variant = f"block_{block}"
    reports = build / "reports" / PLATFORM / DESIGN / variant
    metrics = build / "logs" / PLATFORM / DESIGN / variant / "5_2_route.json"
    if not metrics.is_file():
        raise ReportError(f"{metrics} is missing, block {block} was not routed")
    drc = json.loads(metrics.read_text()).get("detailedroute__route__drc_errors")
    if drc is None:
        raise ReportError(f"{metrics} has no router DRC count")
    row = [block]
    for corner in CORNERS:
        summary, _ = parse_sta(reports / f"sta_layout_{corner}.rpt")
        for key in ("cells", "cell_area", "macros", "unrouted_nets"):
            if key not in summary:
                raise ReportError(f"{reports}/sta_layout_{corner}.rpt lacks {key}")
        if corner == CORNERS[0]:
            row += [summary["cells"], summary["macros"], summary["cell_area"]]
        row += [summary["worst_max"], summary["worst_min"]]
        failing |= float(summary["worst_max"]) < 0 or float(summary["worst_min"]) < 0
    row += [drc, summary["unrouted_nets"]]
    failing |= int(drc) > 0 or int(summary["unrouted_nets"]) > 0
    return row, failing


def main():
    parser = argparse.ArgumentParser(description="Summarise synthesis or layout reports.")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("synth", help="per-unit cells and slack of one synthesis")
    command.add_argument("reports", type=Path, help="flow reports folder of the run")
    command = commands.add_parser("layout", help="figures of routed blocks")
    command.add_argument("build", type=Path, help="flow work folder")
    command.add_argument("blocks", nargs="+", help="block names of blocks.txt")
    args = parser.parse_args()
    try:
        failing = synth(args.reports) if args.command == "synth" else layout(args.build, args.blocks)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 2
    if failing:
        print("report: FAIL, see the figures above", file=sys.stderr)
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
