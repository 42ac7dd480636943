#!/usr/bin/env python3
import argparse
import os
import sys
import time
from multiprocessing import Pool

# Worker processes share the cores, so BLAS must not start threads of its own.
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.dont_write_bytecode = True
import tic_signals as signals  # noqa: E402
import tic_spread_band as band  # noqa: E402
import tic_theory as theory  # noqa: E402

THEORY_GAIN = 1.8453479584531636  # lag-1 modal loop gain after the ring solve, tic_theory.modal_loop_gains
RESET_WEIGHTS = (1.0, 0.0, 0.0, 0.0, 0.0, 0.0)  # TRACK_WEIGHT reset, w(1,0) w(1,1) w(2,0) w(2,1) w(3,0) w(3,1)
RESET_FILTER = (1.0, 0.0, 0.0)  # TRACK_FILTER reset, f0 f1 f2


# TRACKER ON WINDOW SUMS (float form of Tracking in the interface specification)
def window_sums(z, size):
    """C_L(c), L = 1..3, and W2(c) per window of a contiguous block z (frames, K). The wrap pairs of the
    first frame need the frame before the block, so window 0 of the block is returned without C."""
    frames, k = z.shape
    stream = z.ravel().astype(np.int64)
    count = frames // size
    sums = {}
    for lag in (1, 2, 3):
        u = np.zeros(frames * k, dtype=np.int64)
        u[lag:] = (stream[lag:] - stream[:-lag]) ** 2
        sums[lag] = u.reshape(count, size, k).sum(axis=1).astype(np.float64)
    power = (stream * stream).reshape(count, size, k).sum(axis=1).astype(np.float64)
    return sums, power


def tracker_r(sums, power, weights, taps):
    """Per-window skew estimate v(m) of the tracker (before the gain schedule), shape (windows, K)."""
    k = power.shape[1]
    sp = power.sum(axis=1, keepdims=True)
    deviation = {}
    for lag in (1, 2, 3):
        kappa = sums[lag].sum(axis=1, keepdims=True) / (2.0 * sp)
        deviation[lag] = sums[lag] - kappa * (power + np.roll(power, lag, axis=1))

    # e(m) = sum w(L, j) (D_L(m - j) - D_L(m + L + j))
    error = np.zeros_like(power)
    index = 0
    for lag in (1, 2, 3):
        for shift in (0, 1):
            weight = weights[index]
            index += 1
            if weight:
                error += weight * (np.roll(deviation[lag], shift, axis=1) - np.roll(deviation[lag], -(lag + shift), axis=1))
    y = error * k / sums[1].sum(axis=1, keepdims=True)

    # ring solve by two prefix sums
    y = y - y.mean(axis=1, keepdims=True)
    first = np.cumsum(y, axis=1)
    first = first - first.mean(axis=1, keepdims=True)
    second = np.cumsum(first, axis=1)
    second = second - second.mean(axis=1, keepdims=True)
    r = -np.roll(second, 1, axis=1)
    v = taps[0] * r
    for distance in (1, 2):
        if taps[distance]:
            v = v + taps[distance] * (np.roll(r, distance, axis=1) + np.roll(r, -distance, axis=1))
    return v


def straying(z, size):
    """max_c abs(K V(c) - SV) / SV per window, the statistic of the per-channel form, in float."""
    frames, k = z.shape
    windows = z.reshape(frames // size, size, k).astype(np.float64)
    variance = windows.var(axis=1)
    total = variance.sum(axis=1, keepdims=True)
    return np.abs(k * variance - total).max(axis=1) / total[:, 0]


# ONE FRONT END
def front_end_task(task):
    """Draws of the steady sweep of tic_spread_band, so the check counts match it window for window."""
    k, w, spread, windows, seed, rms, noise, corrected, skew_range, weights, taps = task
    rng, skews, gain, offset = band.steady_front_end(k, seed, corrected)
    skews = skews * (skew_range / band.SKEW)
    size = 1 << w
    old, new, first, clipped, stray, estimates = [], [], [], [], [], []
    for count, z, clips in band.steady_blocks(rng, k, w, windows, skews, gain, offset, rms, noise):
        fails, channel_fails, _, _ = band.spread_checks(z.reshape(count, size, k), w, spread)
        new.append(fails)
        old.append(channel_fails)
        mark = np.zeros(count, dtype=bool)
        mark[0] = True
        first.append(mark)
        clipped.append(clips.reshape(count, size, k).any(axis=(1, 2)))
        stray.append(straying(z, size))
        sums, power = window_sums(z, size)
        estimates.append(tracker_r(sums, power, weights, taps))
    return {
        "seed": seed,
        "skews": skews,
        "gain": gain,
        "old": np.concatenate(old),
        "new": np.concatenate(new),
        "first": np.concatenate(first),
        "clipped": np.concatenate(clipped),
        "stray": np.concatenate(stray),
        "r": np.concatenate(estimates),
    }


# MODE PAIRS
def pair_powers(x):
    """Mean square per channel of each mode pair of x (..., K), pairs 1 to K/2, relative to the mean."""
    k = x.shape[-1]
    spectrum = np.abs(np.fft.fft(x, axis=-1)) ** 2 / k**2
    pairs = np.empty(x.shape[:-1] + (k // 2,))
    for pair in range(1, k // 2):
        pairs[..., pair - 1] = spectrum[..., pair] + spectrum[..., k - pair]
    pairs[..., k // 2 - 1] = spectrum[..., k // 2]
    return pairs


def grouped(pairs, k):
    """Columns: pair 1, 2, 3, 4, 5 to K/2, all."""
    return np.stack(
        [pairs[..., 0], pairs[..., 1], pairs[..., 2], pairs[..., 3], pairs[..., 4:].sum(-1), pairs.sum(-1)], -1
    )


def theory_powers(k, w):
    """Per-window noise of the reset tracker per mode pair from the Gaussian theory (no quantization,
    gains and offsets removed), Ts^2 per channel, grouped as LABELS."""
    variant = theory.Variant("lag 1", [(1, 0)], [1.0], True)
    _, _, spectra, skew, _ = theory.analyse_variant(variant, k, theory.gaussian_model())
    variances = theory.mode_variances(variant.weights, spectra, skew) * theory.FRAMES / (1 << w)
    pairs = np.array([(variances[j - 1] + variances[k - j - 1]) / k for j in range(1, k // 2)] + [variances[k // 2 - 1] / k])
    return grouped(pairs, k)


LABELS = ("pair 1", "pair 2", "pair 3", "pair 4", "5 to K/2", "all")


# ANALYSIS
def analyse(results, k, w, chunk, boot, rng_seed):
    skews = np.stack([item["skews"] for item in results])
    old = np.stack([item["old"] for item in results])
    new = np.stack([item["new"] for item in results])
    first = np.stack([item["first"] for item in results])
    clipped = np.stack([item["clipped"] for item in results])
    stray = np.stack([item["stray"] for item in results])
    r = np.stack([item["r"] for item in results])
    fronts, windows = old.shape
    used = ~first & ~clipped

    print(f"  front ends {fronts}, windows per front end {windows}, all windows {old.size}")
    print(f"  per-channel form refuses {old.sum()} ({old.mean():.4f}), check 6 refuses {new.sum()} ({new.mean():.2e})")
    print(f"  windows left out of the tracker figures: {first.sum()} first of a block (no wrap frame), "
          f"{(clipped & ~first).sum()} more with a clipped sample; {used.sum()} used, of which per-channel form "
          f"refuses {(old & used).sum()} ({(old & used).sum() / used.sum():.4f})")

    # gain of the estimate against the true pattern
    centred = skews - skews.mean(axis=1, keepdims=True)
    mean_all = np.stack([r[f][used[f]].mean(axis=0) for f in range(fronts)])
    gain = (mean_all * centred).sum() / (centred * centred).sum()
    fit = mean_all - gain * centred
    print(f"  gain of the mean estimate on the true skew pattern {gain:.4f} (theory {THEORY_GAIN:.4f}); RMS of the "
          f"mean estimate {np.sqrt((mean_all**2).mean()) / gain:.5f} Ts, of its misfit {np.sqrt((fit**2).mean()) / gain:.2e} Ts")

    # the same gain from the passed and from the refused windows alone
    for label, take in (("passed", ~old), ("refused", old)):
        mean = np.stack([r[f][used[f] & take[f]].mean(axis=0) for f in range(fronts)])
        print(f"  gain from the {label} windows alone {(mean * centred).sum() / (centred * centred).sum():.4f}")

    # noise about each front end's own mean over all used windows, in Ts
    noise = (r - mean_all[:, None, :]) / gain
    powers = grouped(pair_powers(noise), k)  # (fronts, windows, 6)
    passed = used & ~old
    refused = used & old
    sum_pass = (powers * passed[..., None]).sum(axis=1)  # per front end
    sum_refused = (powers * refused[..., None]).sum(axis=1)
    n_pass = passed.sum(axis=1)
    n_refused = refused.sum(axis=1)

    # windows passed with both neighbours passing too (what the late tracker takes)
    neighbours = np.zeros_like(passed)
    neighbours[:, 1:-1] = passed[:, 1:-1] & passed[:, :-2] & passed[:, 2:] & used[:, :-2] & used[:, 2:]
    sum_triple = (powers * neighbours[..., None]).sum(axis=1)
    n_triple = neighbours.sum(axis=1)

    def statistics(index):
        sp, sr, st = sum_pass[index].sum(0), sum_refused[index].sum(0), sum_triple[index].sum(0)
        np_, nr, nt = n_pass[index].sum(), n_refused[index].sum(), n_triple[index].sum()
        var_pass, var_refused, var_triple = sp / np_, sr / nr, st / nt
        total = np_ + nr
        p = nr / total
        var_all = (sp + sr) / total
        # variance of a plain average of N windows, relative: all windows var_all / N, passed only
        # var_pass / ((1 - p) N) for independent windows
        ratio_b = var_pass / ((1.0 - p) * var_all)
        ratio_c = var_triple / ((nt / total) * var_all)
        return np.stack([var_pass, var_refused, var_refused / var_pass, ratio_b, ratio_c]), p, nt / total

    table, p, q = statistics(np.arange(fronts))
    rng = np.random.default_rng(rng_seed)
    draws = np.stack([statistics(rng.integers(0, fronts, fronts))[0] for _ in range(boot)])
    low, high = np.quantile(draws, [0.025, 0.975], axis=0)

    print(f"  share refused p = {p:.4f}; share taken by the three-window rule {q:.4f}")
    print("  per-window noise of r (Ts^2, mean square per channel about the front end's mean, relative to the")
    print(f"  group mean), with 95% bootstrap intervals over front ends ({boot} draws)")
    expected = theory_powers(k, w)
    print(f"    {'modes':9s} {'theory':>10s} {'passed':>10s} {'refused':>10s} {'refused/passed':>22s} {'(b)/(a)':>22s} {'(c)/(a)':>22s}")
    for column, label in enumerate(LABELS):
        cells = [f"{expected[column]:10.3e}", f"{table[0, column]:10.3e}", f"{table[1, column]:10.3e}"]
        for row in (2, 3, 4):
            cells.append(f"{table[row, column]:7.3f} [{low[row, column]:.3f}, {high[row, column]:.3f}]")
        print(f"    {label:9s} " + " ".join(cells))

    # empirical check of (b)/(a) on consecutive chunks of windows, error against the front end's mean
    chunks = windows // chunk
    errors_all, errors_pass = [], []
    for f in range(fronts):
        for index in range(chunks):
            part = slice(index * chunk, (index + 1) * chunk)
            take_all = used[f, part]
            take_pass = passed[f, part]
            if take_pass.sum() == 0:
                continue
            errors_all.append(noise[f, part][take_all].mean(axis=0))
            errors_pass.append(noise[f, part][take_pass].mean(axis=0))
    errors_all = grouped(pair_powers(np.stack(errors_all)), k).mean(axis=0)
    errors_pass = grouped(pair_powers(np.stack(errors_pass)), k).mean(axis=0)
    print(f"  chunks of {chunk} consecutive windows, mean square error of the chunk average (Ts^2):")
    print("    " + ", ".join(f"{label} all {a:.3e} passed {b:.3e} ratio {b / a:.3f}"
                             for label, a, b in zip(LABELS, errors_all, errors_pass)))

    # bias: mean over refused windows less mean over passed windows, per front end
    mean_pass = np.stack([noise[f][passed[f]].mean(axis=0) for f in range(fronts)])
    mean_refused = np.stack([noise[f][refused[f]].mean(axis=0) for f in range(fronts)])
    delta = mean_refused - mean_pass
    own = grouped(pair_powers(delta), k)
    seen = own.mean(axis=0)

    # expected from noise alone, from each front end's own per-window variances
    var_pass_f = sum_pass / np.maximum(n_pass, 1)[:, None]
    var_refused_f = sum_refused / np.maximum(n_refused, 1)[:, None]
    own_expected = var_pass_f / np.maximum(n_pass, 1)[:, None] + var_refused_f / np.maximum(n_refused, 1)[:, None]
    expected = own_expected.mean(axis=0)

    # pattern common to all front ends, against the spread of delta over front ends
    common = grouped(pair_powers(delta.mean(axis=0)), k)
    common_expected = seen / fronts

    # shift of the long-run mean when the refused windows are left out, and its bias part
    # p_f^2 (|delta_f|^2 - noise)
    # noise has zero mean over the used windows of each front end, so mean_pass is the shift itself
    shift = grouped(pair_powers(mean_pass), k).mean(axis=0)
    share = (n_refused / (n_refused + n_pass))[:, None]
    excess = (share**2 * (own - own_expected)).mean(axis=0)

    print("  bias of the refused windows, Ts^2: mean square per channel of delta = (mean refused - mean passed)")
    print("  per front end against its noise expectation; mean square of the mean of delta over front ends against")
    print("  its spread; shift of the long-run mean from leaving the refused windows out, and its bias part")
    for column, label in enumerate(LABELS):
        print(f"    {label:9s} per front end {seen[column]:.3e} (noise {expected[column]:.3e}, ratio "
              f"{seen[column] / expected[column]:.3f}); common {common[column]:.3e} (spread {common_expected[column]:.3e}); "
              f"shift {shift[column]:.3e}, bias part {excess[column]:+.2e} (RMS {np.sqrt(max(excess[column], 0.0)):.1e} Ts)")

    # noise against the straying statistic
    edges = [0.0, 0.10, 0.15, 0.20, 0.25, 0.30, 0.35, np.inf]
    print("  per-window noise against max_c abs(K V(c) - SV) / SV (the per-channel statistic), Ts^2:")
    for lo, hi in zip(edges[:-1], edges[1:]):
        take = used & (stray >= lo) & (stray < hi)
        if take.sum() == 0:
            continue
        mean = powers[take].mean(axis=0)
        print(f"    {lo:.2f} to {hi:.2f}: {take.sum():7d} windows, pair 1 {mean[0]:.3e}, all {mean[5]:.3e}")

    # independence of consecutive windows
    pair1 = np.fft.fft(noise, axis=-1)[..., 1]
    both = used[:, 1:] & used[:, :-1]
    corr = np.real((pair1[:, 1:] * np.conj(pair1[:, :-1]))[both]).mean() / (np.abs(pair1[:, 1:][both]) ** 2).mean()
    rate = old[:, 1:][both & old[:, :-1]].mean()
    print(f"  consecutive windows: correlation of pair 1 noise {corr:+.4f}; P(refused | previous refused) {rate:.4f} "
          f"against P(refused) {p:.4f}")
    return table


def main():
    parser = argparse.ArgumentParser(description="Tracker noise in windows that the per-channel spread form refuses")
    parser.add_argument("--k", type=int, nargs="+", default=[32, 16])
    parser.add_argument("--w", type=int, default=8)
    parser.add_argument("--spread", type=int, default=16384)
    parser.add_argument("--windows", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=400)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--converged", action="store_true", help="residual gains and offsets of a converged calibration")
    parser.add_argument("--skew", type=float, default=band.SKEW, help="skews uniform within this, Ts")
    parser.add_argument("--rms", type=float, default=signals.GAUSSIAN_RMS)
    parser.add_argument("--weights", type=float, nargs=6, default=RESET_WEIGHTS)
    parser.add_argument("--filter", type=float, nargs=3, default=RESET_FILTER)
    parser.add_argument("--chunk", type=int, default=50)
    parser.add_argument("--boot", type=int, default=400)
    args = parser.parse_args()

    noise = signals.noise_rms_for_snr(args.rms)
    seeds = list(range(args.seed, args.seed + args.seeds))
    with Pool(args.jobs) as pool:
        for k in args.k:
            start = time.time()
            tasks = [
                (k, args.w, args.spread, args.windows, seed, args.rms, noise, args.converged, args.skew,
                 tuple(args.weights), tuple(args.filter))
                for seed in seeds
            ]
            results = pool.map(front_end_task, tasks, chunksize=1)
            title = (f"W {1 << args.w}, {'converged' if args.converged else 'raw'} gains and offsets, skews within "
                     f"{args.skew} Ts, seeds {seeds[0]} to {seeds[-1]}, weights {args.weights}, filter {args.filter}")
            print(f"K {k}, {title}")
            print(f"  generated in {time.time() - start:.0f} s")
            analyse(results, k, args.w, args.chunk, args.boot, 7)
            print(f"  {time.time() - start:.0f} s")
            print(flush=True)


if __name__ == "__main__":
    main()
