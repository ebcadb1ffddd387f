"""Area per unit from a hierarchical Yosys `stat -liberty` report."""

import re
import sys

def parse(text):
    """Return local area and child instance counts per module."""
    local, children = {}, {}
    module = None
    for line in text.splitlines():
        head = re.match(r"^=== (\S+) ===$", line.strip())
        if head:
            module = head.group(1).lstrip("\\")
            local.setdefault(module, 0.0)
            children.setdefault(module, {})
            continue
        if module is None:
            continue
        area = re.search(r"Chip area for (?:top )?module '\\?([^']+)': ([0-9.]+)", line)
        if area:
            local[area.group(1)] = float(area.group(2))
            continue
        count = re.match(r"^\s+(\d+)\s+[0-9.E+-]*\s*(\S+)$", line)
        if count:
            children[module][count.group(2).lstrip("\\")] = int(count.group(1))
    return local, children


def total(module, local, children, cache):
    if module not in cache:
        cache[module] = local.get(module, 0.0) + sum(
            n * total(child, local, children, cache)
            for child, n in children.get(module, {}).items() if child in local)
    return cache[module]


def main(path):
    local, children = parse(open(path).read())
    if "lor_top" not in local:
        print(f"area: no lor_top section in {path}", file=sys.stderr)
        return 1
    cache = {}
    top_area = total("lor_top", local, children, cache)
    print(f"{'unit':<16} {'area um2':>12}")
    found = 0
    # Units are the direct children of lor_top
    for child, count in sorted(children.get("lor_top", {}).items()):
        if child in local:
            print(f"{child:<40} {count * total(child, local, children, cache):>12.1f}")
            found += 1
    print(f"{'lor_top':<40} {top_area:>12.1f}")
    if found == 0:
        print("area: lor_top has no unit children in the report", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
