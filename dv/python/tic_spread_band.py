#!/usr/bin/env python3
import argparse
import math

import numpy as np

# Sweeps a tone across (2j + 1) fs/(2K), forms the window sums of the Qualification section from a
# quantized front end and applies check 6 in its integer form. With --loop it runs the gain loop of
# the specification in floating point, with its exponents and schedule, on tones near the band.

AMPLITUDE = 1800.0
NOISE = AMPLITUDE / math.sqrt(2.0) * 10 ** (-60.0 / 20.0)


def front_end(rng, k, corrected=False):
    """Gains within 2% and offsets within 16 LSB, or what a converged calibration leaves."""
    gain = 1.0 + rng.uniform(-0.02, 0.02, k)
    offset = rng.uniform(-16.0, 16.0, k)
    if corrected:
        gain = 1.0 + rng.uniform(-3e-4, 3e-4, k)
        offset = rng.uniform(-0.1, 0.1, k)
    return gain, offset


def samples(freq, phase, first, count, k, gain, offset, rng):
    """16 x the 12-bit code of `count` frames from frame `first`, shape (count, k)."""
    t = (np.arange(first, first + count)[:, None] * k + np.arange(k)[None, :]).astype(np.float64)
    x = AMPLITUDE * np.cos(2.0 * np.pi * ((freq * t) % 1.0) + phase)
    x = gain * x + offset + NOISE * rng.standard_normal(x.shape)
    return 16 * np.clip(np.floor(x + 0.5), -2048, 2047).astype(np.int64)


def spread_fails(z, w, spread):
    """Check 6 of one window of one group in integer form."""
    size = 1 << w
    s1 = z.sum(axis=0)
    s2 = (z * z).sum(axis=0)
    v = [(size * int(a) - int(b) * int(b)) >> (2 * w) for a, b in zip(s2, s1)]
    sv = sum(v)
    k = len(v)
    return any(abs(k * vc - sv) << 16 > spread * sv for vc in v)


def sinc_root(level):
    """x in (0, 1) with sin(pi x) / (pi x) = level."""
    lo, hi = 1e-9, 1.0
    for _ in range(60):
        mid = 0.5 * (lo + hi)
        if math.sin(math.pi * mid) / (math.pi * mid) > level:
            lo = mid
        else:
            hi = mid
    return 0.5 * (lo + hi)


def band(k, w, spread, windows, points, seed, corrected):
    rng = np.random.default_rng(seed)
    gain, offset = front_end(rng, k, corrected)
    size = 1 << w
    centre = (2 * (k // 8) + 1) / (2.0 * k)
    level = spread / 65536.0
    edge_best = sinc_root(level) / (2.0 * size * k)
    edge_worst = sinc_root(min(level / math.cos(math.pi / k), 0.999)) / (2.0 * size * k)
    span = 2.5 * edge_best
    every = []
    some = []
    for offset_fs in np.linspace(0.0, span, points):
        freq = centre + offset_fs
        fails = 0
        for n in range(windows):
            phase = rng.uniform(0.0, 2.0 * np.pi)
            z = samples(freq, phase, n * size, size, k, gain, offset, rng)
            fails += spread_fails(z, w, spread)
        if fails == windows:
            every.append(offset_fs)
        if fails:
            some.append(offset_fs)
    every_edge = max(every) if every else 0.0
    some_edge = max(some) if some else 0.0
    step = span / (points - 1)
    print(
        f"{'converged' if corrected else 'raw'} K {k:2d} w {w:2d} QUAL_SPREAD {spread:5d} centre {centre:.6f} fs: every window fails "
        f"within {every_edge:.3e} fs, some window within {some_edge:.3e} fs (sweep step {step:.1e}); "
        f"bound {edge_worst:.3e} (worst phase) to {edge_best:.3e} fs, full width "
        f"{2 * edge_best * size * k:.3f} / (K W) fs"
    )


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
        description="Refused band of the variance-spread check around an odd multiple of fs/(2K)"
    )
    parser.add_argument("--k", type=int, nargs="+", default=[4, 8, 16, 32])
    parser.add_argument("--w", type=int, nargs="+", default=[8, 16])
    parser.add_argument("--spread", type=int, nargs="+", default=[16384])
    parser.add_argument("--windows", type=int, default=4)
    parser.add_argument("--points", type=int, default=41)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--raw", action="store_true", help="mismatch of the targets, not corrected")
    parser.add_argument(
        "--loop", type=float, nargs="*", help="turns per window of the power error to run the gain loop on"
    )
    parser.add_argument("--loop-windows", type=int, default=512)
    args = parser.parse_args()
    if args.loop is not None:
        for k in args.k:
            for delta_w in args.loop:
                error = loop_error(k, args.w[0], delta_w, args.loop_windows, args.seed)
                print(
                    f"K {k:2d} w {args.w[0]:2d} beat {delta_w:.3f} turns per window: gain error "
                    f"{error:.2e} after {args.loop_windows} windows"
                )
        return
    for w in args.w:
        for k in args.k:
            for spread in args.spread:
                band(k, w, spread, args.windows, args.points, args.seed, not args.raw)


if __name__ == "__main__":
    main()
