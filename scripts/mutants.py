#!/usr/bin/env python3
# =============================================================================
# mutants.py : draws and runs one-line RTL faults
# =============================================================================
"""Deliberate test bugs. Each row of dv/mutants/mutants.tsv is one fault that
is applied to a copy of rtl/ and run against the test named in the row.
The test is one or more pytest node ids, optionally followed by @ and the
cocotb tests to keep (test_shot_seq.py::test_shot_seq[free]@spacing_no_dither),
or an eqy configuration.

  draw  adds rows up to each unit's share (lines drawn with shuf)
  run   applies every active row to a copy and reports killed or survived

run --table runs another table of the same columns, such as the planted
test bugs of dv/mutants/planted.tsv, whose copies go to a folder of their own.
Lines of such a table that start with # are comments.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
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

# rough seconds of an equivalence proof and of a row that names single tests
EQY_COST = 400
NODE_COST = 30

# The proof of the canceller's range clamp has about 1,200 partitions and
# takes longer than any test row, so it starts first and runs two at a time.
EQY_JOBS = 2

# A row that runs a whole test file spreads its tests over pytest workers,
# or they would run one after another long after the other rows have ended
FILE_WORKERS = 4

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


def read_table(table=TABLE):
    if not table.exists():
        return []
    with table.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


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


def run_one(row, timeout, work_root):
    start = time.monotonic()
    row, verdict = apply_and_test(row, timeout, work_root)
    return row, verdict, time.monotonic() - start


def apply_and_test(row, timeout, work_root):
    work = work_root / f"m{row['id']}"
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
        status, output = run_limited(["eqy", "-f", "-j", str(EQY_JOBS), "equiv.eqy"],
                                     work, os.environ, timeout)
        (work / "test.log").write_text(output)
        if status is None:
            return row, "timed out"
        return row, "equivalent" if status == 0 else "survived"

    # Builds without the patched file are skipped by the runner, since they
    # give the result of the unpatched design, and the run stops at the first
    # failing test. A build of the patched file that fails leaves a mark, so
    # it counts as no build rather than a kill.
    env = dict(os.environ, BK_RTL_ROOT=str(work / "rtl"),
               BK_BUILD_ROOT=str(work / "build"), BK_MUTANT_FILE=str(target))
    env.pop("BK_COVERAGE_DIR", None)
    env.pop("BK_TIME_LOG", None)
    nodes, _, testcases = row["test"].partition("@")
    env["BK_TESTCASES"] = testcases
    command = [sys.executable, "-m", "pytest", *nodes.split(), "-x", "-q", "-rs",
               "-p", "no:cacheprovider", f"--junitxml={work / 'test.xml'}"]
    if "::" not in nodes:
        command += ["-n", str(FILE_WORKERS)]
    status, output = run_limited(command, REPO, env, timeout)
    (work / "test.log").write_text(output)
    if status is None:
        return row, "timed out"
    if list((work / "build").rglob(BUILD_FAILED)):
        return row, "no build"
    if status == 0:
        return row, "survived" if test_outcomes(work / "test.xml")["run"] else "not reached"
    if not test_outcomes(work / "test.xml")["failed"]:
        return row, "no test result"
    return row, "killed"


def row_cost(row):
    """Rough seconds of a row, for the order of the run."""
    if row["test"].endswith(".eqy"):
        return EQY_COST
    if "::" in row["test"]:
        return NODE_COST
    return UNITS[row["unit"]]["cost"]


def run_limited(command, cwd, env, timeout):
    """Exit status and output of a command, no status past the time limit.

    A run past the limit counts as not run, never as a kill. Its session is
    killed whole, simulators and solvers included.
    """
    with subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True,
                          start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            return None, output
    return process.returncode, output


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


def warm_cache():
    """Compile the Verilator runtime into the compiler cache before the rows
    start, since rows that build at once on an empty cache each compile it."""
    env = {key: value for key, value in os.environ.items() if key != "BK_COVERAGE_DIR"}
    env["PYTHONPATH"] = str(REPO / "dv" / "common")
    result = subprocess.run([sys.executable, "-c", "import bk_runner; bk_runner.warm_cache()"],
                            cwd=REPO, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        print(result.stdout)
        raise SystemExit("mutants: the compiler cache could not be warmed")


def run(args):
    table = (REPO / args.table).resolve() if args.table else TABLE
    if not table.exists():
        raise SystemExit(f"mutants: no table {table}")
    work_root = WORK if table == TABLE else WORK / table.stem
    rows = [row for row in read_table(table) if row["unit"] in ACTIVE
            and (not args.ids or row["id"] in args.ids.split(","))]
    if not rows:
        print("mutants: no active rows")
        return 1

    if args.test:
        rows = [dict(row, test=args.test) for row in rows]

    if not all(row["test"].endswith(".eqy") for row in rows):
        warm_cache()

    # the costliest rows start first, so the workers finish together
    order = sorted(rows, key=row_cost, reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = {row["id"]: (verdict, seconds) for row, verdict, seconds
                    in pool.map(lambda row: run_one(row, args.timeout, work_root), order)}
    results = []
    for row in rows:
        verdict, seconds = outcomes[row["id"]]
        results.append((row, verdict))
        note = " (waived)" if verdict == "survived" and row["waiver"] else ""
        print(f"mutant {row['id']:>3} {row['unit']:<8} {row['kind']:<7} "
              f"{row['file']}:{row['line']:<5} {seconds:6.0f} s  {verdict}{note}  "
              f"{row['test']}")

    survivors = [row for row, verdict in results
                 if verdict == "survived" and not row["waiver"]]
    broken = [row for row, verdict in results
              if verdict in ("no build", "line gone", "no test result", "not reached",
                             "timed out")]
    waived = [row for row, verdict in results if verdict == "survived" and row["waiver"]]
    equivalent = [row for row, verdict in results if verdict == "equivalent"]
    killed = len(results) - len(survivors) - len(broken) - len(waived) - len(equivalent)
    print(f"mutants: {killed} killed, {len(equivalent)} proved equivalent, "
          f"{len(survivors)} survived, {len(waived)} waived, "
          f"{len(broken)} not run (no build, line gone, no test result, not reached "
          f"or timed out)")
    return 1 if survivors or broken or len(waived) > 2 else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("draw")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--ids", default="", help="comma-separated rows, all when empty")
    run_parser.add_argument("--test", default="",
                            help="pytest node ids to run in place of each row's own")
    run_parser.add_argument("--table", default="",
                            help="table to run in place of dv/mutants/mutants.tsv")
    run_parser.add_argument("--timeout", type=float, default=1800,
                            help="seconds of one row before it counts as not run")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
