"""Summary of a layout run, which fails on negative slack of any check, an unrouted net or a DRC violation."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def find_one(root, name):
    found = sorted(root.rglob(name))
    if not found:
        raise SystemExit(f"pnr_report: no {name} under {root}")
    return found[0]


def section(text, pattern, what):
    match = re.search(pattern, text, re.MULTILINE | re.DOTALL)
    if not match:
        raise SystemExit(f"pnr_report: {what} missing from the reports")
    return match


def main():
    root = Path(sys.argv[1])
    corners = (root / "corners.rpt").read_text()
    rows = []

    area = section(corners, r"^Design area ([0-9.]+) \S+ ([0-9.]+)% utilization", "design area")
    rows.append(("Standard-cell area", f"{float(area.group(1)):,.1f} um2"))
    rows.append(("Utilization", f"{area.group(2)} %"))

    for corner in CORNERS:
        for check in ("setup", "hold", "recovery", "removal"):
            slack = section(corners, rf"^slack {corner} {check} (-?[0-9.]+) ps",
                            f"{check} slack at {corner}")
            rows.append((f"Worst {check} slack, {corner}", f"{float(slack.group(1)):+.1f} ps"))
    for corner in CORNERS:
        block = section(corners, rf"^== power {corner} ==\n(.*?)^(?:==|Design area)",
                        f"power at {corner}").group(1)
        total = section(block, r"^Total[ \t]+\S+[ \t]+\S+[ \t]+\S+[ \t]+(\S+)", f"total power at {corner}")
        rows.append((f"Power, {corner}", f"{float(total.group(1)) * 1e3:.2f} mW"))
    rows.append(("Parasitics", section(corners, r"^parasitics (\w+)", "parasitics").group(1)))

    nets = section(corners, r"^nets checked (\d+), unrouted (\d+)", "routed net count")
    checked, unrouted = int(nets.group(1)), int(nets.group(2))
    rows.append(("Unrouted nets", f"{unrouted} of {checked}"))

    # Every violation of the detailed router's report starts with its type. An
    # empty report is only trusted when the router's last count agrees.
    drc = find_one(root / "reports", "5_route_drc.rpt").read_text().count("violation type:")
    route_log = find_one(root / "logs", "5_2_route.log").read_text()
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        raise SystemExit("pnr_report: no violation count in 5_2_route.log")
    if int(counts[-1]) != drc:
        raise SystemExit(f"pnr_report: router counted {counts[-1]} violations, report lists {drc}")
    rows.append(("DRC violations after routing", str(drc)))

    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    failed = [name for name, value in rows if name.startswith("Worst") and value.startswith("-")]
    if unrouted or not checked:
        failed.append("Unrouted nets")
    if drc:
        failed.append("DRC violations after routing")
    if failed:
        print(f"pnr: not met: {', '.join(failed)}", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
