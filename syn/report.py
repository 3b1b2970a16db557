#!/usr/bin/env python3
# =============================================================================
# report.py : cells, macros and worst paths from flow reports
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

TOP = "bk_dtof_sensor"
CORE = "bk_dtof_core"
CORNERS = ("slow", "fast")
MACRO_PREFIX = "RM_IHPSG13_"
FLOP_PREFIXES = ("sg13g2_dfrbp", "sg13g2_sdfbbp", "sg13g2_sdfrbp")
LATCH_PREFIXES = ("sg13g2_dlh", "sg13g2_dll")
PATHS_SHOWN = 10

# Units built from more than one instance below the core
UNIT_GROUPS = {
    "bk_mfilt": "mac",
    "bk_mac_arb": "mac",
}


class ReportError(Exception):
    pass


def base_name(module):
    return module.lstrip("\\").split("$")[0]


def unit_name(module):
    name = base_name(module)
    return UNIT_GROUPS.get(name, name)


# =============================================================================
# Yosys statistics
# =============================================================================

STAT_ROW = re.compile(r"^\s+(\d+)\s+(\S+) (.*)$")


def parse_stat(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing, run the synth target")
    modules = {}
    current = None
    group = None
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1).lstrip("\\")
            current = None if name == "design hierarchy" else name
            if current:
                modules[current] = {"cells": 0, "area": 0.0, "types": {}, "subs": {}}
            group = None
            continue
        if current is None:
            continue
        row = STAT_ROW.match(line)
        if not row:
            continue
        count, area, label = int(row.group(1)), row.group(2), row.group(3)
        if not label.startswith(" "):
            group = label.strip()
            if group == "cells":
                modules[current]["cells"] = count
                modules[current]["area"] = 0.0 if area == "-" else float(area)
            continue
        name = label.strip().lstrip("\\")
        if group == "cells":
            modules[current]["types"][name] = (count, 0.0 if area == "-" else float(area))
        elif group == "submodules":
            modules[current]["subs"][name] = count
    if TOP not in modules:
        raise ReportError(f"{path} has no section for {TOP}")
    return modules


def subtree(modules, name, memo):
    if name in memo:
        return memo[name]
    module = modules.get(name)
    if module is None:
        raise ReportError(f"module {name} is instantiated but has no statistics")
    cells = module["cells"]
    area = module["area"]
    flops = sum(count for cell, (count, _) in module["types"].items() if cell.startswith(FLOP_PREFIXES))
    latches = sum(count for cell, (count, _) in module["types"].items() if cell.startswith(LATCH_PREFIXES))
    macros = {}
    for cell, (count, cell_area) in module["types"].items():
        if cell.startswith(MACRO_PREFIX):
            number, total = macros.get(cell, (0, 0.0))
            macros[cell] = (number + count, total + cell_area)
    for sub, count in module["subs"].items():
        if sub.startswith(MACRO_PREFIX):
            continue
        sub_cells, sub_area, sub_flops, sub_latches, sub_macros = subtree(modules, sub, memo)
        cells += count * sub_cells
        area += count * sub_area
        flops += count * sub_flops
        latches += count * sub_latches
        for cell, (number, total) in sub_macros.items():
            have, have_area = macros.get(cell, (0, 0.0))
            macros[cell] = (have + count * number, have_area + count * total)
    memo[name] = (cells, area, flops, latches, macros)
    return memo[name]


def unit_table(modules):
    memo = {}
    core = [name for name in modules if base_name(name) == CORE]
    if len(core) != 1:
        raise ReportError(f"expected one {CORE} module in the statistics, found {len(core)}")
    core = core[0]
    units = {}

    def add(unit, name, count):
        cells, area, flops, _, macros = subtree(modules, name, memo)
        row = units.setdefault(unit, {"inst": 0, "cells": 0, "area": 0.0, "flops": 0,
                                      "macros": 0, "macro_area": 0.0})
        row["inst"] += count
        row["cells"] += count * cells
        row["area"] += count * area
        row["flops"] += count * flops
        row["macros"] += count * sum(number for number, _ in macros.values())
        row["macro_area"] += count * sum(total for _, total in macros.values())

    for sub, count in modules[TOP]["subs"].items():
        if base_name(sub) != CORE and not sub.startswith(MACRO_PREFIX):
            add(unit_name(sub), sub, count)
    for sub, count in modules[core]["subs"].items():
        if not sub.startswith(MACRO_PREFIX):
            add(unit_name(sub), sub, count)

    glue = modules[core]
    glue_flops = sum(n for cell, (n, _) in glue["types"].items() if cell.startswith(FLOP_PREFIXES))
    units["core glue"] = {"inst": 1, "cells": glue["cells"], "area": glue["area"],
                          "flops": glue_flops, "macros": 0, "macro_area": 0.0}
    top = modules[TOP]
    if top["cells"]:
        units["top glue"] = {"inst": 1, "cells": top["cells"], "area": top["area"],
                             "flops": 0, "macros": 0, "macro_area": 0.0}
    return units, subtree(modules, TOP, memo)


# =============================================================================
# Netlist hierarchy, for the module of a path point
# =============================================================================

IDENT = r"(\\\S+|[A-Za-z_][\w$]*)"


def parse_hierarchy(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing, run the synth target")
    children = {}
    current = None
    pending = None
    for line in path.read_text().splitlines():
        start = re.match(r"^module " + IDENT, line)
        if start:
            current = start.group(1).lstrip("\\")
            children[current] = {}
            continue
        if current is None:
            continue
        inst = re.match(r"^\s+" + IDENT + r"\s+" + IDENT + r"\s*\(", line)
        if inst:
            pending = (inst.group(1).lstrip("\\"), inst.group(2).lstrip("\\"))
            children[current][pending[1]] = pending[0]
    modules = set(children)
    return {parent: {inst: mod for inst, mod in insts.items() if mod in modules}
            for parent, insts in children.items()}


def locate(hierarchy, point):
    """Module chain of a pin or port name such as u_core/u_seq/state_r_reg/D."""
    name = point.replace("\\", "")
    chain = [TOP]
    module = TOP
    while True:
        match = None
        for inst in hierarchy.get(module, {}):
            if name.startswith(inst + "/") and (match is None or len(inst) > len(match)):
                match = inst
        if match is None:
            return chain
        module = hierarchy[module][match]
        chain.append(module)
        name = name[len(match) + 1:]


def unit_of(chain):
    names = [base_name(module) for module in chain]
    if len(names) >= 3 and names[1] == CORE:
        return unit_name(names[2])
    if len(names) >= 2 and names[1] != CORE:
        return unit_name(names[1])
    if len(names) == 2:
        return "core glue"
    return "port"


def merge_units(hierarchy, units):
    """Fold the per-instance rows of the timing script into one row per unit."""
    merged = {}
    for unit in units:
        instance = unit["instance"]
        if instance in ("port", "top"):
            name = instance
        else:
            name = unit_of(locate(hierarchy, instance + "/"))
        key = (unit["delay"], name)
        if key not in merged:
            merged[key] = dict(unit, instance=name)
            continue
        row = merged[key]
        if unit["slack"] < row["slack"]:
            row.update(slack=unit["slack"], start=unit["start"], end=unit["end"])
        row["endpoints"] += unit["endpoints"]
        row["failing"] += unit["failing"]
    return list(merged.values())


# =============================================================================
# Timing reports
# =============================================================================

def parse_sta(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing, run the sta target")
    text = path.read_text()
    for section in ("== summary", "== detail", "== end"):
        if section not in text:
            raise ReportError(f"{path} has no '{section}' section, the timing run did not finish")
    summary = {}
    units = []
    paths = []
    for line in text.split("== detail")[0].splitlines():
        fields = line.split()
        if len(fields) == 2:
            summary[fields[0]] = fields[1]
        elif len(fields) == 8 and fields[0] == "unit":
            units.append({"delay": fields[1], "instance": fields[2], "slack": float(fields[3]),
                          "endpoints": int(fields[4]), "failing": int(fields[5]),
                          "start": fields[6], "end": fields[7]})
        elif len(fields) == 5 and fields[0] == "path":
            paths.append({"delay": fields[1], "slack": float(fields[2]),
                          "start": fields[3], "end": fields[4]})
    for delay in ("max", "min"):
        for key in (f"worst_{delay}", f"endpoints_{delay}", f"violators_{delay}"):
            if key not in summary:
                raise ReportError(f"{path} summary lacks {key}")
        if summary[f"worst_{delay}"] == "none":
            raise ReportError(f"{path} found no {delay} paths, the constraints did not apply")
    return summary, units, paths


def short(point, width=60):
    point = point.replace("\\", "")
    return point if len(point) <= width else "..." + point[-(width - 3):]


def print_table(title, header, rows):
    print(f"\n{title}\n")
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    print(rule)
    print("  ".join(str(h).ljust(w) for h, w in zip(header, widths)))
    print(rule)
    for row in rows:
        print("  ".join(str(v).ljust(w) for v, w in zip(row, widths)))
    print(rule)


def point_module(hierarchy, point):
    if "/" not in point:
        return "(port)"
    return base_name(locate(hierarchy, point)[-1])


def report_timing(reports, hierarchy, stage):
    """Print both corners, return True if setup (and in layout, hold) fails."""
    failing = False
    for corner in CORNERS:
        summary, units, paths = parse_sta(reports / f"sta_{stage}_{corner}.rpt")
        units = merge_units(hierarchy, units)
        print(f"\nCorner {corner}: worst setup {summary['worst_max']} ns "
              f"({summary['violators_max']} of {summary['endpoints_max']} endpoints failing), "
              f"worst hold {summary['worst_min']} ns "
              f"({summary['violators_min']} of {summary['endpoints_min']} endpoints failing)")
        if float(summary["worst_max"]) < 0:
            failing = True
        if stage == "layout" and float(summary["worst_min"]) < 0:
            failing = True

        for delay, check in (("max", "setup"), ("min", "hold")):
            rows = [[unit["instance"], f"{unit['slack']:.3f}",
                     f"{unit['failing']}/{unit['endpoints']}", short(unit["start"], 50),
                     point_module(hierarchy, unit["start"]), short(unit["end"], 50),
                     point_module(hierarchy, unit["end"])]
                    for unit in sorted((u for u in units if u["delay"] == delay),
                                       key=lambda u: u["slack"])]
            print_table(f"Worst {check} path into each unit, {corner} corner",
                        ["Unit", "Slack", "Failing", "Startpoint", "Start module",
                         "Endpoint", "End module"], rows)

            rows = []
            for item in [p for p in paths if p["delay"] == delay][:PATHS_SHOWN]:
                rows.append([f"{item['slack']:.3f}", short(item["start"]),
                             point_module(hierarchy, item["start"]), short(item["end"]),
                             point_module(hierarchy, item["end"])])
            print_table(f"Worst {check} paths, {corner} corner",
                        ["Slack", "Startpoint", "Start module", "Endpoint", "End module"], rows)
    return failing


# =============================================================================
# Main
# =============================================================================

def synth_report(reports, results):
    modules = parse_stat(reports / "synth_stat.txt")
    units, (cells, area, flops, latches, macros) = unit_table(modules)

    macro_area = sum(total for _, total in macros.values())
    macro_count = sum(number for number, _ in macros.values())
    rows = [[name, row["inst"], row["cells"] - row["macros"], row["flops"], row["macros"],
             f"{row['area'] - row['macro_area']:.0f}"]
            for name, row in sorted(units.items(), key=lambda kv: kv[1]["macros"] - kv[1]["cells"])]
    rows.append(["total", "", cells - macro_count, flops, macro_count, f"{area - macro_area:.0f}"])
    print_table("Standard cells and macros per unit (cell area in um2, macros excluded)",
                ["Unit", "Inst", "Cells", "Flops", "Macros", "Cell area"], rows)

    rows = [[cell, number, f"{total:.0f}"] for cell, (number, total) in sorted(macros.items())]
    rows.append(["total", macro_count, f"{macro_area:.0f}"])
    print_table("SRAM macros", ["Macro", "Count", "Area um2"], rows)
    print(f"\nStandard cell area {area - macro_area:.0f} um2, macro area {macro_area:.0f} um2, "
          f"total {area:.0f} um2")

    print(f"Latches {latches}")

    hierarchy = parse_hierarchy(results / "1_2_yosys.v")
    return report_timing(reports, hierarchy, "synth") or latches > 0


def layout_report(reports, results, logs):
    metrics_path = logs / "5_2_route.json"
    if not metrics_path.is_file():
        raise ReportError(f"{metrics_path} is missing, detailed routing did not finish")
    metrics = json.loads(metrics_path.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{metrics_path} has no router DRC count")
    violations = int(metrics["detailedroute__route__drc_errors"])
    print(f"Router DRC violations {violations}")

    hierarchy = parse_hierarchy(results / "1_2_yosys.v")
    failing = report_timing(reports, hierarchy, "layout")
    return failing or violations > 0


def main():
    parser = argparse.ArgumentParser(description="Summarise synthesis or layout reports.")
    parser.add_argument("reports", type=Path, help="flow reports folder of one run")
    parser.add_argument("--layout", action="store_true", help="read the layout reports")
    args = parser.parse_args()

    reports = args.reports
    results = Path(str(reports).replace("/reports/", "/results/"))
    logs = Path(str(reports).replace("/reports/", "/logs/"))
    try:
        if args.layout:
            status = layout_report(reports, results, logs)
        else:
            status = synth_report(reports, results)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 2
    if not args.layout:
        print("\nHold before the clock tree is listed for information only, the layout "
              "run repairs it and checks it.")
    if status:
        print("\nreport: FAIL, " + ("routing or timing" if args.layout else "setup at 64 MHz")
              + " not met, see above")
    return 1 if status else 0


if __name__ == "__main__":
    sys.exit(main())
