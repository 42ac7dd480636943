#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

RESULT = re.compile(r"^(PASS|FAIL|KNOWN-ISSUE-PASSES|KNOWN-ISSUE-FAILS) (.*?)(?: \((.*)\))? in (\d+) s(?: (\S+))?$")
SUMMARY = re.compile(r"\] (SUMMARY .*)$")


def main():
    parser = argparse.ArgumentParser(description="Summary lines and misses of a regression")
    parser.add_argument("results", help="results file of scripts/run_tests.sh")
    parser.add_argument("--build", default="build", help="BUILD folder of the runs")
    args = parser.parse_args()

    results = Path(args.results)
    if not results.is_file():
        print(f"regress: no results file {results}")
        return 1
    runs = []
    for text in results.read_text().splitlines():
        match = RESULT.match(text)
        if not match:
            print(f"regress: unparsed result line: {text}")
            return 1
        runs.append(match.groups())
    if not runs:
        print(f"regress: no runs in {results}")
        return 1

    # SUMMARY LINES
    logs = []
    print("Summary lines of every run")
    for verdict, run, reason, seconds, log in runs:
        name = subprocess.run(["scripts/run_tests.sh", "--name", *run.split()], capture_output=True,
                              text=True, check=True).stdout.strip()
        path = Path(args.build) / "test" / f"{name}.log"
        lines = []
        if path.is_file():
            logs.append(str(path))
            lines = [m.group(1) for m in map(SUMMARY.search, path.read_text(errors="replace").splitlines()) if m]
        for line in lines:
            print(f"  {run:44s} {line}")
        if not lines:
            print(f"  {run:44s} no SUMMARY line")

    # AGGREGATE
    print()
    figures = subprocess.run([sys.executable, "dv/python/tic_cal_summary.py", *logs]).returncode

    # FAILED AND KNOWN RUNS
    misses = [run for run in runs if run[0] != "PASS"]
    print()
    print(f"{len(runs)} runs, {len(misses)} failed or known")
    if misses:
        print(f"{'result':20s} {'run':44s} {'reason':30s} log")
        for verdict, run, reason, seconds, log in misses:
            print(f"{verdict:20s} {run:44s} {reason or '-':30s} {log or '-'}")
    if figures:
        print("regress: a calibration figure is worse than release 1.0 or could not be formed")
    return 1 if figures else 0


if __name__ == "__main__":
    sys.exit(main())
