#!/usr/bin/env python3
import argparse
import math
import os
import sys
from multiprocessing import Pool

# Worker processes share the cores, so BLAS must not start threads of its own.
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.dont_write_bytecode = True  # keep dv/ free of build products
import tic_signals as signals  # noqa: E402

AMPLITUDE = 1800.0
NOISE = AMPLITUDE / math.sqrt(2.0) * 10 ** (-60.0 / 20.0)
SKEW = 0.06


# FRONT END
def front_end(rng, k, corrected=False):
    """Gains within 2% and offsets within 16 LSB, or what a converged calibration leaves."""
    gain = 1.0 + rng.uniform(-0.02, 0.02, k)
    offset = rng.uniform(-16.0, 16.0, k)
    if corrected:
        gain = 1.0 + rng.uniform(-3e-4, 3e-4, k)
        offset = rng.uniform(-0.1, 0.1, k)
    return gain, offset


def quantize(x):
    """16 x the 12-bit code."""
    return 16 * np.clip(np.floor(x + 0.5), -2048, 2047).astype(np.int64)


def samples(freq, phase, first, count, k, gain, offset, rng):
    """Tone of `count` frames from frame `first`, shape (count, k)."""
    t = (np.arange(first, first + count)[:, None] * k + np.arange(k)[None, :]).astype(np.float64)
    x = AMPLITUDE * np.cos(2.0 * np.pi * ((freq * t) % 1.0) + phase)
    return quantize(gain * x + offset + NOISE * rng.standard_normal(x.shape))


def tone_windows(freq, phases, w, k, gain, offset, rng):
    """One window of 2^w frames per phase, window n from frame n 2^w, shape (windows, 2^w, k)."""
    size = 1 << w
    frame = np.arange(len(phases))[:, None] * size + np.arange(size)[None, :]
    t = (frame[:, :, None] * k + np.arange(k)).astype(np.float64)
    x = AMPLITUDE * np.cos(2.0 * np.pi * ((freq * t) % 1.0) + phases[:, None, None])
    return quantize(gain * x + offset + NOISE * rng.standard_normal(x.shape))


# CHECK 6
def spread_checks(z, w, spread):
    """Check 6 of the specification and the per-channel form before it, per window of z
    (windows, 2^w, K). Returns both fail flags, SD 2^33 and (QUAL_SPREAD K G')^2."""
    k = z.shape[2]
    kappa = k.bit_length() - 1
    size = 1 << w

    # window sums
    s1 = z.sum(axis=1).astype(object)
    s2 = (z * z).sum(axis=1).astype(object)
    sp = s2.sum(axis=1)
    v = (size * s2 - s1 * s1) >> (2 * w)
    total = s1.sum(axis=1)
    g = (k * size * sp - total * total) >> (2 * w + 2 * kappa)
    sv = v.sum(axis=1)

    # spread of all channels
    t = np.array([max(0, x.bit_length() - w - 16) for x in sp], dtype=object)
    v_short = v >> t[:, None]
    sv_short = v_short.sum(axis=1)
    sd = k * (v_short * v_short).sum(axis=1) - sv_short * sv_short
    left = sd << 33
    right = (spread * k * (g >> t)) ** 2
    fails = (left > right).astype(bool)

    # each channel alone
    channel_fails = ((abs(k * v - sv[:, None]) << 16) > spread * sv[:, None]).any(axis=1).astype(bool)
    return fails, channel_fails, left.astype(np.float64), right.astype(np.float64)


# TONE SWEEP
def pattern(u, size):
    """rho of a tone u fs/(K W) from an odd multiple of fs/(2K)."""
    x = 2.0 * np.pi * u / size
    return abs(math.sin(size * x) / (size * math.sin(x))) if u else 1.0


def pattern_edge(level, size):
    """u in (0, 1/2) where rho falls to `level`."""
    lo, hi = 0.0, 0.5
    for _ in range(60):
        mid = 0.5 * (lo + hi)
        if pattern(mid, size) > level:
            lo = mid
        else:
            hi = mid
    return 0.5 * (lo + hi)


def sweep_seed(task):
    k, w, spread, windows, offsets, seed, corrected = task
    rng = np.random.default_rng(seed)
    gain, offset = front_end(rng, k, corrected)
    size = 1 << w
    centre = (2 * (k // 8) + 1) / (2.0 * k)
    fails = np.zeros(len(offsets), dtype=np.int64)
    for i, u in enumerate(offsets):
        phases = rng.uniform(0.0, 2.0 * np.pi, windows)
        z = tone_windows(centre + u / (k * size), phases, w, k, gain, offset, rng)
        fails[i] = spread_checks(z, w, spread)[0].sum()
    return fails


def band(pool, k, w, spread, windows, points, reach, seeds, corrected):
    size = 1 << w
    centre = (2 * (k // 8) + 1) / (2.0 * k)
    offsets = np.linspace(0.0, reach, points)
    tasks = [(k, w, spread, windows, offsets, seed, corrected) for seed in seeds]
    fails = sum(pool.map(sweep_seed, tasks))
    fraction = fails / (windows * len(seeds))

    # every window fails from the centre out to `every`
    passing = np.flatnonzero(fraction < 1.0)
    every = offsets[-1] if not len(passing) else offsets[max(passing[0] - 1, 0)]
    some = offsets[np.flatnonzero(fraction > 0.0)].max() if fails.any() else 0.0
    lobes = np.flatnonzero(offsets > 0.5)
    side = ""
    if len(lobes):
        worst = lobes[np.argmax(fraction[lobes])]
        side = (
            f"; beyond the first null the largest fraction failing is {fraction[worst]:.4f} "
            f"at {offsets[worst]:.4f} fs/(KW)"
        )

    edge = pattern_edge(spread / 65536.0, size)
    unit = 1.0 / (k * size)
    print(
        f"{'converged' if corrected else 'raw'} K {k:2d} w {w:2d} QUAL_SPREAD {spread:5d} centre {centre:.6f} fs, "
        f"{windows * len(seeds)} windows per tone (seeds {seeds[0]} to {seeds[-1]}), step "
        f"{offsets[1]:.4f} fs/(KW): every window fails within {every:.4f} fs/(KW) ({every * unit:.2e} fs), "
        f"some window within {some:.4f} fs/(KW); rho = {spread / 65536.0:.3f} at {edge:.4f} fs/(KW) "
        f"({edge * unit:.2e} fs){side}"
    )


# STEADY INPUT
def steady_front_end(k, seed, corrected):
    """Random generator, skews, gains and offsets of one front end of the steady sweep."""
    rng = np.random.default_rng(seed)
    skews = rng.uniform(-SKEW, SKEW, k)
    gain, offset = front_end(rng, k, corrected)
    return rng, skews, gain, offset


def steady_blocks(rng, k, w, windows, skews, gain, offset, rms, noise):
    """Output codes x 16 and clip flags of a front end, in blocks of whole windows (count, z, clips)."""
    size = 1 << w
    block = max(1, (1 << 22) // (size * k))
    for first in range(0, windows, block):
        count = min(block, windows - first)
        values = signals.gaussian_frames(k, count * size, skews, rng, rms)
        codes, clips = signals.converter(values, gain - 1.0, offset, noise, rng)
        yield count, 16 * codes, clips


def steady_seed(task):
    k, w, spread, windows, seed, rms, noise, corrected = task
    rng, skews, gain, offset = steady_front_end(k, seed, corrected)
    counts = np.zeros(2, dtype=np.int64)
    left = []
    right = []
    for count, z, _ in steady_blocks(rng, k, w, windows, skews, gain, offset, rms, noise):
        fails, channel_fails, sd, bound = spread_checks(z.reshape(count, 1 << w, k), w, spread)
        counts += [fails.sum(), channel_fails.sum()]
        left.append(sd)
        right.append(bound)
    return counts, np.concatenate(left), np.concatenate(right)


def steady(pool, k, w, spread, windows, seeds, rms, noise, corrected):
    tasks = [(k, w, spread, windows, seed, rms, noise, corrected) for seed in seeds]
    results = pool.map(steady_seed, tasks)
    counts = sum(result[0] for result in results)
    sd = np.concatenate([result[1] for result in results])
    bound = np.concatenate([result[2] for result in results])
    total = len(sd)
    print(
        f"steady {'converged' if corrected else 'raw'} K {k:2d} w {w:2d} QUAL_SPREAD {spread:5d} "
        f"{rms:.0f} LSB rms, noise {noise:.3f} LSB, {total} windows (seeds {seeds[0]} to {seeds[-1]}): "
        f"check 6 fails {counts[0]} ({counts[0] / total:.2e}), per-channel form fails {counts[1]} "
        f"({counts[1] / total:.2e}); mean bound / mean SD {bound.mean() / sd.mean():.2f}, "
        f"largest SD / bound {(sd / bound).max():.3f}"
    )


# GAIN LOOP
def loop_error(k, w, delta_w, windows, seed, gain_shift=1, ramp=9):
    """Gain error left by the gain loop after `windows` windows of a tone whose per-window power
    error turns delta_w = 2 delta W times per window."""
    rng = np.random.default_rng(seed)
    gain, offset = front_end(rng, k)
    size = 1 << w
    centre = (2 * (k // 8) + 1) / (2.0 * k)
    freq = centre + delta_w / (2.0 * size * k)
    kappa = int(math.log2(k))
    g = np.zeros(k)  # gain deviation in 2^-18 units, with its fraction
    phase = rng.uniform(0.0, 2.0 * np.pi)
    for n in range(windows):
        z = samples(freq, phase, n * size, size, k, gain, offset, rng).astype(np.float64)
        z = z - z.mean(axis=0)
        power = (z * z).mean(axis=0) * (1.0 + g / 2.0**18) ** 2 * 2.0**16
        mean_power = power.sum() / k
        lam = int(math.floor(math.log2(mean_power)))
        level = (n + 1).bit_length() - 1
        h = lam + gain_shift + min(level, ramp) - 33
        dg = -(power - mean_power) / 2.0**h - g.sum() * 2.0 ** (12 - kappa)
        g = np.clip(g + dg / 2.0**16, -32768, 32767)
    total = gain * (1.0 + g / 2.0**18)
    error = total / total.mean() - 1.0
    return np.abs(error).max()


def main():
    parser = argparse.ArgumentParser(
        description="Variance-spread check (check 6) on tones near an odd multiple of fs/(2K) and on "
        "steady band-limited Gaussian input"
    )
    parser.add_argument("--k", type=int, nargs="+", default=[4, 8, 16, 32])
    parser.add_argument("--w", type=int, nargs="+", help="log2 W (8 16, or 8 9 with --steady)")
    parser.add_argument("--spread", type=int, nargs="+", default=[16384])
    parser.add_argument("--windows", type=int, help="per seed and tone (4), or per seed with --steady (1000)")
    parser.add_argument("--points", type=int, default=41)
    parser.add_argument("--reach", type=float, default=1.0, help="sweep span in fs/(K W)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=4, help="front ends drawn, from --seed on")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--raw", action="store_true", help="mismatch of the targets, not corrected")
    parser.add_argument("--steady", action="store_true", help="band-limited Gaussian input instead of tones")
    parser.add_argument("--rms", type=float, default=signals.GAUSSIAN_RMS, help="Gaussian input, LSB")
    parser.add_argument("--noise", type=float, help="white converter noise, LSB (60 dB SNR)")
    parser.add_argument(
        "--loop", type=float, nargs="*", help="turns per window of the power error to run the gain loop on"
    )
    parser.add_argument("--loop-windows", type=int, default=512)
    args = parser.parse_args()

    if args.w is None:
        args.w = [8, 9] if args.steady else [8, 16]

    if args.loop is not None:
        for k in args.k:
            for delta_w in args.loop:
                error = loop_error(k, args.w[0], delta_w, args.loop_windows, args.seed)
                print(
                    f"K {k:2d} w {args.w[0]:2d} beat {delta_w:.3f} turns per window: gain error "
                    f"{error:.2e} after {args.loop_windows} windows"
                )
        return

    seeds = list(range(args.seed, args.seed + args.seeds))
    corrected = not args.raw
    with Pool(args.jobs) as pool:
        for w in args.w:
            for k in args.k:
                for spread in args.spread:
                    if args.steady:
                        noise = signals.noise_rms_for_snr(args.rms) if args.noise is None else args.noise
                        windows = args.windows or 1000
                        steady(pool, k, w, spread, windows, seeds, args.rms, noise, corrected)
                    else:
                        windows = args.windows or 4
                        band(pool, k, w, spread, windows, args.points, args.reach, seeds, corrected)


if __name__ == "__main__":
    main()
