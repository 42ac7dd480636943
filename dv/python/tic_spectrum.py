#!/usr/bin/env python3
import argparse
import json
import sys

import numpy as np

# 4-term Blackman-Harris, -92 dB sidelobes, main lobe +-4 bins
WINDOW_TERMS = (0.35875, 0.48829, 0.14128, 0.01168)
LOBE_BINS = 4.5


class CaptureError(Exception):
    pass


def read_capture(path):
    header = {}
    rows = []
    try:
        with open(path, encoding="ascii") as handle:
            for number, line in enumerate(handle, 1):
                text = line.strip()
                if not text:
                    continue
                if text.startswith("#"):
                    words = text[1:].split()
                    if len(words) == 2 and words[1].lstrip("-").isdigit():
                        header[words[0]] = int(words[1])
                    continue
                try:
                    rows.append([int(word) for word in text.split()])
                except ValueError as error:
                    raise CaptureError(f"{path}:{number}: {error}") from error
    except OSError as error:
        raise CaptureError(str(error)) from error
    if not rows:
        raise CaptureError(f"{path}: no samples")
    widths = {len(row) for row in rows}
    if len(widths) != 1:
        raise CaptureError(f"{path}: rows have {sorted(widths)} columns")
    data = np.array(rows, dtype=float)
    if "groups" in header and header["groups"] != data.shape[1]:
        raise CaptureError(f"{path}: header says {header['groups']} groups, rows have {data.shape[1]}")
    if "samples" in header and header["samples"] != data.shape[0]:
        raise CaptureError(f"{path}: header says {header['samples']} samples, found {data.shape[0]}")
    return header, data


def window(points):
    phase = 2.0 * np.pi * np.arange(points) / points
    terms = WINDOW_TERMS
    return terms[0] - terms[1] * np.cos(phase) + terms[2] * np.cos(2 * phase) - terms[3] * np.cos(3 * phase)


def fold(freq):
    """Alias a frequency (fraction of fs) into 0 to 0.5."""
    freq = np.mod(freq, 1.0)
    return min(freq, 1.0 - freq)


def lobe(freq, points):
    """FFT bins of a real tone at freq: the main lobes at +freq and -freq, each bin once."""
    bins = set()
    for centre in (freq * points, -freq * points):
        low = int(np.ceil(centre - LOBE_BINS))
        high = int(np.floor(centre + LOBE_BINS))
        bins.update(k % points for k in range(low, high + 1))
    return np.array(sorted(bins))


def lobes_overlap(freq_a, freq_b, points):
    return bool(np.intersect1d(lobe(freq_a, points), lobe(freq_b, points)).size)


def spur_list(fin, channels):
    """Interleaving spurs as (frequency, labels), with coinciding ones merged."""
    spurs = []
    for k in range(1, channels):
        spurs.append((fold(k / channels), f"offset k={k}"))
    for k in range(1, channels):
        # fin + k fs/K and -fin + (K-k) fs/K alias to the same frequency
        spurs.append((fold(fin + k / channels), f"image k={k}"))
    merged = []
    for freq, label in sorted(spurs):
        if merged and abs(merged[-1][0] - freq) < 1e-12:
            if label not in merged[-1][1]:
                merged[-1][1].append(label)
        else:
            merged.append((freq, [label]))
    return merged


def fit_tone(samples, weights, guess, points):
    """Least-squares tone and DC fit at the frequency (within a bin of guess) that leaves the least
    windowed residual. Returns the frequency and the samples with the tone and DC removed."""
    n = np.arange(points)

    def solve(freq):
        basis = np.stack([np.cos(2 * np.pi * freq * n), np.sin(2 * np.pi * freq * n), np.ones(points)], 1)
        coef = np.linalg.lstsq(basis * weights[:, None], samples * weights, rcond=None)[0]
        residual = samples - basis @ coef
        return float(np.sum((residual * weights) ** 2)), residual

    low, high = guess - 1.0 / points, guess + 1.0 / points
    ratio = (np.sqrt(5.0) - 1.0) / 2.0
    for _ in range(60):
        left = high - ratio * (high - low)
        right = low + ratio * (high - low)
        if solve(left)[0] < solve(right)[0]:
            high = right
        else:
            low = left
    freq = min(max((low + high) / 2.0, 0.0), 0.5)
    return freq, solve(freq)[1]


def analyse(samples, channels, points, limit, fin=None, min_peak_db=30.0):
    weights = window(points)
    x = samples - np.mean(samples)
    power = np.abs(np.fft.fft(x * weights)) ** 2
    half = power[: points // 2 + 1]

    if fin is None:
        search = half.copy()
        search[: int(LOBE_BINS) + 1] = 0.0
        fin = int(np.argmax(search)) / points
    floor = float(np.median(half[1:]))
    peak_bin = int(round(fin * points))
    if floor > 0.0 and 10.0 * np.log10(max(half[peak_bin], 1e-300) / floor) < min_peak_db:
        raise CaptureError(f"no fundamental: peak near {fin:.5f} fs is less than {min_peak_db} dB above the floor")
    carrier = float(np.sum(power[lobe(fin, points)]))
    if carrier <= 0.0:
        raise CaptureError("no fundamental: zero power")

    # Spurs are read with the fundamental removed, because its -92 dB sidelobes would otherwise
    # cover a spur a few bins away (a tone near fs/2 beside the fs/2 offset spur).
    fin, residual = fit_tone(x, weights, fin, points)
    spur_power = np.abs(np.fft.fft(residual * weights)) ** 2

    results = []
    for freq, labels in spur_list(fin, channels):
        entry = {"freq": freq, "labels": labels}
        if lobes_overlap(freq, fin, points):
            entry["status"] = "unresolved"
            entry["reason"] = "inside the fundamental's lobe"
        elif lobes_overlap(freq, 0.0, points):
            entry["status"] = "unresolved"
            entry["reason"] = "inside the DC lobe"
        else:
            level = float(np.sum(spur_power[lobe(freq, points)]))
            entry["dbc"] = 10.0 * np.log10(max(level, 1e-300) / carrier)
            entry["status"] = "ok" if entry["dbc"] <= limit else "MISS"
        results.append(entry)
    return fin, 10.0 * np.log10(carrier), results


def main():
    parser = argparse.ArgumentParser(
        description="Interleaving spurs of one group of a capture file, in dBc, against a limit.")
    parser.add_argument("path", help="capture file written by the testbench")
    parser.add_argument("--limit", type=float, required=True, help="largest allowed spur, dBc")
    parser.add_argument("--group", type=int, default=0, help="input group (column)")
    parser.add_argument("--channels", type=int, help="channels K of the group (default from the file)")
    parser.add_argument("--points", type=int, default=8192, help="FFT length")
    parser.add_argument("--start", type=int,
                        help="first sample of the FFT (default: the last points samples)")
    parser.add_argument("--fin", type=float, help="fundamental, fraction of fs (default: largest peak)")
    parser.add_argument("--json", help="also write the results to this file")
    args = parser.parse_args()

    try:
        header, data = read_capture(args.path)
        channels = args.channels or header.get("channels")
        if not channels or channels < 2:
            raise CaptureError("number of channels unknown (no '# channels' line and no --channels)")
        if not 0 <= args.group < data.shape[1]:
            raise CaptureError(f"group {args.group} not in file ({data.shape[1]} columns)")
        column = data[:, args.group]
        start = len(column) - args.points if args.start is None else args.start
        if start < 0 or start + args.points > len(column):
            raise CaptureError(f"{len(column)} samples cannot give {args.points} points from {start}")
        fin, carrier_db, results = analyse(column[start : start + args.points], channels, args.points,
                                           args.limit, args.fin)
    except CaptureError as error:
        print(f"spectrum: ERROR {error}")
        return 2

    misses = [entry for entry in results if entry["status"] == "MISS"]
    measured = [entry for entry in results if "dbc" in entry]
    print(f"spectrum: {args.path} group {args.group} K {channels} points {args.points} from {start}")
    print(f"spectrum: fundamental {fin:.6f} fs, limit {args.limit:.1f} dBc")
    for entry in results:
        names = ", ".join(entry["labels"])
        if "dbc" in entry:
            print(f"  {entry['freq']:.6f} fs  {entry['dbc']:8.2f} dBc  {entry['status']:4s}  {names}")
        else:
            print(f"  {entry['freq']:.6f} fs  {'-':>8s}      unresolved, {entry['reason']}  {names}")
    for entry in misses:
        print(f"spectrum: MISS {', '.join(entry['labels'])} at {entry['freq']:.6f} fs: "
              f"{entry['dbc']:.2f} dBc above {args.limit:.1f} dBc")
    if measured:
        worst = max(measured, key=lambda entry: entry["dbc"])
        print(f"spectrum: worst {worst['dbc']:.2f} dBc ({', '.join(worst['labels'])}), {len(misses)} misses")
    else:
        print(f"spectrum: no spur could be measured, {len(misses)} misses")

    if args.json:
        with open(args.json, "w", encoding="ascii") as handle:
            json.dump({"path": args.path, "group": args.group, "channels": channels, "points": args.points,
                       "start": start, "fin": fin, "carrier_db": carrier_db, "limit": args.limit,
                       "spurs": results, "misses": len(misses)}, handle, indent=1)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
