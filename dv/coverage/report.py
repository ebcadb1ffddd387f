#!/usr/bin/env python3
"""Merge the per-run Verilator coverage and report line and branch figures for rtl/."""

import argparse
import hashlib
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.tsv"
TARGET = 90.0
FUNCTION = re.compile(r"\bfunction\b")
CODE = re.compile(r"^\s*(always_ff|always_comb|always|assign)\b", re.MULTILINE)

# File prefix to unit, first match wins
UNITS = [
    ("lor_afe_", "afe_if"), ("lor_canc_", "canceller core"), ("lor_ec", "ec"),
    ("lor_next", "next"), ("lor_rxf", "rxfront"), ("lor_ffe", "ffe"), ("lor_slc_", "slicer"),
    ("lor_slicer", "slicer"), ("lor_lms", "lms"), ("lor_ted", "ted"), ("lor_mon", "mon"),
    ("lor_seq", "seq"), ("lor_csr", "csr"), ("lor_booth", "booth"), ("lor_pkg", "package"),
    ("lor_rst_sync", "top"), ("lor_top", "top"),
]


def unit_of(path):
    name = Path(path).name
    return next((unit for prefix, unit in UNITS if name.startswith(prefix)), "other")


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


POINT = re.compile(r"^C '(.*)' (\d+)$")


def check_format(dat, errors):
    """verilator_coverage skips a line it cannot read, so every input is checked first."""
    for number, raw in enumerate(dat.read_text(errors="replace").splitlines(), 1):
        if not (number == 1 and raw.startswith("# SystemC::Coverage-")) and not POINT.match(raw):
            errors.append(f"{dat.name}:{number}: unparsed line {raw[:120]!r}")
            return


def read_points(dat, errors):
    """Coverage points of rtl/ outside rtl/chk/, summed over instances."""
    points = defaultdict(int)
    spans = {}
    user = defaultdict(int)
    for number, raw in enumerate(dat.read_text(errors="replace").splitlines(), 1):
        if number == 1 and raw.startswith("# SystemC::Coverage-"):
            continue
        match = POINT.match(raw)
        fields = {}
        if match:
            items = [item.split("\x02", 1) for item in match.group(1).split("\x01") if item]
            fields = dict(item for item in items if len(item) == 2)
        if not match or "f" not in fields or "l" not in fields or not fields["l"].isdigit():
            errors.append(f"{dat.name}:{number}: unparsed line {raw[:120]!r}")
            continue
        count = match.group(2)
        path = Path(fields["f"])
        try:
            rel = path.resolve().relative_to(REPO).as_posix()
        except ValueError:
            rel = path.as_posix()
        kind = fields.get("t", "")
        if kind == "user":
            user[(rel, fields.get("o", ""), fields.get("h", ""))] += int(count)
            continue
        if not rel.startswith("rtl/") or rel.startswith("rtl/chk/") or kind not in ("line", "branch"):
            continue
        point = (rel, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        points[point] += int(count)
        spans[point] = parse_lines(fields.get("S", "")) or {point[1]}
    return points, spans, user


def is_branch(point):
    return point[3] == "branch" or point[4] != "block"


def read_exclusions(errors):
    rules = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("\t")]
        if len(fields) != 3 or not all(fields):
            errors.append(f"{EXCLUSIONS.name}:{number}: need file, source text and reason "
                          "separated by tabs")
            continue
        rules.append({"file": fields[0], "text": fields[1], "reason": fields[2],
                      "where": f"{EXCLUSIONS.name}:{number}", "points": 0})
    return rules


def apply_exclusions(points, spans, rules, errors):
    sources = {}
    excluded_lines = defaultdict(set)
    for rule in rules:
        path = REPO / rule["file"]
        if not path.is_file():
            errors.append(f"{rule['where']}: {rule['file']} does not exist")
            continue
        text = sources.setdefault(rule["file"], path.read_text().splitlines())
        lines = rule.setdefault("lines", set())
        for number, line in enumerate(text, 1):
            if rule["text"] not in line:
                continue
            last = number
            if FUNCTION.search(line):
                last = next((n for n in range(number, len(text) + 1)
                             if "endfunction" in text[n - 1]), number)
            lines.update(range(number, last + 1))
        excluded_lines[rule["file"]] |= lines

    kept = {}
    for point, count in points.items():
        rule = next((r for r in rules if r["file"] == point[0] and point[1] in r.get("lines", ())),
                    None)
        if rule:
            rule["points"] += 1
        else:
            kept[point] = count
    for rule in rules:
        if rule["points"] == 0 and rule["file"] in sources:
            errors.append(f"{rule['where']}: '{rule['text']}' matches no coverage point in "
                          f"{rule['file']}")
    return kept, excluded_lines


def figures(points, spans, excluded_lines):
    """Per file: line counts, branch points and their hits."""
    files = defaultdict(lambda: {"lines": defaultdict(int), "branches": {}})
    for point, count in points.items():
        entry = files[point[0]]
        for line in spans[point] - excluded_lines.get(point[0], set()):
            entry["lines"][line] = max(entry["lines"][line], count)
        if is_branch(point):
            entry["branches"][point] = count
    return files


def tally(entry):
    """Lines hit, lines, branch arms hit, branch arms."""
    lines = entry["lines"].values()
    branches = entry["branches"].values()
    return (sum(1 for count in lines if count), len(lines),
            sum(1 for count in branches if count), len(branches))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(line_hit, line_total, branch_hit, branch_total):
    if line_total == 0 and branch_total == 0:
        return f"{'no points':>16}"
    return (f"{percent(line_hit, line_total):6.1f}% {line_hit:4}/{line_total:<4}"
            f"{percent(branch_hit, branch_total):6.1f}% {branch_hit:4}/{branch_total:<4}")


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(f"{low}" if low == high else f"{low}-{high}" for low, high in groups)


def merge_cover_points(files):
    merged = {}
    for path in files:
        for name, entry in json.loads(path.read_text()).items():
            if "bins" not in entry:
                continue
            bins = merged.setdefault(name, {})
            for key, value in entry["bins"].items():
                bins[key] = bins.get(key, 0) + value
    return merged


def main():
    global REPO
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--wall", type=int)
    parser.add_argument("--root", type=Path, default=REPO,
                        help="tree whose rtl/ the runs were built from (LOR_SRC_ROOT of a copy)")
    args = parser.parse_args()
    REPO = args.root.resolve()
    errors = []
    args.out.mkdir(parents=True, exist_ok=True)

    # Runs
    runs_file = args.data / "runs.jsonl"
    runs = [json.loads(line) for line in runs_file.read_text().splitlines()] if runs_file.is_file() else []
    if not runs:
        errors.append(f"no simulation runs recorded in {args.data}")
    passed = [run for run in runs if run["status"] == "pass" and run.get("dat")]

    # A file edited during the run would have its counts put on the wrong lines
    for run in passed:
        changed = [name for name, digest in sorted(run.get("rtl", {}).items())
                   if not (REPO / name).is_file()
                   or hashlib.sha1((REPO / name).read_bytes()).hexdigest() != digest]
        if "rtl" not in run or changed:
            errors.append(f"run {run['test']} ({run['build']}) was built from other RTL than the "
                          f"tree has now: {', '.join(changed) or 'no digests recorded'}")
    for run in runs:
        if run["status"] != "pass":
            errors.append(f"run {run['test']} ({run['build']}) failed, its coverage is left out: "
                          f"{run['error']}")
        elif not run.get("dat"):
            errors.append(f"run {run['test']} ({run['build']}) wrote no coverage.dat")

    # Merge
    merged = args.out / "merged.dat"
    inputs = [str(args.data / run["dat"]) for run in passed]
    for name in inputs:
        if Path(name).is_file():
            check_format(Path(name), errors)
    points, spans, user = {}, {}, {}
    if inputs:
        steps = [["verilator_coverage", "--write", str(merged)] + inputs,
                 ["verilator_coverage", "--write-info", str(args.out / "merged.info"), str(merged)],
                 ["verilator_coverage", "--annotate", str(args.out / "annotated"),
                  "--annotate-min", "1", str(merged)]]
        for step in steps:
            done = subprocess.run(step, capture_output=True, text=True)
            if done.returncode:
                errors.append(f"{' '.join(step[:2])} failed: {done.stderr.strip()[:300]}")
                break
        else:
            points, spans, user = read_points(merged, errors)

    rules = read_exclusions(errors)
    raw = figures(points, spans, {})
    points, excluded_lines = apply_exclusions(points, spans, rules, errors)
    files = figures(points, spans, excluded_lines)

    # Files that were never built
    listed = [line.strip() for line in (REPO / "rtl" / "lor_full.f").read_text().splitlines()
              if line.strip().endswith(".sv")]
    for name in listed:
        files.setdefault(name, {"lines": {}, "branches": {}})

    # Per file and per unit
    print(f"{'file':30} {'unit':15} {'lines':>16} {'branches':>16}")
    units = defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    detail = []
    for name in sorted(files):
        entry = files[name]
        counts = tally(entry)
        for index, value in enumerate(counts):
            units[unit_of(name)][index] += value
            total[index] += value
        print(f"{name:30} {unit_of(name):15} {row(*counts)}")
        if counts[1] == 0 and CODE.search((REPO / name).read_text()):
            errors.append(f"{name} holds logic but no run recorded coverage for it")

        # Uncovered lines and branch arms with their source
        missed_lines = [line for line, count in entry["lines"].items() if not count]
        missed_branches = sorted(p for p, count in entry["branches"].items() if not count)
        if missed_lines or missed_branches:
            source = (REPO / name).read_text().splitlines()
            detail.append(f"{name} ({unit_of(name)})")
            detail.append(f"  lines not hit: {ranges(missed_lines) or 'none'}")
            for point in missed_branches:
                text = source[point[1] - 1].strip() if point[1] <= len(source) else ""
                detail.append(f"  {point[1]:4}  {point[4]:9}  {text}")

    print()
    print(f"{'unit':30} {'':15} {'lines':>16} {'branches':>16}")
    for unit in sorted(units):
        print(f"{unit:30} {'':15} {row(*units[unit])}")

    line_total_pct = percent(total[0], total[1])
    branch_total_pct = percent(total[2], total[3])
    print()
    print(f"total lines    {line_total_pct:5.1f}% ({total[0]}/{total[1]})")
    print(f"total branches {branch_total_pct:5.1f}% ({total[2]}/{total[3]})")
    raw_total = [sum(column) for column in zip((0, 0, 0, 0), *map(tally, raw.values()))]
    print(f"before exclusions {percent(raw_total[0], raw_total[1]):5.1f}% lines "
          f"({raw_total[0]}/{raw_total[1]}), {percent(raw_total[2], raw_total[3]):5.1f}% branches "
          f"({raw_total[2]}/{raw_total[3]})")
    for rule in rules:
        print(f"excluded {rule['points']} points at '{rule['text']}' in {rule['file']}: "
              f"{rule['reason']}")
    if total[1] == 0:
        errors.append("no rtl/ coverage points were recorded")
    if line_total_pct < TARGET:
        errors.append(f"line coverage {line_total_pct:.1f}% is below {TARGET:.0f}%")
    if branch_total_pct < TARGET:
        errors.append(f"branch coverage {branch_total_pct:.1f}% is below {TARGET:.0f}%")
    (args.out / "uncovered.txt").write_text("\n".join(detail) + "\n")
    print(f"uncovered lines and branch arms: {args.out / 'uncovered.txt'}")

    # SVA cover properties, if the checkers carry any
    if user:
        hit = sum(1 for count in user.values() if count)
        print(f"SVA cover properties hit: {hit}/{len(user)}")
        for (name, comment, hierarchy), count in sorted(user.items()):
            if not count:
                print(f"  not hit: {hierarchy} {comment} ({name})")

    # Test plan cover points from the top-level bench
    point_files = [args.data / name for run in passed for name in run.get("points", [])]
    plan = merge_cover_points(point_files)
    print()
    if not plan:
        print("test plan cover points: no cover point file was written by a passing top-level run")
        if any(run["toplevel"] == "lor_top" for run in passed):
            errors.append("top-level runs passed but none wrote test plan cover points")
    else:
        print(f"test plan cover points from {len(point_files)} runs:")
        for name, bins in sorted(plan.items()):
            missed = [key for key, value in bins.items() if not value]
            print(f"  {name:26} {len(bins) - len(missed):3}/{len(bins):<3}"
                  + (f" not hit: {', '.join(missed)}" if missed else ""))
        (args.out / "cover_points.json").write_text(json.dumps(plan, indent=1) + "\n")

    # Build and simulation time per group, summed over its runs
    groups = defaultdict(lambda: [0, 0, 0.0, 0.0])
    for run in runs:
        entry = groups[run.get("group") or "-"]
        entry[0] += 1
        entry[1] += run["status"] == "pass"
        entry[2] += run.get("build_seconds", 0.0)
        entry[3] += run["seconds"] - run.get("build_seconds", 0.0)
    print()
    print(f"{'group':10} {'runs':>5} {'passed':>7} {'build s':>8} {'simulation s':>13}")
    for name, (count, good, build, simulation) in sorted(groups.items()):
        print(f"{name:10} {count:5} {good:7} {build:8.0f} {simulation:13.0f}")

    summary = {"wall_seconds": args.wall, "runs": len(runs), "runs_passed": len(passed),
               "groups": {name: {"runs": entry[0], "passed": entry[1],
                                 "build_seconds": round(entry[2]),
                                 "simulation_seconds": round(entry[3])}
                          for name, entry in groups.items()},
               "lines": [total[0], total[1], round(line_total_pct, 2)],
               "branches": [total[2], total[3], round(branch_total_pct, 2)],
               "errors": errors}
    (args.out / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    print()
    print(f"{len(passed)} of {len(runs)} runs passed with coverage data"
          + (f", {args.wall} s wall" if args.wall is not None else ""))
    for error in errors:
        print(f"error: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
