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
SHORT_FRAMES = 1 << 17
LONG_FRAMES = 1 << 20

# Figures of release 1.0 that no later change may make worse: the residual at 2^17 frames over seeds
# 1 to 6 (and 7 to 30 at K = 32), and the frame from which the 2^20-frame run of seed 1 holds the
# target, per interleave factor (largest over the groups).
RELEASE_RESIDUAL = {4: 0.0045, 8: 0.0044, 16: 0.0055, 32: 0.0102}
RELEASE_RESIDUAL_LATE_SEEDS = {32: 0.0083}
RELEASE_HELD_FROM = {4: 573440, 8: 475136, 16: 688128, 32: 704512}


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

    status = 0
    if rmse:
        status = release_check(lines["rmse"])

    for kind in ("switch_back", "corner"):
        for name, values in lines[kind]:
            print(f"  {kind} {name}: " + " ".join(f"{key} {value}" for key, value in values.items()))
    return status


def release_check(runs):
    """Residual per K against release 1.0, each compared at the precision it was stated with."""
    short = defaultdict(list)
    late = defaultdict(list)
    held = defaultdict(list)
    for _, values in runs:
        ways, seed, frames = int(values["K"]), int(values["seed"]), int(values["frames"])
        residual = float(values["residual_at_2^17"])
        if frames == SHORT_FRAMES and 1 <= seed <= 6:
            short[ways].append(residual)
        elif frames == SHORT_FRAMES and 7 <= seed <= 30:
            late[ways].append(residual)
        elif frames == LONG_FRAMES and seed == 1:
            held[ways].append(int(values["residual_held_from"]))

    def rms(values):
        return math.sqrt(sum(value * value for value in values) / len(values))

    print("Residual against release 1.0 (seeds 1 to 6 and 7 to 30 at 2^17 frames, seed 1 over 2^20)")
    worse = 0
    rows = [(f"K = {k:2d} seeds 1 to 6", short.get(k), limit, True) for k, limit in RELEASE_RESIDUAL.items()]
    rows += [(f"K = {k:2d} seeds 7 to 30", late.get(k), limit, True)
             for k, limit in RELEASE_RESIDUAL_LATE_SEEDS.items()]
    rows += [(f"K = {k:2d} held from", held.get(k), limit, False) for k, limit in RELEASE_HELD_FROM.items()]
    for label, values, limit, is_rmse in rows:
        if not values:
            worse += 1
            print(f"  {label}: no runs, so the figure cannot be compared")
            continue
        if is_rmse:
            figure = round(rms(values), 4)
            text = f"{figure:.4f} Ts against {limit:.4f} Ts ({len(values)} groups)"
        else:
            figure = -1 if min(values) < 0 else max(values)
            text = f"{figure} frames against {limit}" if figure >= 0 else "not within the run"
        if figure > limit or figure < 0:
            worse += 1
            text += ", WORSE"
        print(f"  {label}: {text}")
    return 1 if worse else 0


if __name__ == "__main__":
    sys.exit(main())
