#!/usr/bin/env python3
"""Checks one routed block of the stock flow: slack at both corners, router DRC, limits."""

import re
import sys
from pathlib import Path


def section(text, title):
    match = re.search(r"^finish " + re.escape(title) + r"\n-+\n(.*?)(?=^=+$|\Z)", text, re.M | re.S)
    if not match:
        raise SystemExit(f"pnr check: no section '{title}' in the final report")
    return match.group(1)


def worst_slack(body, title):
    # Take the least slack over every path group, because the first group listed need not be
    # the worst (the port-to-port group often is).
    paths = re.split(r"^(?=Startpoint: )", body, flags=re.M)
    found = []
    for path in paths:
        match = re.search(r"^\s*(-?\d+\.\d+)\s+slack", path, re.M)
        if match:
            corner = re.search(r"^Corner: (\S+)", path, re.M)
            group = re.search(r"^Path Group: (\S+)", path, re.M)
            found.append((float(match.group(1)), corner.group(1) if corner else "?",
                          group.group(1) if group else "?"))
    if not found:
        raise SystemExit(f"pnr check: no slack in '{title}'")
    return min(found)


def count(text, title):
    match = re.search(r"count (\d+)", section(text, title))
    if not match:
        raise SystemExit(f"pnr check: no count in '{title}'")
    return int(match.group(1))


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: pnr_check.py FLOW_DIR BLOCK")
    flow = Path(sys.argv[1])
    block = sys.argv[2]
    reports = flow / "reports/asap7" / block / "base"
    logs = flow / "logs/asap7" / block / "base"
    final = reports / "6_finish.rpt"
    route_log = logs / "5_2_route.log"
    for path in (final, route_log, reports / "5_route_drc.rpt"):
        if not path.is_file():
            raise SystemExit(f"pnr check: missing {path}")
    print(f"pnr check: {block}")
    text = final.read_text()

    setup, setup_corner, setup_group = worst_slack(section(text, "report_checks -path_delay max"),
                                                   "setup")
    hold, hold_corner, hold_group = worst_slack(section(text, "report_checks -path_delay min"),
                                                "hold")
    drc = re.findall(r"Number of violations = (\d+)", route_log.read_text())
    if not drc:
        raise SystemExit("pnr check: the router log gives no violation count")
    drc_final = int(drc[-1])
    drc_lines = sum(1 for line in (reports / "5_route_drc.rpt").read_text().splitlines() if line.strip())
    counts = {
        title: count(text, title)
        for title in ("setup_violation_count", "hold_violation_count", "max_slew_violation_count",
                      "max_cap_violation_count", "max_fanout_violation_count")
    }

    print(f"  worst setup slack  {setup:9.2f} ps ({setup_corner}, group {setup_group})")
    print(f"  worst hold slack   {hold:9.2f} ps ({hold_corner}, group {hold_group})")
    print(f"  router violations  {drc_final} (report lines {drc_lines})")
    for title, value in counts.items():
        print(f"  {title:26s} {value}")

    failures = []
    if setup < 0:
        failures.append("setup")
    if hold < 0:
        failures.append("hold")
    if drc_final or drc_lines:
        failures.append("router DRC")
    failures += [title for title, value in counts.items() if value]
    if failures:
        print(f"pnr check: {block} FAILED: {', '.join(failures)}")
        sys.exit(1)
    print(f"pnr check: {block} passed")


if __name__ == "__main__":
    main()
