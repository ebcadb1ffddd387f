"""Apply each mutant of mutants.tsv to a copy of the RTL and run its test.

These are deliberate test bugs. Each one is written into a copy of rtl/ under
the build folder, never into the product. A mutant is killed when a cocotb test
fails on the copy (assertion, scoreboard mismatch or the bench's cycle
watchdog). A copy that does not build, or a run that hits the wall-clock limit,
is reported as such and is not a kill.
"""

import argparse
import csv
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.tsv"


def load_waivers():
    """Equivalent survivors, at most two, each with its reason."""
    with open(WAIVERS, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    if len(rows) > 2:
        raise SystemExit("mutants: more than two waivers")
    return {row["id"]: row["reason"] for row in rows}


def load_rows(ids, units, test_prefix=None, table=TABLE):
    with open(table, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    # The old and new texts are raw SystemVerilog, so no field is ever quoted
    rows = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    if units:
        rows = [r for r in rows if any(Path(r["file"]).stem.startswith(u) for u in units)]
    if test_prefix:
        rows = [r for r in rows
                if any(t.startswith(test_prefix) for t in split_test(r["test"])[1])]
    return rows


def stale_rows(rows):
    """Rows whose old text is not on their line of the current RTL."""
    stale = []
    for row in rows:
        lines = (REPO / row["file"]).read_text().splitlines() if (REPO / row["file"]).is_file() else []
        index = int(row["line"]) - 1
        found = lines[index].strip() if 0 <= index < len(lines) else "(no such line)"
        if row["old"] not in found:
            stale.append(f"{row['id']} {row['file']}:{row['line']}\n"
                         f"    expected: {row['old']}\n    found:    {found}")
    return stale


def make_copy(row, root):
    if root.exists():
        shutil.rmtree(root)
    shutil.copytree(REPO / "rtl", root / "rtl")
    # Benches may compile their own SystemVerilog wrappers from under LOR_SRC_ROOT
    shutil.copytree(REPO / "dv", root / "dv", ignore=shutil.ignore_patterns("__pycache__"))
    if row is None:
        return
    target = root / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))


def split_test(test):
    """NAME=VALUE words of a test field set the environment of its run."""
    words = shlex.split(test)
    settings = dict(word.split("=", 1) for word in words if re.match(r"^[A-Z_][A-Z0-9_]*=", word))
    targets = [word for word in words if not re.match(r"^[A-Z_][A-Z0-9_]*=", word)]
    return settings, targets


def failed_cases(root):
    names = []
    for xml in sorted((root / "sim").glob("*/results_*.xml")):
        try:
            tree = ElementTree.parse(xml)
        except ElementTree.ParseError:
            continue
        for case in tree.iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                names.append(f"{xml.parent.name}:{case.get('name')}")
    return names


def unbuilt(root):
    for folder in (root / "sim").glob("*"):
        if not folder.is_dir():
            continue
        built = False
        for path in folder.iterdir():
            if path.is_file() and os.access(path, os.X_OK):
                with open(path, "rb") as handle:
                    built = built or handle.read(4) == b"\x7fELF"
        if not built:
            return True
    return False


def run_test(test, root, timeout):
    settings, targets = split_test(test)
    env = dict(os.environ, LOR_SRC_ROOT=str(root), LOR_BUILD=str(root / "sim"), **settings)
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
               "-m", "not slow", "--tb=short", *targets]

    # The simulator is a grandchild that holds the pipes open, so the whole
    # session is killed on a time-out
    process = subprocess.Popen(command, cwd=REPO, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        (root / "pytest.log").write_text(log)
        return "time-out", []
    (root / "pytest.log").write_text(log)

    # Exit code 1 alone means a test failed. Collection errors, an empty
    # selection or an internal error are not kills.
    if process.returncode == 0:
        if re.search(r"\b[1-9]\d* passed\b", log) is None:
            return "no test ran", []
        return "survived", []
    if process.returncode != 1:
        return f"pytest error {process.returncode}", []

    # Only a failing cocotb test is a kill. Without one, a simulator folder
    # that holds no executable means the bench could not build the copy, and
    # anything else (a crash, no results file) is an error of the run.
    cases = failed_cases(root)
    if cases:
        return "killed", cases
    if unbuilt(root):
        return "no build", []
    return "no cocotb failure", [line[7:] for line in log.splitlines()
                                 if line.startswith("FAILED ")]


def run_baseline(test, build, timeout):
    root = build / "baseline" / re.sub(r"[^A-Za-z0-9]+", "_", test).strip("_")
    make_copy(None, root)
    outcome, _ = run_test(test, root, timeout)
    return outcome


def run_row(row, build, timeout):
    root = build / row["id"]
    start = time.time()
    make_copy(row, root)
    outcome, cases = run_test(row["test"], root, timeout)
    return outcome, cases, time.time() - start


def is_top(row):
    return any(target.startswith("dv/tests") for target in split_test(row["test"])[1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "mutants"))
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--test-prefix", help="only rows whose test path starts with this")
    parser.add_argument("--timeout", type=int, default=900,
                        help="wall-clock limit of one run in seconds")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--baseline", choices=("all", "settings", "none"), default="all",
                        help="clean run of every test first, only of the tests whose field "
                             "sets the environment, or none")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    rows = load_rows(args.ids, args.units, args.test_prefix, args.table)
    if not rows:
        print("mutants: no rows selected")
        return 1
    jobs = max(1, args.jobs)
    if not (args.ids or args.units or args.test_prefix):
        control = sum(1 for row in rows if row["class"] == "control")
        if len(rows) != 30 or control != 15:
            print(f"mutants: the table holds {len(rows)} rows, {control} in control logic, "
                  "where 30 and 15 are required", file=sys.stderr)
            return 2

    # A row is applied at its line only. Rows whose line moved are fixed in
    # the table, never searched for, so a stale row stops the run here.
    stale = stale_rows(rows)
    if stale:
        print("mutants: the old text is not on the row's line, update the table:", file=sys.stderr)
        for entry in stale:
            print(f"  {entry}", file=sys.stderr)
        return 2

    # Clean runs first. A test that fails without a mutant cannot kill one.
    # The plain tests have just passed in make test when CI calls this, so
    # only the shortened runs with their own settings need one there.
    broken = {}
    tests = sorted({row["test"] for row in rows})
    if args.baseline == "settings":
        tests = [test for test in tests if split_test(test)[0]]
    elif args.baseline == "none":
        tests = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_baseline, t, build, args.timeout): t for t in tests}
        for future in as_completed(futures):
            test, outcome = futures[future], future.result()
            print(f"baseline\t{test}\t{'passes' if outcome == 'survived' else outcome}",
                  flush=True)
            if outcome != "survived":
                broken[test] = outcome

    # Top-level rows take longest, so they start first
    outcome = {}
    ordered = sorted(rows, key=lambda row: not is_top(row))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_row, row, build, args.timeout): row
                   for row in ordered if row["test"] not in broken}
        for row in rows:
            if row["test"] in broken:
                outcome[row["id"]] = "baseline fails"
                print(f"{row['id']}\t{row['file']}:{row['line']}\tbaseline fails\t0 s",
                      flush=True)
        for future in as_completed(futures):
            row = futures[future]
            result, cases, seconds = future.result()
            outcome[row["id"]] = result
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{result}\t{seconds:.0f} s\t"
                  f"{' '.join(cases)}", flush=True)

    killed = sum(1 for v in outcome.values() if v == "killed")
    print(f"mutants: {killed} killed of {len(outcome)}")
    waived = load_waivers()
    for key in sorted(outcome):
        if outcome[key] == "survived" and key in waived:
            print(f"{key} waived: {waived[key]}")
    bad = [k for k in sorted(outcome)
           if outcome[k] != "killed" and not (outcome[k] == "survived" and k in waived)]
    if bad:
        print("mutants not killed: " + ", ".join(f"{k} ({outcome[k]})" for k in bad))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
