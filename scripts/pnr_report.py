#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        raise Missing(f"{path} has no {key}")
    return metrics[key]


def slack_by_corner(text, path):
    slack = {}
    for corner in CORNERS:
        for check in CHECKS:
            line = re.search(rf"^{corner} {check} worst (\S+) total (\S+) failing (\d+)$", text, re.M)
            if not line:
                raise Missing(f"{path} has no {check} slack at {corner}")
            slack[corner, check] = (float(line.group(1)), float(line.group(2)), int(line.group(3)))
    return slack


def power_by_corner(text, path):
    power = {}
    for corner in CORNERS:
        table = re.search(rf"^power {corner}\n(.*?)^Total\s+\S+\s+\S+\s+\S+\s+(\S+)", text, re.M | re.S)
        if not table:
            raise Missing(f"{path} has no power at {corner}")
        power[corner] = float(table.group(2)) * 1e3
    return power


def main():
    parser = argparse.ArgumentParser(description="Figures of a finished layout of the stock flow")
    parser.add_argument("work", type=Path, help="WORK_HOME of the flow run")
    parser.add_argument("name", help="design nickname")
    args = parser.parse_args()
    logs = args.work / "logs" / "asap7" / args.name / "base"
    reports = args.work / "reports" / "asap7" / args.name / "base"

    try:
        corners_path = reports / "6_corners.rpt"
        corners = read(corners_path)
        slack = slack_by_corner(corners, corners_path)
        power = power_by_corner(corners, corners_path)
        route_path = logs / "5_2_route.json"
        route = json.loads(read(route_path))
        drc = int(metric(route, route_path, "detailedroute__route__drc_errors"))
        finish_path = logs / "6_report.json"
        finish = json.loads(read(finish_path))
        area = float(metric(finish, finish_path, "finish__design__instance__area"))
        utilization = float(metric(finish, finish_path, "finish__design__instance__utilization"))
    except (Missing, ValueError) as error:
        print(f"pnr report of {args.name} incomplete: {error}")
        return 2

    print(f"== Layout {args.name}")
    print("| Figure | WC | BC |")
    print("|---|---:|---:|")
    for check in CHECKS:
        for label, index in (("worst slack (ps)", 0), ("total negative slack (ps)", 1),
                             ("failing endpoints", 2)):
            values = [slack[corner, check][index] for corner in CORNERS]
            print(f"| {check.capitalize()} {label} | " + " | ".join(f"{value:g}" for value in values) + " |")
    print("| Power (mW) | " + " | ".join(f"{power[corner]:.3g}" for corner in CORNERS) + " |")
    print()
    print(f"Cell area {area:,.0f} um^2, utilization {utilization * 100:.1f}%, router DRC violations {drc}")

    failures = [f"{check} at {corner}" for corner in CORNERS for check in CHECKS
                if slack[corner, check][0] < 0]
    if drc:
        failures.append("router DRC violations")
    if failures:
        print("FAILED: " + ", ".join(failures))
        return 1
    print("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
