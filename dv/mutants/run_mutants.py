"""Apply each mutant of mutants.tsv to a copy of the RTL and run its test.

These are deliberate test bugs. Each one is written into a copy of rtl/ under
the build folder, never into the product. A mutant is killed when its test
fails on the copy. A copy that does not build, or a run that hits the
wall-clock limit, is reported as such and is not a kill.
"""

import argparse
import csv
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"


def load_rows(ids, units):
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t"))
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    if units:
        rows = [r for r in rows if any(Path(r["file"]).stem.startswith(u) for u in units)]
    return rows


def make_copy(row, root):
    if root.exists():
        shutil.rmtree(root)
    shutil.copytree(REPO / "rtl", root / "rtl")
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


def run_test(row, root, build, timeout):
    env = dict(os.environ, LOR_SRC_ROOT=str(root), LOR_BUILD=str(build / "sim"))
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
               "-m", "not slow", row["test"]]
    try:
        result = subprocess.run(command, cwd=REPO, env=env, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    return "survived" if result.returncode == 0 else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "mutants"))
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    build = Path(args.build).resolve()
    rows = load_rows(args.ids, args.units)
    if not rows:
        print("mutants: no rows selected")
        return 1
    outcome = {}
    for row in rows:
        root = build / row["id"]
        start = time.time()
        if not make_copy(row, root):
            outcome[row["id"]] = "line gone"
        elif not builds(root):
            outcome[row["id"]] = "no build"
        else:
            outcome[row["id"]] = run_test(row, root, root, args.timeout)
        print(f"{row['id']}\t{row['file']}:{row['line']}\t{outcome[row['id']]}\t"
              f"{time.time() - start:.0f} s", flush=True)
    killed = sum(1 for v in outcome.values() if v == "killed")
    print(f"mutants: {killed} killed of {len(outcome)}")
    bad = [k for k, v in outcome.items() if v != "killed"]
    if bad:
        print("mutants not killed: " + ", ".join(f"{k} ({outcome[k]})" for k in bad))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
