"""Apply each mutant of mutants.tsv to a copy of the RTL and run its test.

These are deliberate test bugs. Each one is written into a copy of rtl/ under
the build folder, never into the product. A mutant is killed when its test
fails on the copy. A copy that does not build, or a run that hits the
wall-clock limit, is reported as such and is not a kill.
"""

import argparse
import csv
import os
import re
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


def load_rows(ids, units, test_prefix=None):
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    # The old and new texts are raw SystemVerilog, so no field is ever quoted
    rows = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    if units:
        rows = [r for r in rows if any(Path(r["file"]).stem.startswith(u) for u in units)]
    if test_prefix:
        rows = [r for r in rows if r["test"].startswith(test_prefix)]
    return rows


def make_copy(row, root):
    if root.exists():
        shutil.rmtree(root)
    shutil.copytree(REPO / "rtl", root / "rtl")
    # Benches may compile their own SystemVerilog wrappers from under LOR_SRC_ROOT
    shutil.copytree(REPO / "dv", root / "dv", ignore=shutil.ignore_patterns("__pycache__"))
    if row is None:
        return True
    target = root / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # An edit above the line moves it; the line is only gone when its text
        # no longer appears exactly once
        matches = [i for i, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return True


def builds(root):
    for filelist in ("lor_full.f", "lor_reduced.f"):
        result = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "--top-module", "lor_top",
             "-f", f"rtl/{filelist}"],
            cwd=root, capture_output=True, text=True)
        if result.returncode != 0:
            return False
    return True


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
    env = dict(os.environ, LOR_SRC_ROOT=str(root), LOR_BUILD=str(root / "sim"))
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
               "-m", "not slow", "--tb=short", test]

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

    # A failing cocotb test is a kill. Without one, a simulator folder that
    # holds no executable means the bench could not build the copy.
    cases = failed_cases(root)
    if not cases and unbuilt(root):
        return "no build", []
    return "killed", cases or [line[7:] for line in log.splitlines()
                               if line.startswith("FAILED ")]


def run_baseline(test, build, timeout):
    root = build / "baseline" / re.sub(r"[^A-Za-z0-9]+", "_", test).strip("_")
    make_copy(None, root)
    outcome, _ = run_test(test, root, timeout)
    return outcome


def run_row(row, build, timeout):
    root = build / row["id"]
    start = time.time()
    cases = []
    if not make_copy(row, root):
        outcome = "line gone"
    elif not builds(root):
        outcome = "no build"
    else:
        outcome, cases = run_test(row["test"], root, timeout)
    return outcome, cases, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "mutants"))
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--test-prefix", help="only rows whose test path starts with this")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the clean run of each test before its mutants")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    rows = load_rows(args.ids, args.units, args.test_prefix)
    if not rows:
        print("mutants: no rows selected")
        return 1
    jobs = max(1, args.jobs)

    # Clean runs first. A test that fails without a mutant cannot kill one.
    broken = {}
    if not args.no_baseline:
        tests = sorted({row["test"] for row in rows})
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            futures = {pool.submit(run_baseline, t, build, args.timeout): t for t in tests}
            for future in as_completed(futures):
                test, outcome = futures[future], future.result()
                print(f"baseline\t{test}\t{'passes' if outcome == 'survived' else outcome}",
                      flush=True)
                if outcome != "survived":
                    broken[test] = outcome

    outcome = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_row, row, build, args.timeout): row
                   for row in rows if row["test"] not in broken}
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
