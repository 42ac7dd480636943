#!/usr/bin/env python3
import argparse
import re
import sys

# Section heads of the statistics, as opposed to cell or module names listed under them
HEADS = {"wires", "wire bits", "public wires", "public wire bits", "ports", "port bits", "cells",
         "submodules", "memories", "memory bits", "processes"}
FLIP_FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO = re.compile(r"^fake")


def parse(text):
    modules = {}
    module = None
    head = None
    for line in text.splitlines():
        title = re.match(r"^=== (.+) ===$", line)
        if title:
            module = None if title.group(1) == "design hierarchy" else title.group(1)
            if module is not None:
                modules[module] = {"cells": 0, "area": None, "flops": 0, "macros": 0, "children": {}}
            head = None
            continue
        if module is None:
            continue
        area = re.match(r"^\s*Chip area for module '(.+)': ([0-9.]+)$", line)
        if area:
            modules[module]["area"] = float(area.group(2))
            continue
        row = re.match(r"^\s*(\S+)\s+(\S+)\s+(\S.*)$", line)
        if not row:
            continue
        count, name = row.group(1), row.group(3).strip()
        if name in HEADS:
            head = name
            continue
        if re.match(r"^[0-9.]+E", count):
            sys.exit(f"rounded count {count} of {name} in {module}")
        if not count.isdigit():
            continue
        if head == "cells":
            if MACRO.match(name):
                modules[module]["macros"] += int(count)
            else:
                modules[module]["cells"] += int(count)
            if FLIP_FLOP.match(name):
                modules[module]["flops"] += int(count)
        elif head == "submodules":
            modules[module]["children"][name] = int(count)
    return modules


def total(modules, name):
    module = modules[name]
    if module["area"] is None:
        sys.exit(f"no chip area for {name}")
    sums = [module["cells"], module["area"], module["flops"], module["macros"]]
    for child, count in module["children"].items():
        if child not in modules:
            sys.exit(f"no statistics for submodule {child} of {name}")
        sums = [mine + count * theirs for mine, theirs in zip(sums, total(modules, child))]
    return sums


# The slang front end names a module after its first instance (tic_msd$tic_top.u_msd).
def label(name):
    return name.lstrip("\\").split("\\")[-1].split("$")[0]


def main():
    parser = argparse.ArgumentParser(description="Area by unit from the flow's synth_stat.txt")
    parser.add_argument("--top", required=True)
    parser.add_argument("stat")
    args = parser.parse_args()

    with open(args.stat) as stat:
        modules = parse(stat.read())
    top = next((name for name in modules if label(name) == args.top), None)
    if top is None:
        sys.exit(f"no statistics for {args.top} in {args.stat}")

    # Units are the modules instantiated by the top, and top-level logic gets a row of its own
    rows = []
    for child, count in modules[top]["children"].items():
        cells, area, flops, macros = total(modules, child)
        rows.append((label(child) + (f" (x{count})" if count > 1 else ""),
                     count * cells, count * area, count * flops, count * macros))
    rows.sort(key=lambda row: -row[2])
    own = modules[top]
    rows.append(("top level" if rows else label(top), own["cells"], own["area"], own["flops"],
                 own["macros"]))
    if len(rows) > 1:
        rows.append(("total", *total(modules, top)))

    print("== Area")
    print("| Unit | Cells | Area (um^2) | Flip-flops | Macros |")
    print("|---|---:|---:|---:|---:|")
    for name, cells, area, flops, macros in rows:
        print(f"| {name} | {cells:,} | {area:,.0f} | {flops:,} | {macros} |")
    print()


if __name__ == "__main__":
    main()
