"""Standard-cell area per unit from the Yosys `stat -liberty` report of lor_top."""

import re
import sys
from pathlib import Path

TARGET_UM2 = 150_000.0
CONFIG = Path(__file__).resolve().parent / "config.mk"


def expected_units():
    match = re.search(r"^LOR_UNITS\s*=\s*(.+)$", CONFIG.read_text(), re.MULTILINE)
    return [f"lor_{name}" for name in match.group(1).split()] if match else []


def parse(text):
    """Local area, sequential area and child instance counts per module.

    Only the per-module sections are read. The closing design hierarchy
    section lists every module again with its area including submodules.
    """
    local, sequential, children = {}, {}, {}
    module = None
    in_submodules = False
    for line in text.splitlines():
        if line.strip() == "=== design hierarchy ===":
            break
        head = re.match(r"^=== (\S+) ===$", line.strip())
        if head:
            module = head.group(1).lstrip("\\")
            local.setdefault(module, 0.0)
            sequential.setdefault(module, 0.0)
            children.setdefault(module, {})
            in_submodules = False
            continue
        if module is None:
            continue
        area = re.search(r"Chip area for (?:top )?module '\\?([^']+)': ([0-9.]+)", line)
        if area:
            local[area.group(1)] = float(area.group(2))
            continue
        flops = re.search(r"of which used for sequential elements: ([0-9.]+)", line)
        if flops:
            sequential[module] = float(flops.group(1))
            continue

        # Child instances follow the submodules count line, one per line
        if re.match(r"^\s+\d+\s+\S*\s+submodules$", line):
            in_submodules = True
            continue
        child = re.match(r"^\s+(\d+)\s+\S*\s+(\S+)$", line)
        if in_submodules and child and not child.group(2).startswith("$"):
            children[module][child.group(2).lstrip("\\")] = int(child.group(1))
        elif not child:
            in_submodules = False
    return local, sequential, children


def total(module, table, children, cache):
    if module not in cache:
        cache[module] = table.get(module, 0.0) + sum(
            count * total(child, table, children, cache)
            for child, count in children.get(module, {}).items())
    return cache[module]


def unit_name(module):
    """lor_ec$lor_top.u_ec is the kept module of instance u_ec."""
    return module.split("$", 1)[0]


def main(path):
    local, sequential, children = parse(Path(path).read_text())
    if "lor_top" not in local:
        print(f"area: no lor_top section in {path}", file=sys.stderr)
        return 1
    missing = [child for child in children.get("lor_top", {}) if child not in local]
    if missing:
        print(f"area: no section for {', '.join(missing)}", file=sys.stderr)
        return 1

    area_cache, flop_cache = {}, {}
    rows = []
    for child, count in sorted(children["lor_top"].items()):
        rows.append((unit_name(child), count * total(child, local, children, area_cache),
                     count * total(child, sequential, children, flop_cache)))
    rows.append(("lor_top glue", local["lor_top"], sequential.get("lor_top", 0.0)))
    top_area = total("lor_top", local, children, area_cache)
    top_flops = total("lor_top", sequential, children, flop_cache)

    print(f"{'unit':<16} {'area um2':>12} {'sequential um2':>15}")
    for name, area, flops in rows:
        print(f"{name:<16} {area:>12,.1f} {flops:>15,.1f}")
    print(f"{'total':<16} {top_area:>12,.1f} {top_flops:>15,.1f}")

    status = 0
    absent = sorted(set(expected_units()) - {name for name, _, _ in rows})
    if absent:
        # A unit that lost its hierarchy is counted in the glue, so the table
        # would be wrong without this check
        print(f"area: {', '.join(absent)} not kept as a unit of lor_top", file=sys.stderr)
        status = 1
    verdict = "met" if top_area <= TARGET_UM2 else "missed"
    print(f"area {top_area / 1e6:.4f} mm2 against {TARGET_UM2 / 1e6:.2f} mm2: {verdict}")
    if top_area > TARGET_UM2:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
