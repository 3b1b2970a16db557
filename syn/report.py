#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and layout summaries from flow reports
# =============================================================================

import json
import re
import sys
from pathlib import Path

FLOW = Path("ihp-sg13g2") / "bk_dtof_sensor"
TOP, CORE = "bk_dtof_sensor", "bk_dtof_core"
CORNERS = ("slow", "fast")
BLOCKS = Path(__file__).resolve().parent / "blocks.txt"
MACRO = "RM_IHPSG13_"
FLOPS = ("sg13g2_dfrbp", "sg13g2_sdfbbp", "sg13g2_sdfrbp")
LATCHES = ("sg13g2_dlh", "sg13g2_dll")
PORT = re.compile(r"^\s*(?:input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\S+;$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def print_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    for row in [rule, header, rule] + rows + [rule]:
        print(rule if row is rule else "  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())


def parse_sta(path):
    """Summary lines and per-unit rows written by sta.tcl."""
    text = read(path)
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
    for key in ("worst_max", "worst_min", "endpoints_max", "endpoints_min", "violators_max", "violators_min"):
        if key not in summary:
            raise ReportError(f"{path} summary lacks {key}")
        if summary[key] == "none":
            raise ReportError(f"{path} has no {key[-3:]} paths, the constraints did not apply")
    return summary, units


# =============================================================================
# Synthesis
# =============================================================================

def parse_stat(path):
    """Cell types and submodules of every module in synth_stat.txt."""
    modules, current, group = {}, None, None
    for line in read(path).splitlines():
        header = re.match(r"^=== \\?(.+) ===$", line)
        row = re.match(r"^\s+(\d+)\s+(\S+) (.*)$", line)
        if header:
            current = None if header.group(1) == "design hierarchy" else header.group(1)
            if current:
                modules[current] = {"cells": {}, "submodules": {}}
        elif current and row:
            label = row.group(3)
            if not label.startswith(" "):
                group = label.strip()
            elif group in modules[current]:
                modules[current][group][label.strip().lstrip("\\")] = int(row.group(1))
    if TOP not in modules:
        raise ReportError(f"{path} has no section for {TOP}")
    return modules


def totals(modules, name, keep_subs=True):
    """Cells, flops, latches and macros below one module."""
    if name not in modules:
        raise ReportError(f"module {name} is instantiated but has no statistics")
    count = dict.fromkeys(("cells", "flops", "latches", "macros"), 0)
    for cell, number in modules[name]["cells"].items():
        if cell.startswith(MACRO):
            count["macros"] += number
        elif cell not in modules:
            count["cells"] += number
            count["flops"] += number * cell.startswith(FLOPS)
            count["latches"] += number * cell.startswith(LATCHES)
    for sub, number in modules[name]["submodules"].items() if keep_subs else ():
        if not sub.startswith(MACRO):
            for key, value in totals(modules, sub).items():
                count[key] += number * value
    return count


def synth(reports):
    modules = parse_stat(reports / "synth_stat.txt")
    base = lambda name: name.lstrip("\\").split("$")[0]
    core = [name for name in modules if base(name) == CORE]
    if len(core) != 1:
        raise ReportError(f"expected one {CORE} in the statistics, found {len(core)}")
    units = {"core glue": dict(totals(modules, core[0], keep_subs=False), inst=1)}
    for parent in (TOP, core[0]):
        for sub, number in modules[parent]["submodules"].items():
            if base(sub) != CORE and not sub.startswith(MACRO):
                row = units.setdefault(base(sub), dict.fromkeys(("inst", "cells", "flops", "macros"), 0))
                row["inst"] += number
                for key, value in totals(modules, sub).items():
                    if key in row:
                        row[key] += number * value
    whole = totals(modules, TOP)
    rows = [[name, row["inst"], row["cells"], row["flops"], row["macros"]]
            for name, row in sorted(units.items(), key=lambda item: -item[1]["cells"])]
    print_table(["Unit", "Inst", "Cells", "Flops", "Macros"],
                rows + [["total", "", whole["cells"], whole["flops"], whole["macros"]]])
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
# Layout
# =============================================================================

def port_bits(netlist, top):
    """Port bits of the block's top module in its synthesized netlist."""
    module = re.search(rf"^module {top}\(.*?^endmodule", read(netlist), re.M | re.S)
    if not module:
        raise ReportError(f"{netlist} has no module {top}")
    return sum(abs(int(port.group(1) or 0) - int(port.group(2) or 0)) + 1
               for port in map(PORT.match, module.group(0).splitlines()) if port)


def layout_row(build, block):
    """Figures of one routed block and whether it fails."""
    variant = f"block_{block}"
    metrics = build / "logs" / FLOW / variant / "5_2_route.json"
    drc = json.loads(read(metrics)).get("detailedroute__route__drc_errors")
    if drc is None:
        raise ReportError(f"{metrics} has no router DRC count")
    tops = dict(line.split()[:2] for line in read(BLOCKS).splitlines() if line.strip() and line[0] != "#")
    if block not in tops:
        raise ReportError(f"{BLOCKS} has no block {block}")
    row = [block, None, None, None, port_bits(build / "results" / FLOW / variant / "1_2_yosys.v", tops[block])]
    failing = int(drc) > 0
    for corner in CORNERS:
        path = build / "reports" / FLOW / variant / f"sta_layout_{corner}.rpt"
        summary, _ = parse_sta(path)
        for key in ("cells", "macros", "cell_area", "unrouted_nets"):
            if key not in summary:
                raise ReportError(f"{path} lacks {key}")
        row[1:4] = summary["cells"], summary["macros"], summary["cell_area"]
        row += [summary["worst_max"], summary["worst_min"]]
        failing |= float(summary["worst_max"]) < 0 or float(summary["worst_min"]) < 0
    failing |= int(summary["unrouted_nets"]) > 0
    return row + [drc, summary["unrouted_nets"]], failing


def layout(build, blocks):
    rows, failing, missing = [], False, []
    for block in blocks:
        try:
            row, block_failing = layout_row(build, block)
            rows.append(row)
            failing |= block_failing
        except ReportError as error:
            missing.append(str(error))
    if rows:
        print_table(["Block", "Cells", "Macros", "Cell um2", "Ports", "Slow setup", "Slow hold",
                     "Fast setup", "Fast hold", "DRC", "Unrouted"], rows)
    if missing:
        raise ReportError("\n".join(missing))
    return failing


def main(args):
    usage = "usage: report.py synth <reports folder> | layout <build folder> <block>..."
    try:
        if len(args) == 2 and args[0] == "synth":
            failing = synth(Path(args[1]))
        elif len(args) >= 3 and args[0] == "layout":
            failing = layout(Path(args[1]), args[2:])
        else:
            print(usage, file=sys.stderr)
            return 2
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 2
    if failing:
        print("report: FAIL, see the figures above", file=sys.stderr)
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
