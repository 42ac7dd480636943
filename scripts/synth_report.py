#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

ROW = re.compile(r"^\| (.+?) \| ([0-9,]+) \| ([0-9,]+) \| ([0-9,]+) \| ([0-9]+)( RAM)? \|$")
PAIR = re.compile(r"^(\S+)\s+(\S+)\s+(\d+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)  (\S+) -> (\S+)$")
PAIR_HEAD = re.compile(r"^end unit\s+start unit\s+endpoints\s+worst\s+total\s+worst path$")
PAIR_TOTAL = re.compile(r"^failing endpoints (\d+), total (-?[0-9.]+)$")


class Unreadable(Exception):
    pass


def section(text, name, path):
    match = re.search(rf"^== {re.escape(name)}\n(.*?)(?=^== |\Z)", text, re.M | re.S)
    if not match:
        raise Unreadable(f"{path} has no section {name}")
    return match.group(1)


def figure(text, pattern, path, what):
    match = re.search(pattern, text, re.M)
    if not match:
        raise Unreadable(f"{path} has no {what}")
    return float(match.group(1))


def setup(text, path):
    summary = section(text, "Setup summary", path)
    return (figure(summary, r"^worst slack max (-?[0-9.]+)$", path, "worst slack"),
            figure(summary, r"^tns max (-?[0-9.]+)$", path, "total negative slack"))


# The area row of a unit is its total, or its only row when nothing below it is kept apart.
def unit_area(text, path):
    rows = []
    for line in section(text, "Area", path).splitlines():
        if not line.strip() or line.startswith("| Unit |") or line.startswith("|---"):
            continue
        row = ROW.match(line)
        if not row:
            raise Unreadable(f"{path}: unparsed area line: {line}")
        rows.append(row)
    if not rows:
        raise Unreadable(f"{path} has an empty area table")
    row = rows[-1]
    if len(rows) > 1 and row.group(1) != "total":
        raise Unreadable(f"{path} has no total area row")
    return [int(row.group(2).replace(",", "")), float(row.group(3).replace(",", "")),
            int(row.group(4).replace(",", "")), int(row.group(5))]


def pairs(text, path):
    lines = [line for line in section(text, "Failing endpoints by unit", path).splitlines() if line.strip()]
    if not lines or not PAIR_HEAD.match(lines[0]):
        raise Unreadable(f"{path} has no header in its failing endpoints")
    rows = []
    total = None
    for line in lines[1:]:
        row = PAIR.match(line)
        last = PAIR_TOTAL.match(line)
        if row and total is None:
            rows.append(row.groups())
        elif last and total is None:
            total = (int(last.group(1)), float(last.group(2)))
        else:
            raise Unreadable(f"{path}: unparsed line in the failing endpoints: {line}")
    if total is None:
        raise Unreadable(f"{path} has no total of its failing endpoints")
    if total[0] != sum(int(row[2]) for row in rows):
        raise Unreadable(f"{path}: failing endpoints do not add up to {total[0]}")
    return rows, total


def main():
    parser = argparse.ArgumentParser(description="Area by unit and timing of an assembled top")
    parser.add_argument("--timing", type=Path, required=True, help="sta.txt of the assembled top")
    parser.add_argument("--unit", action="append", default=[], required=True,
                        help="unit=report.txt of its own synthesis")
    args = parser.parse_args()

    try:
        units = []
        for item in args.unit:
            name, _, report = item.partition("=")
            path = Path(report)
            if not path.is_file():
                raise Unreadable(f"{path} is missing")
            text = path.read_text()
            units.append((name, unit_area(text, path), setup(text, path)[0]))
        if not args.timing.is_file():
            raise Unreadable(f"{args.timing} is missing")
        text = args.timing.read_text()
        section(text, "Unconstrained endpoints", args.timing)
        worst, tns = setup(text, args.timing)
        rows, (failing, failing_total) = pairs(text, args.timing)
    except Unreadable as error:
        print(f"assembled report incomplete: {error}")
        return 2

    print("== Area by unit")
    print("| Unit | Cells | Area (um^2) | Flip-flops | Macros | Slack alone (ps) |")
    print("|---|---:|---:|---:|---:|---:|")
    sums = [0, 0.0, 0, 0]
    for name, area, slack in sorted(units, key=lambda unit: -unit[1][1]):
        sums = [total + value for total, value in zip(sums, area)]
        print(f"| {name} | {area[0]:,} | {area[1]:,.0f} | {area[2]:,} | {area[3]} | {slack:+.1f} |")
    print(f"| total | {sums[0]:,} | {sums[1]:,.0f} | {sums[2]:,} | {sums[3]} | |")
    print()

    print("== Assembled timing")
    print(f"worst slack {worst:+.1f} ps, total negative slack {tns:.1f} ps, failing endpoints {failing}")
    print()
    print("== Failing endpoints by unit pair")
    print("| Start unit | End unit | Endpoints | Worst (ps) | Total (ps) | Worst path |")
    print("|---|---|---:|---:|---:|---|")
    for end_unit, start_unit, count, pair_worst, pair_total, start, end in rows:
        print(f"| {start_unit} | {end_unit} | {count} | {float(pair_worst):.1f} | {float(pair_total):.1f} "
              f"| {start} -> {end} |")
    print()
    if worst < 0:
        print(f"FAILED: {failing} endpoints, total {failing_total:.1f} ps")
        return 1
    print("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
