#!/usr/bin/env python3
import argparse
import glob
import math
import os
import re
import sys
from collections import defaultdict

SUMMARY = re.compile(r"\] SUMMARY (\w+) (.*)$")
SPUR_LIMIT = -70.0
RMSE_TARGET = 0.002


def fields(text):
    """Words of a summary line as key/value pairs, plus the leading build and mode."""
    words = text.split()
    values = {"lanes": words[0], "mode": words[1]}
    for key, value in zip(words[2::2], words[3::2]):
        values[key] = value
    return values


def collect(paths):
    lines = defaultdict(list)
    for path in paths:
        with open(path, encoding="ascii", errors="replace") as handle:
            for line in handle:
                match = SUMMARY.search(line)
                if match:
                    lines[match.group(1)].append((os.path.basename(path), fields(match.group(2))))
    return lines


def main():
    parser = argparse.ArgumentParser(description="Calibration target figures from test logs.")
    parser.add_argument("logs", nargs="*", help="test logs (default: build/test/*.log)")
    args = parser.parse_args()
    paths = args.logs or sorted(glob.glob("build/test/*.log"))
    lines = collect(paths)
    if not lines:
        print("no SUMMARY lines found")
        return 1

    spurs = defaultdict(list)
    for _, values in lines["spurs"]:
        spurs[(values["lanes"], values["mode"])].append(
            (float(values["worst"]), int(values["seed"]), float(values["tone0"])))
    if spurs:
        print("Spurs after the run, worst over groups, limit -70 dBc")
        for (lanes, mode), runs in sorted(spurs.items()):
            misses = [run for run in runs if run[0] > SPUR_LIMIT]
            worst = max(runs)
            print(f"  M = {lanes:2s} {mode:6s}: {len(runs)} seeds, worst {worst[0]:.2f} dBc (seed {worst[1]}), "
                  f"{len(misses)} misses")
            for level, seed, tone in sorted(misses, key=lambda run: run[1]):
                print(f"    MISS seed {seed}: tone {tone:.5f} fs, {level:.2f} dBc")

    rmse = defaultdict(list)
    for _, values in lines["rmse"]:
        rmse[(values["lanes"], values["mode"], int(values["K"]))].append(values)
    if rmse:
        print("Skew RMSE per eq. (15) at 2^17 frames, target 0.002 Ts (block estimate, then residual)")
        for (lanes, mode, ways), runs in sorted(rmse.items(), key=lambda item: item[0][2]):
            cells = []
            for key, held_key in (("at_2^17", "held_from"), ("residual_at_2^17", "residual_held_from")):
                values = [float(run[key]) for run in runs]
                rms = math.sqrt(sum(value * value for value in values) / len(values))
                held = [int(run[held_key]) for run in runs]
                reach = f", held from {max(held)} frames" if min(held) >= 0 else ""
                cells.append(f"{rms:.5f} Ts{reach}")
            print(f"  K = {ways:2d} (M = {lanes}, {mode}), {len(runs)} runs: " + "; ".join(cells))

    for kind in ("switch_back", "corner"):
        for name, values in lines[kind]:
            print(f"  {kind} {name}: " + " ".join(f"{key} {value}" for key, value in values.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
