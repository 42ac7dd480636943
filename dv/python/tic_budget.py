#!/usr/bin/env python3
import argparse
import math
import re
import sys
from collections import defaultdict

import numpy as np

from tic_spectrum import CaptureError, analyse

BUDGET = re.compile(
    r"BUDGET (\d+) g (\d+) c (\d+) lane (\d+) offset (-?\d+) gain (-?\d+) d (-?\d+) code (\d+) landed (\d+) "
    r"true_offset (\S+) true_gain (\S+) true_skew (\S+) true_step (\S+)")
INPUT = re.compile(r"BUDGET_INPUT (\d+) g (\d+) K (\d+) freq (\S+) amp (\S+)")
SPECTRUM_HEAD = re.compile(r"spectrum: \S+ group (\d+) K (\d+) points (\d+)")
SPECTRUM_LINE = re.compile(r"^\s+(\d\.\d+) fs\s+(-?\d+\.\d+) dBc\s+(ok|MISS)\s+(.*)$")
TRACE = re.compile(r"TRACE (\d+) g (\d+) state (\d+) passes \d+ left((?: -?\d+)+) codes")
WORST = re.compile(r"converged: worst spur (-?\d+\.\d+) dBc")
TS = 1 << 20
FAMILIES = ("offset", "gain", "sampling")
UNITS = {"offset": "LSB", "gain": "ppm", "sampling": "Ts"}


def read_log(path):
    channels = defaultdict(list)
    inputs = {}
    spectra = defaultdict(list)
    worst = None
    group = None
    traces = defaultdict(list)
    with open(path, encoding="ascii", errors="replace") as handle:
        for line in handle:
            match = TRACE.search(line)
            if match:
                left = [int(word) * 1e-5 for word in match.group(4).split()]
                traces[int(match.group(2))].append((int(match.group(1)), int(match.group(3)), left))
                continue
            match = BUDGET.search(line)
            if match:
                words = match.groups()
                mark, g = int(words[0]), int(words[1])
                channels[(mark, g)].append({
                    "c": int(words[2]), "lane": int(words[3]), "offset": int(words[4]), "gain": int(words[5]),
                    "d": int(words[6]), "code": int(words[7]), "landed": int(words[8]),
                    "true_offset": float(words[9]), "true_gain": float(words[10]),
                    "true_skew": float(words[11]), "true_step": float(words[12])})
                continue
            match = INPUT.search(line)
            if match:
                inputs[(int(match.group(1)), int(match.group(2)))] = (
                    int(match.group(3)), float(match.group(4)), float(match.group(5)))
                continue
            match = SPECTRUM_HEAD.search(line)
            if match:
                group = int(match.group(1))
                continue
            match = SPECTRUM_LINE.match(line)
            if match and group is not None:
                spectra[group].append((float(match.group(1)), float(match.group(2)), match.group(4).strip()))
                continue
            match = WORST.search(line)
            if match:
                worst = float(match.group(1))
    return channels, inputs, spectra, worst, traces


def residuals(rows):
    """Offset (LSB), gain and sampling error (Ts) that each channel leaves, less the group mean."""
    rows = sorted(rows, key=lambda row: row["c"])
    scale = np.array([1.0 + row["gain"] / 262144.0 for row in rows])
    offset = np.array([(16.0 * row["true_offset"] - row["offset"]) / 16.0 for row in rows]) * scale
    gain = np.array([row["true_gain"] for row in rows]) * scale
    # The code that has landed at the converter, which differs from TRIM_CODE between strobe and landing
    sampling = np.array([row["true_skew"] - (row["landed"] - 64) * row["true_step"] - row["d"] / TS for row in rows])
    return rows, {"offset": offset - offset.mean(), "gain": gain - gain.mean(), "sampling": sampling - sampling.mean()}


def tone_samples(points, channels, freq, amplitude, family, values):
    """Ideal tone at the nominal instants with one family's residual applied per channel."""
    n = np.arange(points)
    c = n % channels
    instant = n.astype(float)
    gain = np.ones(points)
    offset = np.zeros(points)
    if "sampling" in family:
        instant = instant + values["sampling"][c]
    if "gain" in family:
        gain = gain + values["gain"][c]
    if "offset" in family:
        offset = values["offset"][c]
    return amplitude * gain * np.cos(2.0 * np.pi * freq * instant + 0.7) + offset


def predicted(points, channels, freq, amplitude, family, values, at_freq):
    samples = tone_samples(points, channels, freq, amplitude, family, values)
    _, _, results = analyse(samples, channels, points, -70.0, freq)
    level = None
    top = max((entry for entry in results if "dbc" in entry), key=lambda entry: entry["dbc"])
    for entry in results:
        if "dbc" in entry and abs(entry["freq"] - at_freq) < 0.5 / points:
            level = entry["dbc"]
    return level, top


def describe(values):
    cells = []
    for family in FAMILIES:
        data = values[family]
        factor = 1e6 if family == "gain" else 1.0
        rms = math.sqrt(float(np.mean((data * factor) ** 2)))
        cells.append(f"{family} rms {rms:.4g} max {float(np.max(np.abs(data * factor))):.4g} {UNITS[family]}")
    return ", ".join(cells)


def overshoot(traces, span):
    """Sampling error relative to the reference (RMS over the other channels) when tracking starts,
    and its peak over the span of frames that follows, from the TRACE lines of +CAL_TRACE."""
    lines = []
    for g in sorted(traces):
        rows = traces[g]
        start = next((row for row in rows if row[1] == 2), None)
        if start is None:
            lines.append(f"   group {g}: never tracking in the traced span")
            continue

        def rms(row):
            left = row[2]
            return math.sqrt(sum(value * value for value in left) / (len(left) - 1))

        after = [row for row in rows if start[0] <= row[0] <= start[0] + span]
        peak = max(after, key=rms)
        lines.append(f"   group {g}: tracking from {start[0]} frames at {rms(start):.5f} Ts, peak {rms(peak):.5f} Ts "
                     f"at {peak[0]} frames, ratio {rms(peak) / rms(start):.2f}")
    return lines


def report(path, points, final_mark):
    channels, inputs, spectra, worst, traces = read_log(path)
    if not channels:
        print(f"{path}: no BUDGET lines (run with +BUDGET)")
        return 1
    marks = sorted({mark for mark, _ in channels})
    groups = sorted({g for _, g in channels})
    final = final_mark if final_mark in marks else max(mark for mark in marks if mark <= final_mark)
    status = 0
    print(f"== {path}")
    if worst is not None:
        print(f"measured worst spur {worst:.2f} dBc")
    if traces:
        print("start of tracking, sampling error relative to the reference:")
        for line in overshoot(traces, 1 << 16):
            print(line)
    for g in groups:
        rows, values = residuals(channels[(final, g)])
        k, freq, amplitude = inputs[(final, g)]
        print(f"-- group {g}, K {k}, input {freq:.6f} fs, amplitude {amplitude:.1f} LSB, at {final} frames")
        print("   c lane code      d (Ts)   offset (LSB)   gain (ppm)   sampling (Ts)")
        for index, row in enumerate(rows):
            print(f"  {row['c']:2d} {row['lane']:4d} {row['landed']:4d} {row['d'] / TS:+.6f} "
                  f"{values['offset'][index]:+13.3f} {values['gain'][index] * 1e6:+12.1f} "
                  f"{values['sampling'][index]:+15.6f}")
        print(f"   {describe(values)}")

        # Residuals at every mark, and how far each mark's pattern is from the final one
        print("   frames   offset rms (LSB)  gain rms (ppm)  sampling rms (Ts)  "
              "change to final: offset, gain, sampling")
        for mark in marks:
            if (mark, g) not in channels:
                continue
            _, now = residuals(channels[(mark, g)])
            cells = []
            changes = []
            for family in FAMILIES:
                factor = 1e6 if family == "gain" else 1.0
                cells.append(f"{math.sqrt(float(np.mean((now[family] * factor) ** 2))):.4g}")
                changes.append(f"{math.sqrt(float(np.mean(((now[family] - values[family]) * factor) ** 2))):.4g}")
            print(f"   {mark:7d}   {cells[0]:>14s}  {cells[1]:>14s}  {cells[2]:>17s}  {', '.join(changes)}")

        if freq <= 0.0:
            continue
        if not spectra.get(g):
            print(f"   no spectrum lines for group {g}, so no prediction")
            status = 1
            continue
        measured = max(spectra[g], key=lambda entry: entry[1])
        print(f"   measured worst of the group {measured[1]:.2f} dBc at {measured[0]:.6f} fs ({measured[2]})")
        try:
            for family in (("offset",), ("gain",), ("sampling",), FAMILIES):
                level, top = predicted(points, k, freq, amplitude, family, values, measured[0])
                name = "all three" if len(family) == 3 else family[0]
                at = "-" if level is None else f"{level:.2f}"
                print(f"   predicted by {name:9s}: {at:>8s} dBc at that bin, its own worst "
                      f"{top['dbc']:.2f} dBc at {top['freq']:.6f} fs ({', '.join(top['labels'])})")
        except CaptureError as error:
            print(f"   prediction failed: {error}")
            status = 1
    return status


def mode_pairs(sampling):
    """RMS over the channels of each spatial mode pair (modes j and K - j) of a sampling error pattern,
    pairs 1 to K/2, the measure that tic_theory.py --modes prints."""
    ways = len(sampling)
    spectrum = np.abs(np.fft.fft(sampling - sampling.mean())) ** 2 / ways**2
    pairs = spectrum[1 : ways // 2 + 1].copy()
    pairs[: (ways - 1) // 2] += spectrum[ways - 1 : ways // 2 : -1]
    return np.sqrt(pairs)


def mode_report(path, shown, finals):
    channels, _, _, _, _ = read_log(path)
    if not channels:
        print(f"{path}: no BUDGET lines (run with +BUDGET)")
        return 1
    print(f"== {path}")
    last = max(mark for mark, _ in channels)
    for g in sorted({g for mark, g in channels if mark == last}):
        _, values = residuals(channels[(last, g)])
        finals.append(values["sampling"])
    print("   frames group  sampling rms (Ts)  pairs " + " ".join(f"{pair:>7d}" for pair in range(1, shown + 1))
          + "     rest  pair 1 peak at channel")
    for mark, g in sorted(channels):
        _, values = residuals(channels[(mark, g)])
        sampling = values["sampling"]
        pairs = mode_pairs(sampling)
        ways = len(sampling)
        rest = math.sqrt(float(np.sum(pairs[shown:] ** 2)))
        phase = np.angle(np.fft.fft(sampling)[1])
        peak = (-phase * ways / (2 * np.pi)) % ways
        print(f"   {mark:6d} {g:5d} {math.sqrt(float(np.mean(sampling**2))):18.5f}        "
              + " ".join(f"{value:7.5f}" for value in pairs[:shown]) + f"  {rest:7.5f}  {peak:5.1f}")
    return 0


def main():
    parser = argparse.ArgumentParser(
        description="Error budget of calibration runs from the BUDGET lines of their logs.")
    parser.add_argument("logs", nargs="+", help="test logs run with +BUDGET")
    parser.add_argument("--points", type=int, default=8192, help="FFT length of the spur measurement")
    parser.add_argument("--frames", type=int, default=1 << 17, help="mark whose residuals give the table")
    parser.add_argument("--modes", type=int, default=0,
                        help="print instead the sampling error of every mark in this many spatial mode pairs")
    args = parser.parse_args()
    status = 0
    finals = []
    for path in args.logs:
        status |= mode_report(path, args.modes, finals) if args.modes else report(path, args.points, args.frames)
    if finals:
        pairs = np.sqrt(np.mean([mode_pairs(sampling) ** 2 for sampling in finals], 0))
        rms = math.sqrt(float(np.mean([np.mean(sampling**2) for sampling in finals])))
        rest = math.sqrt(float(np.sum(pairs[args.modes :] ** 2)))
        print(f"RMS over {len(finals)} groups at their last mark: sampling {rms:.5f} Ts, pairs "
              + " ".join(f"{value:.5f}" for value in pairs[: args.modes]) + f", rest {rest:.5f}")
    return status


if __name__ == "__main__":
    sys.exit(main())
