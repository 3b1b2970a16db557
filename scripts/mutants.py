#!/usr/bin/env python3
# =============================================================================
# mutants.py : draws and runs one-line RTL faults
# =============================================================================
"""Deliberate test bugs. Each row of dv/mutants/mutants.tsv is one fault that
is applied to a copy of rtl/ and run against the test named in the row.

  draw  adds rows up to each unit's share (lines drawn with shuf)
  run   applies every active row to a copy and reports killed or survived
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WORK = Path(os.environ.get("BK_BUILD_ROOT", REPO / "build")) / "mutants"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]
SEED_TEXT = "brisket-mutants"

# written by the test runner into a build folder whose build failed
BUILD_FAILED = ".build_failed"

# ----------------------------------------------------------------------------
# Units, their share of the 30 and the test that must catch each fault
# ----------------------------------------------------------------------------

# cost orders the run and is a rough share of the test time of the unit
# (seconds of its tests on one run, the unmeasured ones estimated)
UNITS = {
    "admit":   {"dir": "admit",   "share": 4, "test": "dv/unit/admit/test_admit.py",
                "cost": 250},
    "hist":    {"dir": "hist",    "share": 3, "test": "dv/unit/hist/test_hist.py",
                "cost": 180},
    "pileup":  {"dir": "pileup",  "share": 3, "test": "dv/unit/pileup/test_pileup.py",
                "cost": 120},
    "ingress": {"dir": "ingress", "share": 3, "test": "dv/unit/ingress/test_ingress.py",
                "cost": 20},
    "seq":     {"dir": "seq",     "share": 2, "test": "dv/unit/seq/test_shot_seq.py",
                "cost": 900},
    "dsp":     {"dir": "dsp",     "share": 2, "test": "dv/unit/dsp/test_dsp_sched.py",
                "cost": 250},
    "peak":    {"dir": "peak",    "share": 2, "test": "dv/unit/peak/test_peak.py",
                "cost": 100},
    "range":   {"dir": "range",   "share": 2, "test": "dv/unit/range/test_range.py",
                "cost": 150},
    # the DMA files belong to the host-attached top, which the host unit
    # testbench does not build
    "host":    {"dir": "host",    "share": 3, "test": "dv/unit/host/test_host.py",
                "skip": ("bk_dma", "bk_axil", "bk_export"), "cost": 100},
    "mac":     {"dir": "mac",     "share": 3, "test": "dv/unit/mac/test_mac.py",
                "cost": 110},
    "xtalk":   {"dir": "xtalk",   "share": 3, "test": "dv/unit/xtalk/test_xtalk.py",
                "cost": 200},
}

# Units whose rows run in CI; a unit joins once its own tests pass
ACTIVE = ["admit", "hist", "pileup", "ingress", "seq", "dsp", "peak", "host", "mac",
          "xtalk", "range"]

CONTROL_NAMES = re.compile(
    r"\b\w*(valid|ready|state|enable|pending|done|start|last|full|empty|"
    r"sel|grant|busy|live|drop|hold|first|clear|req|ack)\w*\b")

# Fault operators in a fixed order; the first that applies is taken
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("+ 1", "- 1"),
    ("- 1", "+ 1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def logic_line(text):
    """A line of logic, not a comment, declaration or assertion."""
    stripped = text.strip()
    if not stripped or stripped.startswith("//"):
        return False
    if re.match(r"(module|endmodule|import|parameter|localparam|input|output|"
                r"logic|typedef|assert|assume|cover|a_|`|end|begin|else\s*$)",
                stripped):
        return False
    # reset conditions and loop headers give trivial or unbuildable faults
    if "i_rst_n" in stripped or stripped.startswith("for"):
        return False
    return "<=" in stripped or "=" in stripped or stripped.startswith("if")


def body_lines(path):
    """Line numbers of logic lines before the assertion section."""
    lines = path.read_text().splitlines()
    result = []
    for number, text in enumerate(lines, start=1):
        if "ifndef SYNTHESIS" in text:
            break
        if logic_line(text.split("//")[0]):
            result.append((number, text))
    return result


def mutate(text):
    code, _, comment = text.partition("//")
    for old, new in OPERATORS:
        # keep nonblocking assignments intact
        probe = code.replace("<=", "\0") if old in ("<=", "<") else code
        if old in probe:
            position = probe.index(old)
            mutated = code[:position] + new + code[position + len(old):]
            return text, mutated + (("//" + comment) if comment else "")
    return None


def shuf(items, count):
    """Draw count items with shuf, seeded so the draw repeats."""
    seed_file = REPO / "build" / "mutants" / "seed.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes((SEED_TEXT * 4096).encode())
    result = subprocess.run(
        ["shuf", f"--random-source={seed_file}"],
        input="\n".join(items), capture_output=True, text=True, check=True)
    return result.stdout.splitlines()[:count]


def draw(_args):
    """Add rows up to each unit's share, keeping the rows already drawn."""
    rows = read_table()
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1

    for unit, info in UNITS.items():
        taken = {(row["file"], row["old"]) for row in rows}
        have = [row["kind"] for row in rows if row["unit"] == unit]
        half = info["share"] // 2
        missing = {"control": info["share"] - half - have.count("control"),
                   "data": half - have.count("data")}
        if max(missing.values()) <= 0:
            continue

        files = [path for path in sorted((REPO / "rtl" / info["dir"]).glob("*.sv"))
                 if not any(path.name.startswith(skip) for skip in info.get("skip", ()))]
        control, data = [], []
        for path in files:
            for number, text in body_lines(path):
                if mutate(text) is None:
                    continue
                name = str(path.relative_to(REPO / "rtl"))
                if (name, text.strip()) in taken:
                    continue
                key = f"{name}:{number}"
                (control if CONTROL_NAMES.search(text) else data).append(key)

        picks = [("control", key) for key in shuf(control, max(0, missing["control"]))]
        picks += [("data", key) for key in shuf(data, max(0, missing["data"]))]
        for kind, key in picks:
            file_name, number = key.rsplit(":", 1)
            text = (REPO / "rtl" / file_name).read_text().splitlines()[int(number) - 1]
            old, new = mutate(text)
            rows.append({"id": str(next_id), "unit": unit, "kind": kind,
                         "file": file_name, "line": number, "old": old.strip(),
                         "new": new.strip(), "test": info["test"], "waiver": ""})
            next_id += 1

    write_table(rows)
    print(f"mutants: {len(rows)} rows in {TABLE.relative_to(REPO)}")


def run_one(row):
    work = WORK / f"m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(REPO / "rtl", work / "rtl")

    target = work / "rtl" / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # the recorded line, or the nearest line with the same text
    recorded = int(row["line"]) - 1
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return row, "line gone"
    index = min(matches, key=lambda n: abs(n - recorded))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    # a row whose test is an equivalence proof passes when eqy proves it
    if row["test"].endswith(".eqy"):
        config = (REPO / row["test"]).read_text()
        config = config.replace("@GOLD@", str(REPO / "rtl")).replace("@GATE@", str(work / "rtl"))
        (work / "equiv.eqy").write_text(config)
        proof = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work,
                               capture_output=True, text=True)
        (work / "test.log").write_text(proof.stdout + proof.stderr)
        return row, "equivalent" if proof.returncode == 0 else "survived"

    # Builds without the patched file are skipped by the runner, since they
    # give the result of the unpatched design, and the run stops at the first
    # failing test. A build of the patched file that fails leaves a mark, so
    # it counts as no build rather than a kill.
    env = dict(os.environ, BK_RTL_ROOT=str(work / "rtl"),
               BK_BUILD_ROOT=str(work / "build"), BK_MUTANT_FILE=str(target))
    test = subprocess.run(
        [sys.executable, "-m", "pytest", row["test"], "-x", "-q", "-rs",
         "-p", "no:cacheprovider", f"--junitxml={work / 'test.xml'}"],
        cwd=REPO, env=env, capture_output=True, text=True)
    (work / "test.log").write_text(test.stdout + test.stderr)
    if list((work / "build").rglob(BUILD_FAILED)):
        return row, "no build"
    if test.returncode == 0:
        return row, "survived" if test_outcomes(work / "test.xml")["run"] else "not reached"
    if not test_outcomes(work / "test.xml")["failed"]:
        return row, "no test result"
    return row, "killed"


def test_outcomes(report):
    """Counts of the tests that ran and that failed in a pytest JUnit report."""
    counts = {"run": 0, "failed": 0}
    if not report.exists():
        return counts
    for case in ElementTree.parse(report).getroot().iter("testcase"):
        if case.find("skipped") is None:
            counts["run"] += 1
        if case.find("failure") is not None or case.find("error") is not None:
            counts["failed"] += 1
    return counts


def run(args):
    rows = [row for row in read_table() if row["unit"] in ACTIVE
            and (not args.ids or row["id"] in args.ids.split(","))]
    if not rows:
        print("mutants: no active rows")
        return 1

    # the costliest unit tests start first, so the workers finish together
    order = sorted(rows, key=lambda row: -UNITS[row["unit"]]["cost"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = {row["id"]: verdict for row, verdict in pool.map(run_one, order)}
    results = []
    for row in rows:
        verdict = verdicts[row["id"]]
        results.append((row, verdict))
        note = " (waived)" if verdict == "survived" and row["waiver"] else ""
        print(f"mutant {row['id']:>3} {row['unit']:<8} {row['kind']:<7} "
              f"{row['file']}:{row['line']:<5} {verdict}{note}")

    survivors = [row for row, verdict in results
                 if verdict == "survived" and not row["waiver"]]
    broken = [row for row, verdict in results
              if verdict in ("no build", "line gone", "no test result", "not reached")]
    waived = [row for row, verdict in results if verdict == "survived" and row["waiver"]]
    equivalent = [row for row, verdict in results if verdict == "equivalent"]
    killed = len(results) - len(survivors) - len(broken) - len(waived) - len(equivalent)
    print(f"mutants: {killed} killed, {len(equivalent)} proved equivalent, "
          f"{len(survivors)} survived, {len(waived)} waived, "
          f"{len(broken)} not run (no build, line gone, no test result or not reached)")
    return 1 if survivors or broken or len(waived) > 2 else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("draw")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--ids", default="", help="comma-separated rows, all when empty")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
