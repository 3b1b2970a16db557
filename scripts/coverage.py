#!/usr/bin/env python3
# =============================================================================
# coverage.py : merges and checks RTL line, branch and cover-point coverage
# =============================================================================

import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.txt"
PLAN = REPO / "doc" / "verification.rst"
LIMIT = 90.0


def fail(message):
    print(f"coverage: FAILED: {message}")
    sys.exit(1)


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"{' '.join(command[:2])} exited with {result.returncode}\n{result.stderr}")
    return result.stdout


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

def assertion_lines(text):
    """Lines from each `ifndef SYNTHESIS to its own `endif."""
    lines, depth = set(), 0
    for number, line in enumerate(text.splitlines(), 1):
        word = line.strip().split(" ")[0]
        if depth == 0 and line.strip().startswith("`ifndef SYNTHESIS"):
            depth = 1
        elif depth and word in ("`ifdef", "`ifndef"):
            depth += 1
        elif depth and word == "`endif":
            depth -= 1
            lines.add(number)
        if depth:
            lines.add(number)
    return lines


def state_defaults(text):
    """Lines of the default arm that sets the state in a case on state_r."""
    lines, source = set(), text.splitlines()
    for start, line in enumerate(source):
        if not re.search(r"\bcase\s*\(state_r\)", line):
            continue
        depth, blocks, arm = 0, 0, []
        for number in range(start + 1, len(source)):
            body = source[number].split("//")[0]
            depth += len(re.findall(r"\bcase\b", body)) - len(re.findall(r"\bendcase\b", body))
            if depth < 0:
                break
            if depth == 0 and (arm or re.match(r"\s*default\s*:", body)):
                arm.append(number)
                blocks += len(re.findall(r"\bbegin\b", body)) - len(re.findall(r"\bend\b", body))
                if blocks <= 0:
                    break
        if any(re.search(r"\bstate_(r|nxt)\s*<?=", source[n]) for n in arm):
            lines |= {n + 1 for n in arm}
    return lines


def function_lines(text, name):
    """Lines of the named function, through its endfunction."""
    lines, inside = set(), False
    for number, line in enumerate(text.splitlines(), 1):
        if re.search(rf"\bfunction\b.*\b{name}\s*\(", line):
            inside = True
        if inside:
            lines.add(number)
            if re.search(r"\bendfunction\b", line):
                break
    return lines


ARM = re.compile(r"(\d+):(\w+)(?:@(\S+))?")


def read_arms():
    """Arm exclusions as (number, file pattern, line, arm, instance pattern)."""
    arms = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        fields = line.split(None, 2)
        if line.startswith("#") or len(fields) < 3:
            continue
        match = ARM.fullmatch(fields[1])
        if match:
            line_no, arm, instance = match.groups()
            arms.append((number, fields[0], int(line_no), arm, instance or "*"))
    return arms


def instance_match(hierarchy, pattern):
    """Hierarchy against a pattern where only * is a wildcard."""
    regex = ".*".join(re.escape(part) for part in pattern.split("*"))
    return re.fullmatch(regex, hierarchy) is not None


def filter_arms(merged, filtered, arms, units=None):
    """Copy the merged data without the excluded arms, which must be unhit.

    An arm must match a point, except in a partial report, whose runs may
    leave out every instance that an arm names.
    """
    used = defaultdict(int)
    kept = []
    for line in merged.read_text(errors="replace").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            kept.append(line)
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        source = Path(fields.get("f", "")).resolve()
        name = str(source.relative_to(REPO)) if source.is_relative_to(REPO) else str(source)
        drop = None
        for arm in arms:
            entry, pattern, line_no, kind, instance = arm
            if (fnmatch.fnmatch(name, pattern) and fields.get("l") == str(line_no)
                    and fields.get("o") == kind and instance_match(fields.get("h", ""), instance)):
                drop = entry
                break
        if drop is None:
            kept.append(line)
            continue
        if int(match.group(2)):
            fail(f"exclusions.txt:{drop}: {name} line {fields['l']} arm {fields['o']} "
                 f"is excluded as unreachable but was hit in {fields.get('h')}")
        used[drop] += 1
    for entry, pattern, line_no, kind, instance in arms:
        if not used[entry] and units is None:
            fail(f"exclusions.txt:{entry}: {pattern} has no arm {kind} on line {line_no} "
                 f"in {instance}")
    filtered.write_text("\n".join(kept) + "\n")
    return sum(used.values())


def read_exclusions(files, partial=False):
    """Excluded lines per file, from 'glob  lines|construct  reason'.

    A partial report passes over the patterns that name none of its files.
    """
    excluded, unreachable = defaultdict(set), defaultdict(set)
    count = 0
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            fail(f"exclusions.txt:{number}: no reason given")
        pattern, what, _ = fields
        if what == "no-points":
            count += 1
            continue
        matches = [f for f in files if fnmatch.fnmatch(f, pattern)]
        if not matches and partial:
            continue
        if not matches:
            fail(f"exclusions.txt:{number}: {pattern} names no measured file")
        if ARM.fullmatch(what):
            count += 1
            continue
        for name in matches:
            text = (REPO / name).read_text()
            if what == "assertions":
                lines = assertion_lines(text)
            elif what == "state-default":
                lines = state_defaults(text)
                if not lines:
                    fail(f"exclusions.txt:{number}: {name} has no default arm on state_r")
                unreachable[name] |= lines
            elif what.startswith("function:"):
                lines = function_lines(text, what.partition(":")[2])
                if not lines:
                    fail(f"exclusions.txt:{number}: {name} has no function {what[9:]}")
                unreachable[name] |= lines
            elif re.fullmatch(r"\d+(-\d+)?", what):
                first, _, last = what.partition("-")
                lines = set(range(int(first), int(last or first) + 1))
                if max(lines) > len(text.splitlines()):
                    fail(f"exclusions.txt:{number}: {name} has no line {max(lines)}")
            else:
                fail(f"exclusions.txt:{number}: unknown construct {what}")
            excluded[name] |= lines
        count += 1
    return excluded, unreachable, count


# -----------------------------------------------------------------------------
# Merged data
# -----------------------------------------------------------------------------

def read_info(path):
    """Line and branch counts per RTL file from an lcov tracefile."""
    lines = defaultdict(dict)
    branches = defaultdict(list)
    name = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        key, _, value = line.partition(":")
        if key == "SF":
            source = Path(value).resolve()
            name = str(source.relative_to(REPO)) if source.is_relative_to(REPO) else value
        elif key == "DA":
            line_no, hits = value.split(",")[:2]
            lines[name][int(line_no)] = int(hits)
        elif key == "BRDA":
            line_no, block, branch, taken = value.split(",")
            hits = 0 if taken == "-" else int(taken)
            branches[name].append((int(line_no), block, branch, hits))
        elif line in ("end_of_record",) or key in ("TN", "BRF", "BRH", "LF", "LH"):
            continue
        else:
            fail(f"{path.name}:{number}: unparsed line {line!r}")
    return lines, branches


def read_cover_points(path):
    """Hit count of every user cover point in the merged data, by label."""
    points = defaultdict(int)
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path.name}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        if fields.get("t") == "user":
            points[fields["o"]] += int(match.group(2))
    return points


def planned_cover_points():
    """Labels of every cover property in dv/cover and rtl."""
    labels = []
    for path in sorted((REPO / "dv" / "cover").glob("*.sv")) + sorted(REPO.glob("rtl/*/*.sv")):
        labels += re.findall(r"(\w+)\s*:\s*cover\s+property", path.read_text())
    return labels


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def shipped_sources(name):
    """RTL files of a shipped build that hold procedural code."""
    files = set()
    for line in (REPO / "rtl" / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files |= shipped_sources(line[3:].strip())
        elif line and line[0] not in "+-":
            text = (REPO / "rtl" / line).read_text()
            if re.search(r"\b(always_ff|always_comb|always|function)\b", text):
                files.add(f"rtl/{line}")
    return files


def without_points(shipped):
    """Shipped files that the exclusions list as carrying no coverage points."""
    names = set()
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        fields = line.split(None, 2)
        if line.startswith("#") or len(fields) < 3 or fields[1] != "no-points":
            continue
        matches = {f for f in shipped if fnmatch.fnmatch(f, fields[0])}
        if not matches:
            fail(f"exclusions.txt:{number}: {fields[0]} names no shipped file")
        names |= matches
    return names


def percent(hit, found):
    if not found:
        fail("nothing measured")
    return 100.0 * hit / found


def main():
    # --only names the units of a partial report, from a subset of the tests
    args = sys.argv[1:]
    units_only = None
    if len(args) == 4 and args[2] == "--only":
        units_only = set(args[3].split(","))
        args = args[:2]
    if len(args) != 2:
        fail("usage: coverage.py <data folder> <output folder> [--only unit,unit]")
    data, out = Path(args[0]), Path(args[1])
    runs = sorted(data.glob("*.dat"))
    if not runs:
        fail(f"no coverage data in {data}")
    out.mkdir(parents=True, exist_ok=True)

    # merge every run
    merged, info = out / "merged.dat", out / "merged.info"
    run(["verilator_coverage", "--write", str(merged)] + [str(r) for r in runs])

    # excluded arms leave the data before the tracefile is written
    filtered = out / "filtered.dat"
    arm_points = filter_arms(merged, filtered, read_arms(), units_only)
    run(["verilator_coverage", "--write-info", str(info), str(filtered)])
    lines, branches = read_info(info)
    rtl = sorted(name for name in lines if name.startswith("rtl/"))
    shipped = shipped_sources("bk_dtof_sensor.f") | shipped_sources("bk_dtof_host.f")
    pointless = without_points(shipped)
    if units_only is not None:
        rtl = [name for name in rtl if name.split("/")[1] in units_only]
        shipped = {name for name in shipped if name.split("/")[1] in units_only}
        if not rtl:
            fail(f"no coverage data for the units {', '.join(sorted(units_only))}")
    missing = sorted(shipped - set(rtl) - pointless)
    if missing and units_only is None:
        fail(f"no coverage data for {', '.join(missing)}")
    measured = sorted(pointless & set(rtl))
    if measured:
        fail(f"{', '.join(measured)} listed as without coverage points but measured")
    excluded, unreachable, count = read_exclusions(rtl, partial=units_only is not None)
    for name, numbers in unreachable.items():
        reached = sorted(n for n in numbers if lines[name].get(n))
        if reached:
            fail(f"{name}: line {reached[0]} is excluded as unreachable but was hit")

    # per unit figures and the filtered tracefile
    units = defaultdict(lambda: [0, 0, 0, 0])
    files = {}
    filtered = []
    for name in rtl:
        skip = excluded.get(name, set())
        kept = {n: h for n, h in lines[name].items() if n not in skip}
        taken = [b for b in branches[name] if b[0] not in skip]
        unit = units[name.split("/")[1]]
        unit[0] += sum(1 for h in kept.values() if h)
        unit[1] += len(kept)
        unit[2] += sum(1 for b in taken if b[3])
        unit[3] += len(taken)
        files[name] = (sum(1 for h in kept.values() if h), len(kept),
                       sum(1 for b in taken if b[3]), len(taken))
        filtered.append(f"SF:{REPO / name}")
        filtered += [f"DA:{n},{h}" for n, h in sorted(kept.items())]
        filtered += ["BRDA:{},{},{},{}".format(*b) for b in taken]
        filtered.append("end_of_record")
    (out / "rtl.info").write_text("\n".join(filtered) + "\n")

    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    total = [0, 0, 0, 0]
    for unit, (lh, lf, bh, bf) in sorted(units.items()):
        if lf == 0:
            print(f"{unit:10} nothing measured after the exclusions")
            continue
        branch = f"{percent(bh, bf):5.1f}%" if bf else "    -"
        print(f"{unit:10} {lh:6}/{lf:<6} {percent(lh, lf):5.1f}% {bh:6}/{bf:<6} {branch}")
        total = [a + b for a, b in zip(total, (lh, lf, bh, bf))]
    line_pct, branch_pct = percent(total[0], total[1]), percent(total[2], total[3])
    print(f"{'total':10} {total[0]:6}/{total[1]:<6} {line_pct:5.1f}% "
          f"{total[2]:6}/{total[3]:<6} {branch_pct:5.1f}%")
    print(f"{len(runs)} runs merged, {count} exclusions applied, "
          f"{arm_points} excluded arm points")
    if units_only is not None:
        for name in missing:
            print(f"{name:32} not measured, no run built it")
        for name, (lh, lf, bh, bf) in sorted(files.items()):
            line = f"{percent(lh, lf):5.1f}%" if lf else "    -"
            branch = f"{percent(bh, bf):5.1f}%" if bf else "    -"
            print(f"{name:32} {lh:5}/{lf:<5} {line} {bh:5}/{bf:<5} {branch}")

    # standard summary and HTML
    branch_rc = ["--rc", "branch_coverage=1"]
    summary = run(["lcov", "--summary", str(out / "rtl.info")] + branch_rc)
    print(summary.strip())
    for kind, hit, found in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        match = re.search(rf"{kind}\.+: [\d.]+% \((\d+) of (\d+) {kind}\)", summary)
        if not match or (int(match.group(1)), int(match.group(2))) != (hit, found):
            fail(f"lcov --summary does not give {hit} of {found} {kind}")
    run(["genhtml", "--quiet", "--output-directory", str(out / "html"),
         str(out / "rtl.info")] + branch_rc)

    # A partial report gives figures only. Its runs leave other units out, so
    # the cover points and the limits are not checked and nothing passes.
    if units_only is not None:
        print(f"coverage: partial report of {', '.join(sorted(units_only))}, "
              "cover points and limits not checked")
        return

    # cover points of the test plan
    points = read_cover_points(merged)
    plan = PLAN.read_text()
    missed, unnamed = [], []
    for label in planned_cover_points():
        hits = points.get(label)
        state = "not built" if hits is None else f"{hits}"
        print(f"cover {label:32} {state}")
        if not hits:
            missed.append(label)
        if f"``{label}``" not in plan:
            unnamed.append(label)

    errors = []
    if unnamed:
        errors.append(f"cover points not named in the test plan: {', '.join(unnamed)}")
    if line_pct < LIMIT:
        errors.append(f"line coverage {line_pct:.1f}% below {LIMIT}%")
    if branch_pct < LIMIT:
        errors.append(f"branch coverage {branch_pct:.1f}% below {LIMIT}%")
    if missed:
        errors.append(f"cover points not hit: {', '.join(missed)}")
    if errors:
        fail("; ".join(errors))
    print("coverage: passed")


if __name__ == "__main__":
    main()
