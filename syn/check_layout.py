#!/usr/bin/env python3
"""Check one layout from the reports of the flow and print its figures."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"layout check: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def read_metric(metrics, path, key):
    if key not in metrics:
        fail(f"{path} has no {key}")
    return metrics[key]


def main():
    if len(sys.argv) != 3:
        fail("usage: check_layout.py LAYOUT_DIR NAME")
    layout_dir = Path(sys.argv[1])
    name = sys.argv[2]
    logs = layout_dir / "logs" / "asap7" / name / "base"
    reports = layout_dir / "reports" / "asap7" / name / "base"

    # Router and final metrics
    route_path = logs / "5_2_route.json"
    route = json.loads(read_text(route_path))
    drc_errors = read_metric(route, route_path, "detailedroute__route__drc_errors")
    finish_path = logs / "6_report.json"
    finish = json.loads(read_text(finish_path))
    cells = read_metric(finish, finish_path, "finish__design__instance__count__stdcell")
    area = read_metric(finish, finish_path, "finish__design__instance__area__stdcell")
    die_area = read_metric(finish, finish_path, "finish__design__die__area")

    # Worst slack of each corner and check, over all path groups
    check_path = reports / "6_layout_check.rpt"
    text = read_text(check_path)
    sections = re.split(r"^corner (\S+) (\S+)$", text, flags=re.M)
    slacks = {}
    for corner, check, body in zip(sections[1::3], sections[2::3], sections[3::3]):
        values = re.findall(r"^\S.*\s(-?\d+\.\d+) \((?:MET|VIOLATED)\)$", body, flags=re.M)
        if not values or len(values) != len(re.findall(r"\((?:MET|VIOLATED)\)", body)):
            fail(f"{check_path} gives no readable {corner} {check} slack")
        slacks[corner, check] = min(float(value) for value in values)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                fail(f"{check_path} has no {corner} {check} section")

    routing = {}
    for key in ("signal nets", "unrouted nets", "connected"):
        found = re.search(rf"^{key} (\d+)$", text, flags=re.M)
        if not found:
            fail(f"{check_path} has no line '{key}'")
        routing[key] = int(found.group(1))

    start = read_text(layout_dir / "start.txt").strip()
    end = read_text(layout_dir / "end.txt").strip()
    if not (start.isdigit() and end.isdigit()):
        fail(f"{layout_dir} has no run time")
    minutes = (int(end) - int(start)) / 60

    # Summary
    figures = [
        ("cells", f"{cells}"),
        ("area", f"{area:.0f} um2 (die {die_area:.0f} um2)"),
        *[(f"{corner} {check}", f"{slacks[corner, check]:.1f} ps")
          for corner in CORNERS for check in CHECKS],
        ("DRC", f"{drc_errors}"),
        ("unrouted", f"{routing['unrouted nets']} of {routing['signal nets']}"),
        ("run time", f"{minutes:.1f} min"),
    ]
    print(f"layout {name}")
    for label, value in figures:
        print(f"  {label:<10} {value}")

    misses = [f"{corner} {check} slack {slack:.1f} ps"
              for (corner, check), slack in slacks.items() if slack < 0]
    if drc_errors != 0:
        misses.append(f"{drc_errors} DRC violations")
    if routing["unrouted nets"] != 0 or routing["connected"] != 1:
        misses.append("unrouted nets")
    if misses:
        fail(f"{name} misses: {', '.join(misses)}")


if __name__ == "__main__":
    main()
