#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

# RUNS
# Each entry must match a passing line of the test list, so a renamed or removed run fails the check.
RUNS = [
    "small param_changes 1",
    "small cal_registers 1",
    "small stage_edges 1",
    "small qual_cases 1",
    "small reset_apb 1",
    "small mode_context 1",
    "small trim_moves 1",
    "small cal_reset 1",
    "small cal_experiment1 1",
    "small cal_capture 1",
    "small cal_irq 1",
    "small acq_sigma2 11",
    "small inflight 2",
    "large reset_apb 1",
    "large cal_capture 2",
    "large lanes_flags 1",
    "large cal_irq 1",
    "large mode_context 1",
    "large cal_registers 1",
]

KINDS = ("line", "branch")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def select_runs(tests):
    listed = {}
    for line in Path(tests).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#") or words[0] == "known":
            continue
        listed.setdefault(" ".join(words[:3]), []).append(line.strip())
    missing = [run for run in RUNS if run not in listed]
    if missing:
        fail("not passing runs of " + tests + ": " + ", ".join(missing))
    shared = [run for run in RUNS if len(listed[run]) > 1]
    if shared:
        fail("more than one passing line of " + tests + " for " + ", ".join(shared))
    return [listed[run][0] for run in RUNS]


def run_tests(build, runs):
    # Each run writes its data into its own output folder, named by scripts/run_tests.sh.
    files = []
    for line in runs:
        name = subprocess.run(["scripts/run_tests.sh", "--name", *line.split()], capture_output=True,
                              text=True, check=True).stdout.strip()
        file = build / "test" / name / "coverage.dat"
        if file.exists():
            file.unlink()
        files.append(file)
    build.mkdir(parents=True, exist_ok=True)
    run_list = build / "coverage.list"
    run_list.write_text("\n".join(runs) + "\n")

    if subprocess.run(["scripts/run_tests.sh", str(run_list)]).returncode != 0:
        fail("a test run failed")
    absent = [str(file) for file in files if not file.is_file() or file.stat().st_size == 0]
    if absent:
        fail("no data from " + ", ".join(absent))
    return files


def merge(build, files):
    merged = build / "merged.dat"
    annotated = build / "annotated"
    commands = [
        ["verilator_coverage", "--write", str(merged)] + [str(file) for file in files],
        ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
    ]
    for command in commands:
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            fail("verilator_coverage failed: " + " ".join(command[:3]))
    return merged


def source_lines(fields):
    lines = []
    for span in fields.get("S", fields["l"]).split(","):
        first, _, last = span.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_points(merged):
    # A line point is counted once per source line it spans, and a branch point once per arm. The two
    # builds and every instance of a module add up on one source position.
    points = defaultdict(int)
    for text in merged.read_text(errors="replace").splitlines():
        if text.startswith("#") or not text.strip():
            continue
        match = POINT.match(text)
        if not match:
            fail("unparsed line in " + str(merged) + ": " + text[:80])
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        count = int(match.group(2))
        kind = fields.get("t")
        if kind == "line" and fields.get("f", "").startswith("rtl/"):
            for line in source_lines(fields):
                points[(kind, fields["f"], line, "", "")] += count
        elif kind == "branch" and fields.get("f", "").startswith("rtl/"):
            key = (kind, fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            points[key] += count
        elif kind in ("user", "covergroup"):
            points[(kind, fields.get("f", ""), int(fields.get("l", 0)), fields.get("h", ""), "")] += count
    return points


def report(points, build, minimum):
    hits = defaultdict(lambda: [0, 0])
    missed = defaultdict(list)
    for (kind, file, line, _, label), count in points.items():
        if kind not in KINDS:
            continue
        hits[(file, kind)][1] += 1
        if count:
            hits[(file, kind)][0] += 1
        else:
            missed[file].append(f"{line}{'' if kind == 'line' else ' ' + label}")
    files = sorted({file for file, _ in hits})
    if not files:
        fail("no RTL line or branch points in the data")

    def figure(hit, total):
        return f"{hit:5d}/{total:<5d} {100.0 * hit / total if total else 100.0:6.1f}%"

    print(f"{'file':24s} {'lines':>19s} {'branches':>19s}")
    total = {kind: [0, 0] for kind in KINDS}
    for file in files:
        row = []
        for kind in KINDS:
            hit, count = hits[(file, kind)]
            total[kind][0] += hit
            total[kind][1] += count
            row.append(figure(hit, count))
        print(f"{Path(file).name:24s} {row[0]} {row[1]}")
    print(f"{'total':24s} {figure(*total['line'])} {figure(*total['branch'])}")

    with open(build / "missed.txt", "w") as out:
        for file in files:
            if missed[file]:
                lines = sorted(set(missed[file]), key=lambda text: (int(text.split()[0]), text))
                out.write(f"{file}: {', '.join(lines)}\n")
    print(f"points not hit: {build / 'missed.txt'}, annotated sources: {build / 'annotated'}")

    # Cover points of the testbench
    status = 0
    cover = sorted(key for key in points if key[0] not in KINDS)
    if not cover:
        print("coverage: no cover points in the data")
        status = 1
    for key in cover:
        print(f"cover {points[key]:10d}  {key[3]}")
        if points[key] == 0:
            status = 1
    if any(points[key] == 0 for key in cover):
        print("coverage: a cover point was never hit")

    for kind in KINDS:
        hit, count = total[kind]
        if 100.0 * hit < minimum * count:
            print(f"coverage: {kind} coverage is below {minimum}%")
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description="Merged line, branch and cover-point coverage")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true", help="use the data of the last run")
    args = parser.parse_args()

    build = Path(os.environ.get("BUILD", "build/coverage"))
    if args.report_only:
        merged = build / "merged.dat"
        if not merged.is_file():
            fail("no merged data in " + str(build))
    else:
        merged = merge(build, run_tests(build, select_runs(args.tests)))
    sys.exit(report(read_points(merged), build, args.minimum))


if __name__ == "__main__":
    main()
