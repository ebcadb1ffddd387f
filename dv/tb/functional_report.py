#!/usr/bin/env python3
"""Merged functional coverage of the top-level runs, every bin hit or missed."""

import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "coverage"))

from report import merge_cover_points  # noqa: E402


def point_files(folder):
    """Cover point files of the passing runs in a coverage data folder, or every
    bench file under a build folder."""
    runs_file = folder / "runs.jsonl"
    if runs_file.is_file():
        runs = [json.loads(line) for line in runs_file.read_text().splitlines() if line.strip()]
        return [folder / name for run in runs if run["status"] == "pass"
                for name in run.get("points", [])], len(runs)
    files = sorted(folder.rglob("coverage_*.json"))
    return files, len(files)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path,
                        help="coverage data folder (with runs.jsonl) or a build folder")
    parser.add_argument("--out", type=Path, help="text report to write as well")
    args = parser.parse_args()

    files, runs = point_files(args.folder)
    merged = merge_cover_points(files)
    lines = []
    if not merged:
        lines.append(f"functional coverage: no cover point file from a passing top-level run "
                     f"in {args.folder} ({runs} runs)")
    else:
        total = sum(len(bins) for bins in merged.values())
        hit = sum(1 for bins in merged.values() for count in bins.values() if count)
        lines.append(f"functional coverage from {len(files)} top-level runs: {hit}/{total} bins hit")
        for name, bins in sorted(merged.items()):
            missed = [key for key, count in bins.items() if not count]
            lines.append(f"  {name}: {len(bins) - len(missed)}/{len(bins)}")
            lines.append("    hit: " + (", ".join(f"{key} ({count})" for key, count in bins.items()
                                               if count) or "-"))
            lines.append("    missed: " + (", ".join(missed) or "-"))
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text)
    # No file at all means the bench wrote nothing, which a coverage run must not hide
    return 0 if merged else 1


if __name__ == "__main__":
    sys.exit(main())
