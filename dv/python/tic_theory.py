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

sys.dont_write_bytecode = True  # keep dv/ free of build products
import tic_signals as signals  # noqa: E402

# EXPERIMENT 1, TABLE I
TABLE1_SKEWS = np.array([0.0, -0.06, 0.06, 0.03])
TABLE1_ESTIMATES = np.array([0.0, -0.0577, 0.0595, 0.0307])
TABLE1_FREQ = 0.1
TABLE1_FRAMES = 2048
TABLE1_BETA = 0.04
TABLE1_TOLERANCE = 0.003
TABLE1_PHASES = 16

# TARGET
FRAMES = 1 << 17
TARGET = 0.002
WAYS = (4, 8, 16, 32)
TONES = np.arange(0.02, 0.2401, 0.005)

# SKEW CORRECTOR TAPS (doc/interface.rst)
D1_TAPS = np.array([13888, -4133, 1054, -148]) / 2**14
D2_CENTRE = -48192 / 2**14
D2_TAPS = np.array([27477, -3953, 633, -61]) / 2**14
D_REACH = len(D1_TAPS)

# LOOP SCHEDULE
SETTLE_FRAMES = 1 << 12
ACQ_FRAMES = 1 << 13
ACQ_PASSES = 2
WINDOW = 256
BETA_SHIFT = 8
LEAK = 2.0**-4

# TRACKING LOOP AS THE BLOCK RUNS IT (doc/interface.rst, Tracking; register values in 2^-20 Ts)
LOOP_SETTINGS = {"reset": (4, 12, 8), "tuned": (1, 12, 12)}  # TRACK_INIT, TRACK_FLOOR, BETA_K
LOOP_WINDOW_LOG2 = 8
LOOP_SETTLED = 16  # ACQ_SETTLED windows
LOOP_PASSES = 3
LOOP_BLOCK_LOG2 = 13
STEP_NOMINAL = 2097 / 2**20
TRIM_THRESHOLD = 3146 / 2**20
SKEW_LIMIT = 31457 / 2**20
TONE_AMPLITUDE = 1800.0
LOOP_TONES = (0.22, 0.23, 0.24)
LOOP_STEP_ERRORS = (-0.2, 0.2)
LOOP_SEEDS = tuple(range(1, 21))
LOOP_LANES = {4: 8, 8: 8, 16: 32, 32: 32}  # M of the build that runs each K
# Weights w(1,0), w(1,1), w(2,0), w(2,1), w(3,0), w(3,1) of the estimator notes, 0.2 fs Gaussian set
NOTE_WEIGHTS = {
    4: (1.0, -2.369, 1.194, 0.0, -0.566, 0.566),
    8: (1.0, 0.852, -0.559, -0.159, 0.134, 0.003),
    16: (1.0, 0.849, -0.537, -0.107, 0.104, -0.006),
    32: (1.0, 0.869, -0.543, -0.130, 0.111, 0.000),
}

# SEARCH
STABLE_FLOOR = 0.1  # slowest mode of any tone against the lag-1 tracker
STABLE_CEILING = 10.0
SPREAD_CUTOFFS = (0.1, 0.2, 0.24)
FOURTH_DIFFERENCE = {-2: 1.0, -1: -4.0, 0: 6.0, 1: -4.0, 2: 1.0}
LOOP_ALLOWANCE = 0.3  # MSE excess allowed for gear-shifted loop gain and the acquisition prior
MODEL_FLOOR = 2e-4  # Ts, fractional-delay and derivative filter limits of the model itself
SEEDS_FULL = tuple(range(101, 125))
SEEDS_QUICK = tuple(range(1, 65))
QUICK_WAYS = 8
QUICK_FRAMES = 1 << 12


class CheckError(Exception):
    pass


def check(condition, message):
    if not condition:
        raise CheckError(message)


# PAPER ESTIMATOR


def pair_squares(frames, lag=1):
    """(x[t] - x[t - lag])^2 per frame and pair, frame 0 being context only. Pair c ends on channel c."""
    ways = frames.shape[1]
    check(lag <= ways, f"lag {lag} needs more than one context frame at K = {ways}")
    stream = frames.ravel()
    diff = stream[ways:] - stream[ways - lag : len(stream) - lag]
    return (diff**2).reshape(-1, ways)


def recursive_mean(values, beta, start=None):
    """Eq. (11) run over the rows of values, from start (zero when absent)."""
    count = len(values)
    weights = beta * (1.0 - beta) ** np.arange(count - 1, -1, -1)
    state = 0.0 if start is None else start
    return (1.0 - beta) ** count * state + weights @ values


def solve_skews(msd, sigma2, reference=0):
    """Eq. (13) with the noise term clamped at zero, skews relative to the reference channel."""
    ways = len(msd)
    excess = msd - 2.0 * sigma2
    clamps = int(np.sum(excess < 0))
    root = np.sqrt(np.maximum(excess, 0.0))
    order = (reference + 1 + np.arange(ways)) % ways
    partial = np.empty(ways)
    partial[order] = np.cumsum(root[order])
    steps = (np.arange(ways) - reference) % ways
    skews = partial / root.mean() - steps
    skews[reference] = 0.0
    return skews, clamps


def relative_rmse(estimate, truth, reference=0):
    """Eq. (15) over every channel but the reference."""
    error = (estimate - estimate[reference]) - (truth - truth[reference])
    keep = np.arange(len(truth)) != reference
    return float(np.sqrt(np.mean(error[keep] ** 2)))


# EXPERIMENT 1


def experiment1():
    ways = len(TABLE1_SKEWS)
    omega = 2 * np.pi * TABLE1_FREQ
    ripple = TABLE1_BETA / abs(1 - (1 - TABLE1_BETA) * np.exp(-2j * omega * ways))
    block_all = []
    recursive_all = []
    worst_ripple = 0.0
    for phase in 2 * np.pi * np.arange(TABLE1_PHASES) / TABLE1_PHASES:
        frames = signals.tone_frames(ways, TABLE1_FRAMES + 1, TABLE1_SKEWS, TABLE1_FREQ, phase=phase)
        squares = pair_squares(frames)
        block = squares.mean(0)
        recursive = recursive_mean(squares, TABLE1_BETA)
        worst_ripple = max(worst_ripple, np.max(np.abs(recursive / block - 1)))
        block_all.append(solve_skews(block, 0.0)[0])
        recursive_all.append(solve_skews(recursive, 0.0)[0])
    block_all = np.array(block_all)
    recursive_all = np.array(recursive_all)

    print("Experiment 1: 4-way, fin = 0.1 fs, N = 2048, beta = 0.04, noise-free, Ts units")
    print(f"{'':34s}" + "".join(f"{'ADC ' + str(m):>10s}" for m in range(ways)))
    rows = [
        ("true skew", TABLE1_SKEWS),
        ("Table I estimate", TABLE1_ESTIMATES),
        ("eq. (10) block, phase 0", block_all[0]),
        ("eq. (11) recursive, phase 0", recursive_all[0]),
        ("eq. (10) block, phase min", block_all.min(0)),
        ("eq. (10) block, phase max", block_all.max(0)),
        ("eq. (11) recursive, phase mean", recursive_all.mean(0)),
        ("eq. (11) recursive, phase min", recursive_all.min(0)),
        ("eq. (11) recursive, phase max", recursive_all.max(0)),
    ]
    for label, values in rows:
        print(f"{label:34s}" + "".join(f"{value:10.4f}" for value in values))
    block_error = np.abs(block_all - TABLE1_ESTIMATES).max()
    mean_error = np.abs(recursive_all.mean(0) - TABLE1_ESTIMATES).max()
    print(
        f"largest distance from Table I: block {block_error:.4f} at any of {TABLE1_PHASES} tone phases, "
        f"recursive phase mean {mean_error:.4f} (tolerance {TABLE1_TOLERANCE})"
    )
    print(
        f"recursive MSD ripple {worst_ripple:.4f} of the block value, "
        f"bound beta / |1 - (1 - beta) exp(-j 2 w K)| = {ripple:.4f}"
    )
    check(block_error <= TABLE1_TOLERANCE, f"eq. (10) estimate is {block_error:.4f} Ts from Table I")
    check(mean_error <= TABLE1_TOLERANCE, f"eq. (11) phase mean is {mean_error:.4f} Ts from Table I")
    check(worst_ripple <= 1.001 * ripple, f"eq. (11) ripple {worst_ripple:.4f} exceeds its bound {ripple:.4f}")
    print()


# INPUT MODELS


class InputModel:
    """Stationary input of unit signal power plus a white floor, by its autocorrelation."""

    def __init__(self, taps=None, freq=None, floor=1e-6, grid=1 << 16):
        self.floor = floor
        self.tone = freq
        if freq is None:
            response = np.fft.fft(taps, grid)
            self.power = np.abs(response) ** 2
            self.power /= self.power.mean()
            self.freq = np.fft.fftfreq(grid)
            self.lags = np.real(np.fft.ifft(self.power))
            self.reach = len(taps)

    def corr(self, lag):
        lag = np.asarray(lag)
        if self.tone is not None:
            return np.cos(2 * np.pi * self.tone * lag) + self.floor * (lag == 0)
        return self.lags[lag.astype(int) % len(self.lags)] + self.floor * (lag == 0)

    def corr_at(self, lag):
        """Signal autocorrelation at real lags."""
        lag = np.asarray(lag, float)
        if self.tone is not None:
            return np.cos(2 * np.pi * self.tone * lag)
        return (self.power * np.cos(2 * np.pi * np.multiply.outer(lag, self.freq))).mean(-1)

    def slope(self, lag):
        lag = np.asarray(lag, float)
        if self.tone is not None:
            omega = 2 * np.pi * self.tone
            return -omega * np.sin(omega * lag)
        phase = 2 * np.pi * np.multiply.outer(lag, self.freq)
        return (-(2 * np.pi * self.freq) * self.power * np.sin(phase)).mean(-1)

    def msd(self, lag=1):
        return 2.0 * (self.corr(0) - self.corr(lag))


def gaussian_model(cutoff=signals.LOWPASS_CUTOFF):
    rms = signals.GAUSSIAN_RMS
    floor = (signals.noise_rms_for_snr(rms) ** 2 + 1.0 / 12.0) / rms**2
    return InputModel(taps=signals.lowpass_taps(cutoff=cutoff), floor=floor)


# QUADRATIC FORMS
# An estimator of channel m is a quadratic form in x[m + a] x[m + b], a and b within +-half, averaged
# over the frames. Forms are symmetric matrices indexed by a + half.


def product_form(half, a, b):
    form = np.zeros((2 * half + 1, 2 * half + 1))
    form[half + a, half + b] += 0.5
    form[half + b, half + a] += 0.5
    return form


def vector_msd_form(half, left, right):
    vector = np.zeros(2 * half + 1)
    for offset, coef in left.items():
        vector[half + offset] += coef
    for offset, coef in right.items():
        vector[half + offset] -= coef
    return np.outer(vector, vector)


def msd_form(half, low, high, prefilter=None):
    """Squared difference of the samples (or prefiltered samples) at offsets high and low."""
    prefilter = {0: 1.0} if prefilter is None else prefilter
    high_taps = {high + offset: coef for offset, coef in prefilter.items()}
    low_taps = {low + offset: coef for offset, coef in prefilter.items()}
    return vector_msd_form(half, high_taps, low_taps)


def gain_invariant(form, model, half):
    """Replace the power terms so that channel gains drop out at first order (what kappa does in hardware)."""
    offsets = np.arange(-half, half + 1)
    corr = model.corr(offsets[None, :] - offsets[:, None])
    gain = 2.0 * (form * corr).sum(1)
    return form - np.diag(gain) / (2.0 * model.corr(0))


def stencil_elements(lags, taps):
    """Element (l, k): the pair of lag l ending k channels left of m, minus the one starting k channels right."""
    return [(lag, shift) for lag in range(1, lags + 1) for shift in range(taps)]


def stencil_forms(elements, model, blind, prefilter=None):
    reach = max(abs(offset) for offset in (prefilter or {0: 1.0}))
    half = max(lag + shift for lag, shift in elements) + reach
    forms = []
    for lag, shift in elements:
        form = msd_form(half, -shift - lag, -shift, prefilter) - msd_form(half, shift, shift + lag, prefilter)
        forms.append(gain_invariant(form, model, half) if blind else form)
    return forms, half


def mode_phases(ways, half):
    nus = 2 * np.pi * np.arange(1, ways) / ways
    return np.exp(1j * np.outer(nus, np.arange(-half, half + 1))), nus


def sensitivities(forms, half, ways, model):
    """d E[e_m] / d skew per spatial mode, and the same for gain."""
    offsets = np.arange(-half, half + 1)
    spacing = offsets[None, :] - offsets[:, None]
    slope = model.slope(spacing)
    corr = model.corr_at(spacing)
    phase, _ = mode_phases(ways, half)
    skew = np.zeros((ways - 1, len(forms)), complex)
    gain = np.zeros((ways - 1, len(forms)), complex)
    for index, form in enumerate(forms):
        weighted = form * slope
        skew[:, index] = phase @ weighted.sum(0) - phase @ weighted.sum(1)
        weighted = form * corr
        gain[:, index] = phase @ weighted.sum(0) + phase @ weighted.sum(1)
    return skew, gain


def noise_spectra(forms, half, ways, frames, model):
    """Cross-spectra of the forms over the spatial modes, for N frames of Gaussian input."""
    offsets = np.arange(-half, half + 1)
    reach = model.reach + 2 * half
    shifts = np.arange(-reach, reach + 1)
    corr = model.corr(shifts[:, None, None] + offsets[None, None, :] - offsets[None, :, None])
    products = [np.einsum("ab,dbc->dac", form, corr) for form in forms]
    count = len(forms)
    lagged = np.zeros((count, count, len(shifts)))
    for i in range(count):
        for j in range(count):
            lagged[i, j] = 2.0 * np.einsum("dac,dac->d", corr, products[i] @ forms[j])
    _, nus = mode_phases(ways, half)
    return np.einsum("ijd,nd->nij", lagged, np.exp(1j * np.outer(nus, shifts))) / frames


def mode_variances(weights, spectra, skew):
    gain = skew @ weights
    return np.real(np.einsum("i,nij,j->n", weights, spectra, weights)) / np.abs(gain) ** 2


def local_rmse(weights, spectra, skew, ways):
    """Eq. (15) RMSE of a tracker that nulls sum_i w_i e_i, from its per-mode variances."""
    return float(np.sqrt(2.0 / (ways - 1) * mode_variances(weights, spectra, skew).sum()))


def bound_rmse(spectra, skew, gain, ways):
    """Best unbiased combination per spatial mode, channel gains unknown."""
    total = 0.0
    for mode in range(ways - 1):
        design = np.stack([skew[mode], gain[mode]], 1)
        fisher = design.conj().T @ np.linalg.pinv(spectra[mode], rcond=1e-13, hermitian=True) @ design
        total += np.real(np.linalg.inv(fisher)[0, 0])
    return float(np.sqrt(2.0 / (ways - 1) * total))


def relative_covariance(variances, ways, reference=0):
    """Covariance of (error_m - error_ref), m != ref, from per-mode variances."""
    nus = 2 * np.pi * np.arange(1, ways) / ways
    lag = np.arange(ways)
    circ = np.real(np.exp(1j * np.outer(lag, nus)) @ variances) / ways
    keep = np.array([m for m in range(ways) if m != reference])
    diff = (keep[:, None] - keep[None, :]) % ways
    to_ref = (keep - reference) % ways
    return circ[diff] - circ[to_ref][:, None] - circ[to_ref][None, :] + circ[0]


def tone_sensitivities(forms, half, ways, freqs):
    rows = [np.real(sensitivities(forms, half, ways, InputModel(freq=freq))[0]) for freq in freqs]
    return np.concatenate(rows)


# WEIGHT SEARCH


def search_weights(inputs, start, rows, alpha, beta):
    """Minimise the summed local MSE over inputs, each (spectra, skew) scaled by its value at start,
    subject to alpha <= rows w / rows start <= beta (log barrier, BFGS)."""
    inputs = [(np.real(spectra), np.real(skew)) for spectra, skew in inputs]
    reference = rows @ start
    limits = np.concatenate([rows, -rows])
    bounds = np.concatenate([alpha * reference, -beta * reference])

    def single(weights, spectra, skew):
        return (np.einsum("i,nij,j->n", weights, spectra, weights) / (skew @ weights) ** 2).sum()

    def single_gradient(weights, spectra, skew):
        quad = np.einsum("i,nij,j->n", weights, spectra, weights)
        gain = skew @ weights
        direct = 2 * np.einsum("nij,j->ni", spectra, weights) / gain[:, None] ** 2
        return (direct - 2 * (quad / gain**3)[:, None] * skew).sum(0)

    norms = [single(start, spectra, skew) for spectra, skew in inputs]

    def cost(weights):
        return sum(single(weights, *pair) / norm for pair, norm in zip(inputs, norms))

    def cost_gradient(weights):
        return sum(single_gradient(weights, *pair) / norm for pair, norm in zip(inputs, norms))

    weights = start.astype(float).copy()
    scale = cost(weights)
    barrier = 1e-2
    for _ in range(12):

        def total(point):
            slack = limits @ point - bounds
            if np.any(slack <= 0):
                return np.inf
            return cost(point) / scale - barrier * np.log(slack).mean()

        def gradient(point):
            slack = limits @ point - bounds
            return cost_gradient(point) / scale - barrier * (limits / slack[:, None]).mean(0)

        inverse = np.eye(len(weights)) * 1e-3
        grad = gradient(weights)
        value = total(weights)
        for _ in range(400):
            direction = -inverse @ grad
            step = 1.0
            while step > 1e-12:
                trial = weights + step * direction
                trial_value = total(trial)
                if trial_value < value + 1e-4 * step * (grad @ direction):
                    break
                step /= 2
            if step <= 1e-12:
                break
            trial_grad = gradient(trial)
            moved = trial - weights
            change = trial_grad - grad
            if moved @ change > 1e-20:
                rho = 1.0 / (moved @ change)
                eye = np.eye(len(weights))
                inverse = (eye - rho * np.outer(moved, change)) @ inverse @ (eye - rho * np.outer(change, moved))
                inverse += rho * np.outer(moved, moved)
            weights, grad, value = trial, trial_grad, trial_value
            if abs(step * (grad @ direction)) < 1e-12:
                break
        barrier /= 4
    largest = np.abs(weights).max()
    return weights / (abs(weights[0]) if abs(weights[0]) > 1e-3 * largest else largest)


# ESTIMATOR VARIANTS


class Variant:
    """Tracker error e_m = sum over elements (l, k) of w * (C_l[m - k] - C_l[m + l + k]) / mean C_1."""

    def __init__(self, name, elements, weights, blind, prefilter=None):
        self.name = name
        self.elements = list(elements)
        self.weights = np.asarray(weights, float)
        self.blind = blind
        self.prefilter = prefilter
        self.theory = {}
        self.stable = None
        self.modes = {}

    def describe(self):
        terms = [f"{weight:+.3f} ({lag},{shift})" for (lag, shift), weight in zip(self.elements, self.weights)]
        return " ".join(terms)


def analyse_variant(variant, ways, model, frames=FRAMES):
    forms, half = stencil_forms(variant.elements, model, variant.blind, variant.prefilter)
    spectra = noise_spectra(forms, half, ways, frames, model)
    skew, gain = sensitivities(forms, half, ways, model)
    return forms, half, spectra, skew, gain


def evaluate_variant(variant, ways, model):
    forms, half, spectra, skew, _ = analyse_variant(variant, ways, model)
    variant.theory[ways] = local_rmse(variant.weights, spectra, skew, ways)
    loop = np.real(skew @ variant.weights) / model.msd()
    variant.modes[ways] = loop
    base_forms, base_half = stencil_forms([(1, 0)], model, variant.blind, variant.prefilter)
    reference = tone_sensitivities(base_forms, base_half, ways, TONES)[:, 0]
    ratio = tone_sensitivities(forms, half, ways, TONES) @ variant.weights / reference
    stable = bool(ratio.min() > 0)
    variant.stable = stable if variant.stable is None else (variant.stable and stable)
    return variant.theory[ways]


def searched_variant(name, lags, taps, blind, ways, models, tone_safe, prefilter=None):
    """Weights that minimise the RMSE on the first model, or the sum of RMSE^2 ratios to lag 1 over all."""
    elements = stencil_elements(lags, taps)
    probe = Variant(name, elements, np.eye(len(elements))[0], blind, prefilter)
    inputs = []
    for model in models:
        forms, half, spectra, skew, _ = analyse_variant(probe, ways, model)
        inputs.append((spectra, skew))
    start = np.eye(len(elements))[0]
    gaussian = np.concatenate([np.real(skew) for _, skew in inputs])
    if tone_safe:
        rows = np.concatenate([tone_sensitivities(forms, half, ways, TONES), gaussian])
        weights = search_weights(inputs, start, rows, STABLE_FLOOR, STABLE_CEILING)
    else:
        weights = search_weights(inputs, start, gaussian, 0.02, 50.0)
    return Variant(name, elements, weights, blind, prefilter)


# THEORY TABLES


def theory_section(model):
    print("Theory: skew RMSE per eq. (15) at 2^17 frames, Gaussian input flat to 0.2 fs, Ts units")
    kappa = -model.slope(1.0) / model.msd()
    print(f"eq. (9) scale on this input: {kappa:.3f} (its estimate is {kappa:.3f} times the true skew)")
    fixed = {
        "lag 1, gains known": Variant("lag 1, gains known", [(1, 0)], [1.0], False),
        "lag 1, blind": Variant("lag 1, blind", [(1, 0)], [1.0], True),
    }
    for weight in (0.25, 0.5, 1.0):
        for blind in (False, True):
            label = f"lags 1+2, w2 = +{weight:g}, " + ("blind" if blind else "gains known")
            fixed[label] = Variant(label, [(1, 0), (2, 0)], [1.0, weight], blind)

    searched = {}
    bounds = {}
    spread_models = [gaussian_model(cutoff) for cutoff in SPREAD_CUTOFFS]
    for ways in WAYS:
        print(f"  searching weights for K = {ways}", flush=True)
        for variant in fixed.values():
            evaluate_variant(variant, ways, model)
        plans = [
            ("signed lags 1-2, gains known", 2, 1, False, False, None),
            ("signed lags 1-3, gains known", 3, 1, False, False, None),
            ("signed lags 1-2, blind", 2, 1, True, False, None),
            ("signed lags 1-3, blind", 3, 1, True, False, None),
            ("signed lags 1-3, blind, tone-safe", 3, 1, True, True, None),
            ("stencil lags 1-3 x 2, blind, tone-safe", 3, 2, True, True, None),
            ("stencil lags 1-3 x 2, blind, tone-safe, robust", 3, 2, True, True, None),
            ("stencil lags 1-4 x 3, blind, tone-safe", 4, 3, True, True, None),
            ("stencil lags 1-6 x 3, blind, tone-safe", 6, 3, True, True, None),
            ("stencil lags 1-4 x 3, blind", 4, 3, True, False, None),
            ("4th-difference prefilter, lags 1-2, blind", 2, 1, True, False, FOURTH_DIFFERENCE),
        ]
        for name, lags, taps, blind, tone_safe, prefilter in plans:
            models = spread_models if name.endswith("robust") else [model]
            variant = searched_variant(name, lags, taps, blind, ways, models, tone_safe, prefilter)
            evaluate_variant(variant, ways, model)
            searched.setdefault(name, {})[ways] = variant
        for lags in (2, 4):
            half = lags
            forms = [product_form(half, 0, -lag) for lag in range(lags + 1)]
            spectra = noise_spectra(forms, half, ways, FRAMES, model)
            skew, gain = sensitivities(forms, half, ways, model)
            label = f"bound, any weights on lags 0-{lags}, blind"
            bounds.setdefault(label, {})[ways] = bound_rmse(spectra, skew, gain, ways)

    scan = {}
    for blind in (False, True):
        for ways in WAYS:
            probe = Variant("scan", [(1, 0), (2, 0)], [1.0, 0.0], blind)
            _, _, spectra, skew, _ = analyse_variant(probe, ways, model)
            base = local_rmse(np.array([1.0, 0.0]), spectra, skew, ways)
            grid = np.linspace(0.01, 2.0, 200)
            best = min(local_rmse(np.array([1.0, weight]), spectra, skew, ways) for weight in grid)
            scan.setdefault(blind, []).append(best / base)

    def row(label, values, note=""):
        cells = "".join(" " * 10 if value is None else f"{value:10.4f}" for value in values)
        print(f"{label:48s}" + cells + f"  {note}")

    print(f"{'':48s}" + "".join(f"{'K = ' + str(ways):>10s}" for ways in WAYS))
    row("design review, sqrt((K+1)/(12N))", [np.sqrt((ways + 1) / (12 * FRAMES)) for ways in WAYS])
    row("second review, at K = 32", [None, None, None, 0.010])
    lag1 = fixed["lag 1, gains known"]
    row("eq. (13) open loop, one pass, noise only", [kappa * lag1.theory[ways] for ways in WAYS])
    for variant in fixed.values():
        row(variant.name, [variant.theory[ways] for ways in WAYS], "" if variant.stable else "unstable on some tones")
    for name, per_way in searched.items():
        stable = all(variant.stable for variant in per_way.values())
        row(name, [per_way[ways].theory[ways] for ways in WAYS], "" if stable else "unstable on some tones")
    for name, per_way in bounds.items():
        row(name, [per_way[ways] for ways in WAYS], "per-mode weights")
    for blind in (False, True):
        row("lags 1+2, best w2 in 0.01..2 / lag 1, " + ("blind" if blind else "gains known"), scan[blind], "ratio")
    print()

    print("Searched weights, element (l,k) = pair of lag l ending k channels left of m minus its mirror")
    for name, per_way in searched.items():
        for ways in WAYS:
            print(f"  {name}, K = {ways}: {per_way[ways].describe()}")
    print()
    return fixed, searched


def robustness_section(searched, names):
    print("Searched weights on other Gaussian inputs (theory, 2^17 frames), RMSE with lag 1 blind in brackets")
    for name in names:
        print(f"  {name}")
        for cutoff in SPREAD_CUTOFFS:
            model = gaussian_model(cutoff)
            cells = []
            for ways in WAYS:
                chosen = searched[name][ways]
                variant = Variant(chosen.name, chosen.elements, chosen.weights, chosen.blind)
                base = Variant("lag 1, blind", [(1, 0)], [1.0], True)
                new = evaluate_variant(variant, ways, model)
                old = evaluate_variant(base, ways, model)
                cells.append(f"K = {ways} {new:.5f} ({old:.5f})")
            print(f"    flat to {cutoff:.2f} fs: " + ", ".join(cells))
    print()


# MONTE CARLO


def make_case(ways, frames, seed, skewed=True):
    rng = np.random.default_rng(seed)
    skews, gains, offsets = signals.random_mismatch(ways, rng)
    if not skewed:
        skews = np.zeros(ways)
    case = {
        "seed": seed,
        "skews": skews,
        "gains": gains,
        "offsets": offsets,
        "noise": signals.noise_rms_for_snr(signals.GAUSSIAN_RMS),
    }
    case["sigma2"] = case["noise"] ** 2 + 1.0 / 12.0
    case["codes"] = segment(case, frames, skews, 0)
    return case


SEGMENTS = {}


def segment(case, frames, skews, stream):
    """frames + 2 frames of converter output with the instants at skews (one context frame each side)."""
    key = (case["seed"], stream, frames, np.asarray(skews).tobytes())
    if key not in SEGMENTS:
        SEGMENTS[key] = make_segment(case, frames, skews, stream)
    return SEGMENTS[key]


def make_segment(case, frames, skews, stream):
    rng = np.random.default_rng([case["seed"], stream])
    ways = len(skews)
    values = signals.gaussian_frames(ways, frames + 2, skews, rng, rms=signals.GAUSSIAN_RMS)
    codes, _ = signals.converter(values, case["gains"], case["offsets"], case["noise"], rng)
    return codes.astype(float)


def ideal_correction(frames, case):
    return (frames - case["offsets"]) / (1.0 + case["gains"])


def equalized_correction(frames):
    centred = frames - frames.mean(0)
    power = (centred**2).mean(0)
    return centred * np.sqrt(power.mean() / power)


def skew_correct(stream, skew):
    """z = y - d D1(y) + d^2/2 D2(y) on a time-ordered stream with D_REACH context samples on each side."""
    count = len(stream) - 2 * D_REACH
    centre = stream[D_REACH : D_REACH + count]
    first = np.zeros(count)
    second = D2_CENTRE * centre
    for k in range(1, D_REACH + 1):
        ahead = stream[D_REACH + k : D_REACH + k + count]
        behind = stream[D_REACH - k : D_REACH - k + count]
        first += D1_TAPS[k - 1] * (ahead - behind)
        second += D2_TAPS[k - 1] * (ahead + behind)
    return centre - skew * first + 0.5 * skew**2 * second


def corrected_frames(codes, start, count, offsets, gains, skew):
    """Frames start-1 to start+count-1 after offset, gain and skew correction (first one is context)."""
    ways = codes.shape[1]
    raw = ((codes[start - 2 : start + count + 1] - offsets) * gains).ravel()
    stream = raw[ways - D_REACH : len(raw) - ways + D_REACH]
    fixed = skew_correct(stream, np.tile(skew, count + 1))
    return fixed.reshape(count + 1, ways)


def ring_solve(error):
    """Inverse of the circulant Laplacian 2 d_m - d_(m-1) - d_(m+1), zero mean (two ring sums in hardware)."""
    ways = len(error)
    laplacian = 2.0 - 2.0 * np.cos(2 * np.pi * np.arange(ways) / ways)
    laplacian[0] = 1.0
    spectrum = np.fft.fft(error) / laplacian
    spectrum[0] = 0.0
    return np.real(np.fft.ifft(spectrum))


def open_loop(case, frames):
    codes = case["codes"][1 : frames + 2]
    results = {}
    for label, data in (
        ("eq. (13) one pass, gains known", ideal_correction(codes, case)),
        ("eq. (13) one pass, uncorrected", codes),
        ("eq. (13) one pass, blind", equalized_correction(codes)),
    ):
        estimate, _ = solve_skews(pair_squares(data).mean(0), case["sigma2"])
        results[label] = relative_rmse(estimate, case["skews"]) ** 2
    return results


def tracker_error(variant, msd, power):
    mean_first = msd[1].mean()
    error = np.zeros(len(power))
    for (lag, shift), weight in zip(variant.elements, variant.weights):
        values = msd[lag]
        if variant.blind:
            kappa = msd[lag].sum() / (2.0 * power.sum())
            values = values - kappa * (power + np.roll(power, lag))
        error += weight * (np.roll(values, shift) - np.roll(values, -(lag + shift)))
    return error / mean_first


def ring_taps(variant, ways, taps=3):
    """Symmetric spatial FIR (centre, +-1, +-2) that flattens the ring-solved sensitivity of a variant."""
    nus = 2 * np.pi * np.arange(1, ways) / ways
    target = (2.0 - 2.0 * np.cos(nus)) / variant.modes[ways]
    basis = np.stack([np.ones_like(nus)] + [2 * np.cos(k * nus) for k in range(1, taps)], 1)
    return np.linalg.lstsq(basis / target[:, None], np.ones_like(nus), rcond=None)[0]


def update_gains(variant, ways, update):
    """Per-mode gain of the preconditioned update, per Ts of skew."""
    nus = 2 * np.pi * np.arange(1, ways) / ways
    gains = variant.modes[ways].copy()
    if update != "local":
        gains /= 2.0 - 2.0 * np.cos(nus)
    if update == "ring fir":
        taps = ring_taps(variant, ways)
        gains *= taps[0] + sum(2 * taps[k] * np.cos(k * nus) for k in range(1, len(taps)))
    return gains


def precondition(error, variant, update):
    if update == "local":
        return error
    solved = ring_solve(error)
    if update == "ring":
        return solved
    taps = ring_taps(variant, len(error))
    return taps[0] * solved + sum(taps[k] * (np.roll(solved, k) + np.roll(solved, -k)) for k in range(1, len(taps)))


def run_tracker(case, variant, blind_gains, update, prior, frames=FRAMES):
    """Settle, ACQ_PASSES passes of eq. (13) applied as exact analog trims, then tracking."""
    ways = len(case["skews"])
    lags = max(lag for lag, _ in variant.elements)
    gains_per_mode = update_gains(variant, ways, update)
    lowest, highest = gains_per_mode.min(), gains_per_mode.max()
    trim = np.zeros(ways)
    skew = np.zeros(ways)
    totals = np.zeros(ways)
    squares = np.zeros(ways)
    seen = 0

    def gains_now():
        if not blind_gains:
            return case["offsets"], 1.0 / (1.0 + case["gains"])
        mean = totals / seen
        power = squares / seen - mean**2
        return mean, np.sqrt(power.mean() / power)

    def absorb(codes, first, count):
        nonlocal totals, squares, seen
        block = codes[first : first + count]
        totals = totals + block.sum(0)
        squares = squares + (block**2).sum(0)
        seen += count

    # SETTLE
    codes = case["codes"]
    absorb(codes, 1, SETTLE_FRAMES)
    position = 1 + SETTLE_FRAMES

    # ACQUISITION
    for index in range(ACQ_PASSES):
        if index:
            codes = segment(case, ACQ_FRAMES, case["skews"] - trim, 10 + index)
            position = 1
        offsets, gains = gains_now()
        data = corrected_frames(codes, position + 1, ACQ_FRAMES - 1, offsets, gains, skew)
        estimate, _ = solve_skews(pair_squares(data).mean(0), case["sigma2"])
        trim = trim + estimate
        absorb(codes, position, ACQ_FRAMES)

    # TRACKING
    remaining = frames - SETTLE_FRAMES - ACQ_PASSES * ACQ_FRAMES
    codes = segment(case, remaining, case["skews"] - trim, 20)
    position = 2
    beta = 2.0**-BETA_SHIFT
    msd = None
    power = None
    used = prior
    while position + WINDOW <= remaining + 1:
        offsets, gains = gains_now()
        data = corrected_frames(codes, position, WINDOW, offsets, gains, skew)
        window_msd = {lag: pair_squares(data, lag) for lag in range(1, lags + 1)}
        window_power = data[1:] ** 2
        if msd is None:
            msd = {lag: values.mean(0) for lag, values in window_msd.items()}
            power = window_power.mean(0)
        else:
            msd = {lag: recursive_mean(values, beta, msd[lag]) for lag, values in window_msd.items()}
            power = recursive_mean(window_power, beta, power)
            used += 1
            step = min(0.5 / highest, 1.0 / (lowest * used))
            step = 2.0 ** np.round(np.log2(step))
            error = tracker_error(variant, msd, power)
            skew = skew + step * precondition(error, variant, update)
            skew = skew - LEAK * skew.mean()
        absorb(codes, position, WINDOW)
        position += WINDOW
    return relative_rmse(trim + skew, case["skews"]) ** 2


def monte_carlo_task(arguments):
    ways, seed, trackers = arguments
    SEGMENTS.clear()
    case = make_case(ways, FRAMES, seed)
    results = open_loop(case, FRAMES)
    for label, variant, blind_gains, update, prior in trackers:
        results[label] = run_tracker(case, variant, blind_gains, update, prior)
    return ways, results


def monte_carlo_section(fixed, searched, recommended_name, model, workers):
    print(f"Monte Carlo: {len(SEEDS_FULL)} seeds per K, 2^17 frames, all impairments, RMS over seeds, Ts units")
    tasks = []
    plans = {}
    for ways in WAYS:
        recommended = searched[recommended_name][ways]
        robust = searched[recommended_name + ", robust"][ways]
        positive = fixed["lags 1+2, w2 = +0.5, gains known"]
        signed = searched["signed lags 1-3, gains known"][ways]
        tracked = [
            ("lag 1, local update, gains known", fixed["lag 1, gains known"], False, "local", False),
            ("lag 1, ring update, gains known", fixed["lag 1, gains known"], False, "ring", True),
            ("lags 1+2, w2 = +0.5, ring update, gains known", positive, False, "ring", False),
            ("signed lags 1-3, ring and FIR update, gains known", signed, False, "ring fir", True),
            ("lag 1, ring update, gain loop", fixed["lag 1, gains known"], True, "ring", False),
            ("signed lags 1-3 (known-gain weights), ring and FIR update, gain loop", signed, True, "ring fir", False),
            (recommended_name + ", ring update, gain loop", recommended, True, "ring", False),
            (recommended_name + ", ring and FIR update, gain loop", recommended, True, "ring fir", True),
            (recommended_name + ", robust, ring and FIR update, gain loop", robust, True, "ring fir", True),
        ]
        trackers = []
        for label, variant, blind_gains, update, checked in tracked:
            label = "tracker " + label
            # The last acquisition pass counts as ACQ_FRAMES of lag-1 data, worth fewer windows of a quieter estimator.
            base = fixed["lag 1, blind" if blind_gains else "lag 1, gains known"].theory[ways]
            ratio = variant.theory[ways] / base
            prior = max(1.0, ACQ_FRAMES / WINDOW * ratio**2)
            trackers.append((label, variant, blind_gains, update, prior))
            plans.setdefault(label, {})[ways] = (variant, blind_gains, checked)
        tasks += [(ways, seed, trackers) for seed in SEEDS_FULL]
        for name, variant in ((recommended_name, recommended), (recommended_name + ", robust", robust)):
            taps = ring_taps(variant, ways)
            print(f"  ring FIR after the ring solve, {name}, K = {ways}: " + ", ".join(f"{tap:+.3f}" for tap in taps))
    with Pool(workers) as pool:
        outputs = pool.map(monte_carlo_task, tasks)
    collected = {}
    for ways, results in outputs:
        for label, value in results.items():
            collected.setdefault(label, {}).setdefault(ways, []).append(value)

    effective = FRAMES - SETTLE_FRAMES - (ACQ_PASSES - 1) * ACQ_FRAMES
    print(f"{'':72s}" + "".join(f"{'K = ' + str(ways):>18s}" for ways in WAYS))
    measured = {}
    failures = []
    for label, per_way in collected.items():
        cells = []
        for ways in WAYS:
            mean_square = float(np.mean(per_way[ways]))
            rms = np.sqrt(mean_square)
            measured.setdefault(label, {})[ways] = rms
            if label not in plans:
                cells.append(f"{rms:9.4f}" + " " * 9)
                continue
            variant, blind_gains, checked = plans[label][ways]
            as_run = Variant(variant.name, variant.elements, variant.weights, variant.blind or blind_gains)
            _, _, spectra, skew, _ = analyse_variant(as_run, ways, model, effective)
            variances = mode_variances(variant.weights, spectra, skew)
            covariance = relative_covariance(variances, ways)
            expected = np.trace(covariance) / (ways - 1)
            sigma = np.sqrt(2 * np.trace(covariance @ covariance) / len(per_way[ways])) / (ways - 1)
            mark = ""
            allowed = 4 * sigma + LOOP_ALLOWANCE * expected + MODEL_FLOOR**2
            if checked and abs(mean_square - expected) > allowed:
                mark = "!"
                failures.append(f"{label}, K = {ways}: {rms:.4f} against theory {np.sqrt(expected):.4f}")
            cells.append(f"{rms:9.4f}{mark} ({np.sqrt(expected):.4f})")
        print(f"{label:72s}" + "".join(f"{cell:>18s}" for cell in cells))
    print("(in brackets: theory floor of the same estimator on the frames after the first acquisition pass)")
    print()
    check(not failures, "tracker far from theory: " + "; ".join(failures))
    return measured


# TRACKING LOOP


def schedule_shift(count, init, floor, prior=LOOP_BLOCK_LOG2 - LOOP_WINDOW_LOG2):
    """Loop gain 2^-s after count updates, s = min(TRACK_INIT + floor(log2(count + 2^j)), TRACK_FLOOR), with
    j = BLOCK_LOG2 - EST_W the windows of one acquisition block."""
    return min(init + int(np.floor(np.log2(count + (1 << prior)))), floor)


def modal_loop_gains(variant, taps, ways, model):
    """Share of a skew pattern that one update at 2^-s = 1 removes, per spatial mode, after ring solve and filter."""
    forms, half = stencil_forms(variant.elements, model, variant.blind)
    skew, _ = sensitivities(forms, half, ways, model)
    nus = 2 * np.pi * np.arange(1, ways) / ways
    response = taps[0] + sum(2 * taps[k] * np.cos(k * nus) for k in range(1, len(taps)))
    return np.real(skew @ variant.weights) / model.msd() * response / (2.0 - 2.0 * np.cos(nus))


def mode_residual(gains, init, floor, beta_k, windows, window_log2=LOOP_WINDOW_LOG2):
    """Error left per mode after tracking for a number of windows, with the recursive estimate lagging the
    error (eq. (11) over every slot, read once per window) and the first update after 2^min(k + 2, 17) slots."""
    gains = np.asarray(gains, float)
    hold = (1.0 - 2.0**-beta_k) ** (1 << window_log2)
    error = np.ones_like(gains)
    state = np.zeros_like(gains)
    weight = 0.0
    updates = 0
    for index in range(windows):
        state = hold * state + (1.0 - hold) * gains * error
        weight = hold * weight + (1.0 - hold)
        if (index + 1) << window_log2 >= 1 << min(beta_k + 2, 17):
            error = error - 2.0 ** -schedule_shift(updates, init, floor) * state / weight
            updates += 1
    return error


def loop_gain_section():
    """Design review row C1: smallest and largest modal loop gain over the tone range, and the error left."""
    model = gaussian_model()
    tones = np.arange(0.02, 0.2401, 0.005)
    pass_windows = (1 << LOOP_BLOCK_LOG2 >> LOOP_WINDOW_LOG2) + 3
    tracking = (FRAMES >> LOOP_WINDOW_LOG2) - LOOP_SETTLED - LOOP_PASSES * pass_windows
    print("Tracking loop: modal loop gain per update at 2^-s = 1, after ring solve and filter (Gaussian input, and")
    print(f"the smallest and largest over tones 0.02 to 0.24 fs), and the error each mode keeps after {tracking}")
    print(f"windows ({FRAMES} frames less settling and {LOOP_PASSES} passes)")
    for name, weights in [("lag 1 (reset weights and filter)", None)] + [
        ("estimator notes, 0.2 fs Gaussian set", NOTE_WEIGHTS)
    ]:
        for ways in WAYS:
            if weights is None:
                variant = Variant(name, [(1, 0)], [1.0], True)
                taps = np.array([1.0, 0.0, 0.0])
            elif ways in weights:
                variant = Variant(name, stencil_elements(3, 2), weights[ways], True)
                evaluate_variant(variant, ways, model)
                taps = ring_taps(variant, ways)
            else:
                continue
            gauss = modal_loop_gains(variant, taps, ways, model)
            per_tone = np.array([modal_loop_gains(variant, taps, ways, InputModel(freq=freq)) for freq in tones])
            if weights is None:
                # a lag-1 imbalance solved on the ring gives omega cot(omega / 2) of a tone in every mode
                omega = 2 * np.pi * tones[:, None]
                check(np.allclose(per_tone, omega / np.tan(omega / 2), rtol=2e-3), "lag-1 modal gain on tones")
            kept = []
            for label, (init, floor, beta_k) in LOOP_SETTINGS.items():
                left = mode_residual(np.concatenate([gauss, per_tone.ravel()]), init, floor, beta_k, tracking)
                kept.append(f"{label} {np.abs(left).max():.3f}")
            print(
                f"  {name}, K = {ways:2d}: Gaussian {gauss.min():.3f} to {gauss.max():.3f}, "
                f"tones {per_tone.min():.3f} to {per_tone.max():.3f}; largest error kept: " + ", ".join(kept)
            )
    print()


# TRACKER FLOOR

# Settings of the RMSE runs: name, weights (None for lag 1 with no filter), TRACK_INIT, TRACK_FLOOR, BETA_K
FLOOR_RUNS = (("reset weights", None, 1, 12, 12), ("0.2 fs Gaussian set", NOTE_WEIGHTS, 1, 12, 12))
FLOOR_LONGEST = 1 << 22
SPREAD_SEEDS = (6, 24)  # seeds per set in the spread of the block's RMSE figure
SPREAD_SETS = 20000
SPREAD_RNG = 15
MODE_LOOP_UPDATES = 340  # tracker updates of the block within 2^17 frames at K = 32
MODE_LOOP_SEEDS = 96
MODE_LOOP_RNG = 31
MODE_LOOP_TOLERANCE = 0.2  # about four standard deviations of the RMS over 96 seeds
RING_TRIALS = 20000
RING_SPAN = 200000  # about the spread of y in one window of Gaussian input
RING_RNG = 3


def loop_noise_variance(gains, init, floor, beta_k, windows, window_log2=LOOP_WINDOW_LOG2):
    """Variance of d per mode after each window of tracking, for white error of unit variance per window in the
    committed state, with the recursion and first update of mode_residual. Covariance of (d, state) per mode."""
    gains = np.asarray(gains, float)
    hold = (1.0 - 2.0**-beta_k) ** (1 << window_log2)
    rest = 1.0 - hold
    var_d = np.zeros_like(gains)
    cov = np.zeros_like(gains)
    var_s = np.zeros_like(gains)
    weight = 0.0
    updates = 0
    history = np.zeros((windows, len(gains)))
    for index in range(windows):
        var_s = hold**2 * var_s + 2 * hold * rest * gains * cov + (rest * gains) ** 2 * var_d + rest**2
        cov = hold * cov + rest * gains * var_d
        weight = hold * weight + rest
        if (index + 1) << window_log2 >= 1 << min(beta_k + 2, 17):
            step = 2.0 ** -schedule_shift(updates, init, floor) / weight
            var_d = var_d - 2 * step * cov + step**2 * var_s
            cov = cov - step * var_s
            updates += 1
        history[index] = var_d
    return history


def tracker_floor_section():
    """Eq. (15) RMSE of the block's tracker on Gaussian input: the theory floor of its estimator over all frames,
    and the same estimator averaged by the loop over the tracking frames only (after settling and the passes)."""
    model = gaussian_model()
    window = 1 << LOOP_WINDOW_LOG2
    pass_windows = (1 << LOOP_BLOCK_LOG2 >> LOOP_WINDOW_LOG2) + 3
    before = LOOP_SETTLED + LOOP_PASSES * pass_windows
    print("Tracker floor: eq. (15) RMSE in Ts on Gaussian input flat to 0.2 fs, W = 256. Floor over all 2^17")
    print(f"frames; the loop's RMSE, with tracking from window {before} and the loop's own averaging of the")
    print("recursive state; the loop factor against a plain average of the tracking windows, the largest RMSE")
    print("after entering TRACK and the share of an error left by acquisition still there; frames at which")
    print(f"the loop's RMSE reaches {TARGET} Ts and stays there, and its value at {FLOOR_LONGEST} frames")
    for name, weights, init, floor, beta_k in FLOOR_RUNS:
        for ways in WAYS:
            if weights is None:
                variant = Variant(name, [(1, 0)], [1.0], True)
                taps = np.array([1.0, 0.0, 0.0])
            else:
                variant = Variant(name, stencil_elements(3, 2), weights[ways], True)
            evaluate_variant(variant, ways, model)
            if weights is not None:
                taps = ring_taps(variant, ways)
            _, _, spectra, skew, _ = analyse_variant(variant, ways, model)
            variances = mode_variances(variant.weights, spectra, skew) * FRAMES / window
            gains = modal_loop_gains(variant, taps, ways, model)
            history = loop_noise_variance(gains, init, floor, beta_k, FLOOR_LONGEST // window - before)
            rmse = np.sqrt(2.0 / (ways - 1) * (history * gains**2) @ variances)
            tracked = FRAMES // window - before
            factor = rmse[tracked - 1] / np.sqrt(2.0 / (ways - 1) * variances.sum() / tracked)
            # first window from which the RMSE stays at or below the target, once the loop has started
            held = np.flip(np.logical_and.accumulate(np.flip((rmse <= TARGET) & (history.max(1) > 0))))
            frames = f"from {(np.argmax(held) + 1 + before) * window} frames" if held.any() else "never"
            kept = mode_residual(gains[:1], init, floor, beta_k, tracked)[0]
            filter_text = ", ".join(f"{tap:+.3f}" for tap in taps)
            print(
                f"  {name}, TRACK_GAIN {init}/{floor}, BETA_K {beta_k}, K = {ways:2d}: floor {variant.theory[ways]:.5f}, "
                f"loop {rmse[tracked - 1]:.5f} (factor {factor:.2f}, peak {rmse[:tracked].max():.4f}, prior kept "
                f"{kept:+.3f}), {TARGET} Ts held {frames}, "
                f"{rmse[-1]:.5f} at {FLOOR_LONGEST}; filter {filter_text}"
            )
    print()


def window_loop_task(arguments):
    """Lag-1 tracker on window sums in closed loop from zero error, ideal arithmetic: each window is
    sampled at the error left, and the update follows the gain schedule. Returns the error left."""
    ways, updates, seed = arguments
    rng = np.random.default_rng([MODE_LOOP_RNG, ways, seed])
    noise = signals.noise_rms_for_snr(signals.GAUSSIAN_RMS)
    error = np.zeros(ways)
    for count in range(updates):
        frames = signals.gaussian_frames(ways, WINDOW + 1, error, rng, rms=signals.GAUSSIAN_RMS)
        frames = np.round(frames + noise * rng.standard_normal(frames.shape))
        stream = frames.ravel()
        msd = ((stream[ways:] - stream[ways - 1 : -1]) ** 2).reshape(WINDOW, ways).sum(0)
        power = (frames[1:] ** 2).sum(0)
        kappa = msd.sum() / (2.0 * power.sum())
        deviation = msd - kappa * (power + np.roll(power, 1))
        imbalance = (deviation - np.roll(deviation, -1)) / msd.mean()
        error = error - 2.0 ** -schedule_shift(count, 1, 12) * ring_solve(imbalance)
        error = error - error.mean()
    return error


def ring_rounding(ways, trials=RING_TRIALS):
    """The integer ring solve of the interface specification against the exact one on random y: the largest
    deviation, and the peak-to-peak and pair 1 of the mean deviation, in LSB of y."""
    rng = np.random.default_rng([RING_RNG, ways])
    kappa = ways.bit_length() - 1
    y = rng.integers(-RING_SPAN, RING_SPAN, (trials, ways))
    first = y - (y.sum(1, keepdims=True) >> kappa)
    first = np.cumsum(first, 1)
    first = first - (first.sum(1, keepdims=True) >> kappa)
    second = np.cumsum(first, 1)
    second = second - (second.sum(1, keepdims=True) >> kappa)
    solved = -np.roll(second, 1, 1)
    laplacian = 2.0 - 2.0 * np.cos(2 * np.pi * np.arange(ways) / ways)
    laplacian[0] = 1.0
    spectrum = np.fft.fft(y, axis=1) / laplacian
    spectrum[:, 0] = 0.0
    deviation = solved - np.real(np.fft.ifft(spectrum, axis=1))
    deviation = deviation - deviation.mean(1, keepdims=True)
    mean = deviation.mean(0)
    return np.abs(deviation).max(), mean.max() - mean.min(), mode_amplitudes(mean)[0]


def tracker_mode_section(ways_list=(16, 32), workers=1, loop_ways=32):
    """Reset tracker per spatial mode at 2^17 frames: each mode pair's share of eq. (15) and its RMS amplitude
    over the channels, the measure that tic_budget.py --modes prints for the block."""
    model = gaussian_model()
    window = 1 << LOOP_WINDOW_LOG2
    pass_windows = (1 << LOOP_BLOCK_LOG2 >> LOOP_WINDOW_LOG2) + 3
    tracked = FRAMES // window - LOOP_SETTLED - LOOP_PASSES * pass_windows
    name, _, init, floor, beta_k = FLOOR_RUNS[0]
    print(f"Tracker per mode: {name}, TRACK_GAIN {init}/{floor}, BETA_K {beta_k}, Gaussian input flat to 0.2 fs,")
    print(f"{tracked} tracking windows. Mode pair j holds modes j and K - j. RMS amplitude over the channels in Ts,")
    print("its share of the eq. (15) MSE, and the largest amplitude of one run in 1000 (Rayleigh, two degrees of")
    print("freedom per pair)")
    for ways in ways_list:
        variant = Variant(name, [(1, 0)], [1.0], True)
        _, _, spectra, skew, _ = analyse_variant(variant, ways, model)
        variances = mode_variances(variant.weights, spectra, skew) * FRAMES / window
        gains = modal_loop_gains(variant, np.array([1.0, 0.0, 0.0]), ways, model)
        per_mode = loop_noise_variance(gains, init, floor, beta_k, tracked)[-1] * gains**2 * variances
        total = 2.0 / (ways - 1) * per_mode.sum()
        print(f"  K = {ways:2d}: eq. (15) RMSE {np.sqrt(total):.5f} Ts")
        for pair in range(1, ways // 2 + 1):
            modes = [pair - 1] if 2 * pair == ways else [pair - 1, ways - pair - 1]
            power = per_mode[modes].sum()
            amplitude = np.sqrt(power / ways)
            print(
                f"    pair {pair:2d}: amplitude {amplitude:.5f}, share {2.0 / (ways - 1) * power / total:.3f}, "
                f"one in 1000 {amplitude * np.sqrt(np.log(1000.0)):.5f}"
            )
        spread = seed_spread(per_mode, ways)
        print(f"    eq. (15) relative to channel 0, RMS over a set of seeds, 5%, 50% and 95% points of {SPREAD_SETS} sets: "
              + "; ".join(f"{count} seeds " + ", ".join(f"{value:.5f}" for value in points) for count, points in spread))
        largest, span, bow = ring_rounding(ways)
        settled = bow / gains[0] * 2.0**-20
        print(f"    integer ring solve against the exact one, LSB of y: largest deviation {largest:.1f}, mean pattern "
              f"{span:.1f} peak to peak and {bow:.1f} in pair 1, which the loop settles at {settled:.1e} Ts")
        check(settled < 0.01 * np.sqrt((per_mode[0] + per_mode[-1]) / ways), "ring solve rounding against pair 1")

    # Window-sum design as the block runs it
    # The block sums each window and updates from the first window in TRACK on about 90% of the
    # windows, about 340 updates within 2^17 frames. The closed loop runs it with ideal arithmetic.
    ways = loop_ways
    variant = Variant(name, [(1, 0)], [1.0], True)
    _, _, spectra, skew, _ = analyse_variant(variant, ways, model)
    variances = mode_variances(variant.weights, spectra, skew) * FRAMES / window
    gains = modal_loop_gains(variant, np.array([1.0, 0.0, 0.0]), ways, model)
    per_mode = loop_noise_variance(gains, init, floor, 1, MODE_LOOP_UPDATES)[-1] * gains**2 * variances
    with Pool(workers) as pool:
        errors = np.array(pool.map(window_loop_task, [(ways, MODE_LOOP_UPDATES, seed) for seed in range(MODE_LOOP_SEEDS)]))
    measured = np.sqrt(np.mean([mode_amplitudes(error) ** 2 for error in errors], 0))
    relative = np.sqrt(np.mean(((errors[:, 1:] - errors[:, :1]) ** 2).sum(1) / (ways - 1)))
    theory = [np.sqrt((per_mode[pair - 1] + per_mode[ways - pair - 1]) / ways) for pair in (1, 2, 3)]
    expected = np.sqrt(2.0 / (ways - 1) * per_mode.sum())
    print(f"  window sums, K = {ways}, {MODE_LOOP_UPDATES} updates from zero error: eq. (15) theory "
          f"{expected:.5f}, closed loop over {MODE_LOOP_SEEDS} seeds {relative:.5f}; "
          "pairs 1 to 3 theory " + ", ".join(f"{value:.5f}" for value in theory)
          + ", closed loop " + ", ".join(f"{value:.5f}" for value in measured[:3]))
    check(abs(relative / expected - 1.0) < MODE_LOOP_TOLERANCE, "window-sum closed loop far from its theory")
    print()


def seed_spread(per_mode, ways, counts=SPREAD_SEEDS, sets=SPREAD_SETS):
    """Points of the distribution of the RMS over a number of seeds of eq. (15), relative to channel 0, for
    independent Gaussian modes of the given variances. One mode pair dominates at K = 32, so few seeds
    spread widely."""
    rng = np.random.default_rng(SPREAD_RNG)
    draws = sets * max(counts)
    spectrum = np.zeros((draws, ways), complex)
    for mode in range(1, ways // 2 + 1):
        scale = np.sqrt(per_mode[mode - 1] * ways)
        if 2 * mode == ways:
            spectrum[:, mode] = scale * rng.standard_normal(draws)
        else:
            value = scale * (rng.standard_normal(draws) + 1j * rng.standard_normal(draws)) / np.sqrt(2.0)
            spectrum[:, mode] = value
            spectrum[:, ways - mode] = np.conj(value)
    error = np.real(np.fft.ifft(spectrum, axis=1))
    squares = ((error[:, 1:] - error[:, :1]) ** 2).sum(1) / (ways - 1)
    return [(count, np.quantile(np.sqrt(squares[: sets * count].reshape(sets, count).mean(1)), (0.05, 0.5, 0.95)))
            for count in counts]


# LOWEST FLOOR OF THE REGISTERS

REGISTER_ONE = 4096  # TRACK_WEIGHT and TRACK_FILTER, 12 fraction bits
REGISTER_LIMIT = 32767
BEST_BETA_K = range(4, 21)
BEST_WINDOW_LOG2 = range(8, 17)
BEST_SCALES = tuple(2.0 ** (np.arange(-8, 3) / 2))  # of the filter that flattens the Gaussian modal gains
BEST_GAIN_LIMIT = 2.0  # largest modal gain of any tone or the Gaussian input, as lag 1 has at TRACK_INIT 1
BEST_FLOORS = (12, 7)  # TRACK_FLOOR, reset and the largest that follows the drift test
BEST_INIT = 1  # TRACK_INIT


def register_values(values):
    codes = np.round(np.asarray(values) * REGISTER_ONE).astype(int)
    check(np.all(np.abs(codes) <= REGISTER_LIMIT), f"register value out of range: {codes}")
    return codes


def tracking_windows(window_log2):
    """Windows before tracking (settling and the passes) and in total, for 2^17 frames of windows 2^w."""
    pass_windows = max(1, (1 << LOOP_BLOCK_LOG2) >> window_log2) + 3
    return LOOP_SETTLED + LOOP_PASSES * pass_windows, FRAMES >> window_log2


def loop_rmse(gains, noise, start, init, floor, beta_k, window_log2, ways):
    """Eq. (15) RMSE at 2^17 frames: the loop's noise (per-mode variances over 2^17 frames) and the error of the
    last acquisition pass that the loop has not yet removed. None when the loop never updates."""
    before, total = tracking_windows(window_log2)
    windows = total - before
    if windows <= 0 or windows << window_log2 < 1 << min(beta_k + 2, 17):
        return None
    history = loop_noise_variance(gains, init, floor, beta_k, windows, window_log2)
    kept = mode_residual(gains, init, floor, beta_k, windows, window_log2)
    per_window = noise * (FRAMES >> window_log2)
    noise_part = 2.0 / (ways - 1) * (history[-1] * gains**2) @ per_window
    start_part = 2.0 / (ways - 1) * (kept**2) @ start
    return float(np.sqrt(noise_part + start_part)), float(np.sqrt(noise_part))


def best_setting_section():
    """Tone-safe weights of the six registers, the ring filter, BETA_K and EST_WINDOW with the lowest eq. (15) RMSE
    of the tracker at 2^17 frames, against the reset setting."""
    model = gaussian_model()
    kappa = -model.slope(1.0) / model.msd()
    print("Lowest floor of the registers: eq. (15) RMSE in Ts at 2^17 frames on Gaussian input flat to 0.2 fs.")
    print("Floor of the estimator over all frames; tracker at TRACK_INIT 1 and TRACK_FLOOR 12 (and 7), from the")
    print("loop's noise and the error of the last 2^13-frame pass that the loop has left")
    for ways in WAYS:
        lag1 = Variant("lag 1", [(1, 0)], [1.0], True)
        _, _, lag1_spectra, lag1_skew, _ = analyse_variant(lag1, ways, model)
        start = kappa**2 * mode_variances(lag1.weights, lag1_spectra, lag1_skew) * FRAMES / (1 << LOOP_BLOCK_LOG2)

        searched = searched_variant("stencil lags 1-3 x 2, blind, tone-safe", 3, 2, True, ways, [model], True)
        evaluate_variant(searched, ways, model)
        weights = register_values(searched.weights)
        best = Variant("best", searched.elements, weights / REGISTER_ONE, True)
        evaluate_variant(best, ways, model)
        check(best.stable, f"K = {ways}: rounded weights lose the tone constraint")
        filter_taps = ring_taps(best, ways)

        candidates = [("reset", lag1, np.array([1.0, 0.0, 0.0]), (1.0,)), ("best", best, filter_taps, BEST_SCALES)]
        for label, variant, taps, scales in candidates:
            if variant is lag1:
                evaluate_variant(variant, ways, model)
            _, _, spectra, skew, _ = analyse_variant(variant, ways, model)
            noise = mode_variances(variant.weights, spectra, skew)
            results = []
            gains_of = {}
            for scale in scales:
                scaled = register_values(taps * scale) / REGISTER_ONE
                gains = modal_loop_gains(variant, scaled, ways, model)
                gains_of[",".join(str(value) for value in register_values(scaled))] = gains
                tones = np.array([modal_loop_gains(variant, scaled, ways, InputModel(freq=freq)) for freq in TONES])
                if max(gains.max(), tones.max()) > BEST_GAIN_LIMIT * 1.001:
                    continue
                for beta_k in (BEST_BETA_K if label == "best" else (12,)):
                    for window_log2 in (BEST_WINDOW_LOG2 if label == "best" else (8,)):
                        figures = [
                            loop_rmse(gains, noise, start, BEST_INIT, floor, beta_k, window_log2, ways)
                            for floor in BEST_FLOORS
                        ]
                        if figures[0] is None:
                            continue
                        results.append((figures[0][0], figures, scaled, beta_k, window_log2, tones.min(), tones.max()))
            weight_text = ",".join(str(value) for value in register_values(variant.weights))
            if len(weight_text.split(",")) == 1:
                weight_text += ",0,0,0,0,0"
            for index, floor in enumerate(BEST_FLOORS):
                _, figures, scaled, beta_k, window_log2, low, high = min(results, key=lambda row: row[1][index][0])
                filter_text = ",".join(str(value) for value in register_values(scaled))
                gains = gains_of[filter_text]
                print(
                    f"  K = {ways:2d}, {label}, TRACK_FLOOR {floor}: floor {variant.theory[ways]:.5f}, "
                    f"tracker {figures[index][0]:.5f} (noise {figures[index][1]:.5f}); +WEIGHTS={weight_text} "
                    f"+FILTER={filter_text} +BETA_K={beta_k} +EST_W={window_log2}; modal gain Gaussian "
                    f"{gains.min():.3f} to {gains.max():.3f}, tones {low:.3f} to {high:.3f}"
                )
                if label != "best":
                    continue
                lowest = {}
                for row in sorted(results, key=lambda row: row[1][index][0]):
                    lowest.setdefault((row[3], row[4]), row)
                for window_log2 in BEST_WINDOW_LOG2[:2]:
                    cells = [
                        f"{beta_k}: {lowest[(beta_k, window_log2)][1][index][0]:.5f}"
                        for beta_k in BEST_BETA_K
                        if (beta_k, window_log2) in lowest
                    ]
                    print(f"    EST_W {window_log2}, best filter scale, BETA_K " + ", ".join(cells))
    print()


def odd_bin(freq, points=8192):
    return (int(np.floor(freq * points + 0.5)) | 1) / points


def tone_window(freq, phase, first, skews, fine):
    """Corrected tone frames first - 1 to first + count - 1 (the first one is context), with the skews and fine
    corrections given per frame (rows first - 2 to first + count)."""
    frames, ways = skews.shape
    index = np.arange(first - 2, first - 2 + frames)[:, None]
    instants = index * ways + np.arange(ways)[None, :] + skews
    values = TONE_AMPLITUDE * np.sin(2 * np.pi * freq * instants + phase)
    stream = values.ravel()[ways - D_REACH : frames * ways - ways + D_REACH]
    corrected = skew_correct(stream, fine[1:-1].ravel())
    return corrected.reshape(frames - 2, ways)


def image_spur(residual, freq):
    """Worst interleaving image of a tone from the sampling errors left, dBc."""
    ways = len(residual)
    spectrum = np.abs(np.fft.fft(residual - residual.mean()))[1:]
    return 20 * np.log10(max(2 * np.pi * freq * spectrum.max() / ways, 1e-12))


def tone_tracking(ways, freq, seed, step_error, settings):
    """Blind calibration of one group on a tone, gains and offsets known: settling, acquisition passes split into trim
    codes and fine skews with a wrong true step, then the lag-1 tracker of the specification with its gain schedule,
    tracking events and landings, which keep C. Returns the final sampling errors and counts."""
    init, floor, beta_k = settings
    lanes = LOOP_LANES[ways]
    window = 1 << LOOP_WINDOW_LOG2
    rng = np.random.default_rng([seed, ways])
    skews = rng.uniform(-0.06, 0.06, ways)
    phase = rng.uniform(0.0, 2 * np.pi)
    step_true = STEP_NOMINAL * (1.0 + step_error * rng.choice([-1.0, 1.0], ways) * rng.uniform(0.5, 1.0, ways))
    step_true[0] = STEP_NOMINAL * (1.0 + step_error)
    code = np.zeros(ways)
    fine = np.zeros(ways)

    def effective():
        return skews - code * step_true

    # SETTLING AND ACQUISITION
    slot = LOOP_SETTLED * window
    for _ in range(LOOP_PASSES):
        count = 1 << LOOP_BLOCK_LOG2
        slot += 2 * window
        rows = count + 3
        data = tone_window(freq, phase, slot, np.tile(effective(), (rows, 1)), np.tile(fine, (rows, 1)))
        estimate, _ = solve_skews(pair_squares(data).mean(0), 0.0)
        slot += count + window
        target = fine + estimate
        moves = np.sign(target) * np.floor((np.abs(target) + STEP_NOMINAL / 2) / STEP_NOMINAL)
        moves[0] = 0.0
        moved = np.clip(code + moves, -64, 63) - code
        fine = np.where(np.arange(ways) == 0, fine, np.clip(target - moved * STEP_NOMINAL, -SKEW_LIMIT, SKEW_LIMIT))
        code = code + moved
    slot = (slot // window + 1) * window
    start_error = effective() - fine

    # TRACKING
    hold_slots = 1 << min(beta_k + 2, 17)
    beta = 2.0**-beta_k
    msd = np.zeros(ways)
    seen = 0
    updates = 0
    events = 0
    changes = []  # (slot, new codes or None, new fine skews)
    while slot + window <= FRAMES:
        eff_rows = np.tile(effective(), (window + 3, 1))
        fine_rows = np.tile(fine, (window + 3, 1))
        due = sorted((change for change in changes if change[0] < slot + window), key=lambda change: change[0])
        changes = [change for change in changes if change[0] >= slot + window]
        for when, new_code, new_fine in due:
            if new_code is not None:
                code = new_code
            fine = new_fine
            eff_rows[when - slot + 2 :] = effective()
            fine_rows[when - slot + 2 :] = fine
        squares = pair_squares(tone_window(freq, phase, slot, eff_rows, fine_rows))
        msd = recursive_mean(squares, beta, msd)
        seen = min(seen + window, 1 << 17)
        last = slot + window - 1
        slot += window
        pending = any(change[1] is not None and change[0] > last + 48 for change in changes)
        if seen < hold_slots or pending:
            continue

        # update on the window's committed state, written back at E + 160 + 2M
        error = (msd - np.roll(msd, -1)) / msd.mean()
        shift = schedule_shift(updates, init, floor)
        updated = np.clip(fine + 2.0**-shift * ring_solve(error) - fine.mean() / 16.0, -SKEW_LIMIT, SKEW_LIMIT)
        updates += 1
        changes.append((last + 160 + 2 * lanes, None, updated))

        # tracking event, landing at request + TRIM_PREP + settling
        move = np.where(np.abs(updated) > TRIM_THRESHOLD, np.sign(updated), 0.0)
        move[0] = 0.0
        move[(code + move > 63) | (code + move < -64)] = 0.0
        if np.any(move):
            events += 1
            new_code = np.clip(code + move, -64, 63)
            changes.append((last + 168 + 4 * lanes, new_code, updated - (new_code - code) * STEP_NOMINAL))
    residual = effective() - fine
    return start_error, residual, updates, events


def tone_tracking_task(arguments):
    ways, freq, seed, step_error, settings = arguments
    return arguments, tone_tracking(ways, freq, seed, step_error, settings)


def mode_amplitudes(residual):
    """RMS over the channels of each spatial mode of a skew pattern, modes 1 to K/2."""
    ways = len(residual)
    spectrum = np.abs(np.fft.fft(residual - residual.mean())) / ways
    folded = spectrum[1 : ways // 2 + 1] * np.sqrt(2.0)
    folded[-1] /= np.sqrt(2.0)
    return folded


def loop_tone_section(workers, ways_list=(32, 16, 8, 4)):
    """Design review row C1: the lag-1 tracker in closed loop on tones 0.22 to 0.24 fs with the trim step 20% off."""
    print(f"Tracking loop on tones, {len(LOOP_SEEDS)} seeds of +-0.06 Ts skews, gains and offsets known, no noise,")
    print("true steps off by up to the given error (seed-dependent sign, half to full size), step learning off")
    tasks = [
        (ways, odd_bin(freq), seed, error, settings)
        for ways in ways_list
        for freq in LOOP_TONES
        for error in LOOP_STEP_ERRORS
        for settings in LOOP_SETTINGS.values()
        for seed in LOOP_SEEDS
    ]
    with Pool(workers) as pool:
        outputs = pool.map(tone_tracking_task, tasks)
    table = {}
    for (ways, freq, seed, error, settings), (start, residual, updates, events) in outputs:
        zero = np.zeros(ways)
        table.setdefault((ways, settings), []).append(
            (
                image_spur(residual, freq),
                image_spur(start, freq),
                relative_rmse(residual, zero),
                relative_rmse(start, zero),
                updates,
                events,
                mode_amplitudes(start),
                mode_amplitudes(residual),
                freq,
                seed,
                error,
            )
        )
    names = {value: key for key, value in LOOP_SETTINGS.items()}
    for (ways, settings), rows in sorted(table.items()):
        spurs = np.array([row[0] for row in rows])
        worst = rows[int(np.argmax(spurs))]
        start_modes = np.sqrt(np.mean([row[6] ** 2 for row in rows], 0))
        end_modes = np.sqrt(np.mean([row[7] ** 2 for row in rows], 0))
        start_rms = np.sqrt(np.mean([row[3] ** 2 for row in rows]))
        end_rms = np.sqrt(np.mean([row[2] ** 2 for row in rows]))
        print(
            f"  K = {ways:2d}, {names[settings]} (TRACK_GAIN {settings[0]}/{settings[1]}, BETA_K {settings[2]}): "
            f"worst image {spurs.max():.1f} dBc (tone {worst[8]:.4f} fs, seed {worst[9]}, "
            f"step error {worst[10]:+.1f}), {np.sum(spurs > -70.0)} of {len(rows)} above -70 dBc; at tracking start "
            f"{np.max([row[1] for row in rows]):.1f} dBc; RMS error {start_rms:.5f} -> {end_rms:.5f} Ts; "
            f"updates {min(row[4] for row in rows)} to {max(row[4] for row in rows)}, "
            f"events {min(row[5] for row in rows)} to {max(row[5] for row in rows)}"
        )
        kept = end_modes / np.maximum(start_modes, 1e-12)
        print("    error kept per spatial mode 1 to K/2: " + " ".join(f"{value:.2f}" for value in kept))
    print()


# SANITY CHECK


def sanity_section(model, ways=QUICK_WAYS, frames=QUICK_FRAMES, seeds=SEEDS_QUICK):
    """One pass of eq. (13) on short runs, against the theory mean and spread."""
    print(f"Sanity check: eq. (13), one pass, K = {ways}, {frames} frames, {len(seeds)} seeds")
    kappa = -model.slope(1.0) / model.msd()
    for blind in (False, True):
        variant = Variant("lag 1", [(1, 0)], [1.0], blind)
        _, _, spectra, skew, _ = analyse_variant(variant, ways, model, frames)
        covariance = kappa**2 * relative_covariance(mode_variances(variant.weights, spectra, skew), ways)
        expected = []
        spread = []
        measured = []
        for seed in seeds:
            case = make_case(ways, frames, seed)
            codes = case["codes"][1 : frames + 2]
            data = equalized_correction(codes) if blind else ideal_correction(codes, case)
            estimate, clamps = solve_skews(pair_squares(data).mean(0), case["sigma2"])
            check(clamps == 0, "eq. (13) clamped on Gaussian input")
            measured.append(relative_rmse(estimate, case["skews"]) ** 2)

            spacing = 1.0 + case["skews"] - np.roll(case["skews"], 1)
            mean_msd = 2.0 * (model.corr_at(0.0) - model.corr_at(spacing)) + 2.0 * model.floor
            bias = solve_skews(mean_msd, model.floor)[0] - (case["skews"] - case["skews"][0])
            bias = np.delete(bias, 0)
            expected.append((bias @ bias + np.trace(covariance)) / (ways - 1))
            spread.append((2 * np.trace(covariance @ covariance) + 4 * bias @ covariance @ bias) / (ways - 1) ** 2)
        mean_measured = float(np.mean(measured))
        mean_expected = float(np.mean(expected))
        sigma = float(np.sqrt(np.sum(spread)) / len(seeds))
        label = "blind gains" if blind else "gains known"
        print(
            f"  {label}: RMSE {np.sqrt(mean_measured):.5f} Ts, theory {np.sqrt(mean_expected):.5f} Ts "
            f"(MSE {mean_measured:.3e} against {mean_expected:.3e} +- {sigma:.1e})"
        )
        check(
            abs(mean_measured - mean_expected) <= 4 * sigma,
            f"{label}: MSE {mean_measured:.3e} is more than 4 sigma from theory {mean_expected:.3e}",
        )
    print()


# VERDICT


def verdict_section(fixed, searched, measured, recommended_name):
    print(f"Against the target of {TARGET} Ts at 2^17 frames")
    candidates = {}
    for name, per_way in searched.items():
        if all(variant.stable for variant in per_way.values()) and per_way[WAYS[0]].blind:
            candidates[name] = {ways: per_way[ways].theory[ways] for ways in WAYS}
    candidates["lag 1, blind"] = fixed["lag 1, blind"].theory
    misses = []
    for ways in WAYS:
        best_name = min(candidates, key=lambda name: candidates[name][ways])
        best = candidates[best_name][ways]
        chosen = searched[recommended_name][ways].theory[ways]
        tracker = measured.get("tracker " + recommended_name + ", ring and FIR update, gain loop", {}).get(ways)
        status = "met" if best <= TARGET else "MISSED"
        print(
            f"  K = {ways:2d}: {status}. Best tone-safe blind estimator {best:.5f} ({best_name}), "
            f"recommended {chosen:.5f}, its tracker measured {tracker:.5f}"
        )
        if best > TARGET:
            misses.append(f"K = {ways}: best {best:.5f} Ts ({best_name}) against {TARGET} Ts")
    for miss in misses:
        print("  target missed, " + miss)
    print()
    return misses


# MAIN


def main():
    parser = argparse.ArgumentParser(description="NumPy model of the blind skew estimator.")
    parser.add_argument("--quick", action="store_true", help="Experiment 1 and a short RMSE check only")
    parser.add_argument("--workers", type=int, default=min(8, os.cpu_count() or 1))
    parser.add_argument("--loop", action="store_true", help="the tracking loop sections only")
    parser.add_argument("--floor", action="store_true", help="the tracker floor section only")
    parser.add_argument("--best", action="store_true", help="the lowest floor of the tracker registers only")
    parser.add_argument("--modes", action="store_true", help="the reset tracker per spatial mode only")
    args = parser.parse_args()
    start = time.time()
    try:
        if args.best:
            best_setting_section()
            print(f"passed in {time.time() - start:.1f} s")
            return 0
        if args.modes:
            tracker_mode_section(workers=args.workers)
            print(f"passed in {time.time() - start:.1f} s")
            return 0
        if args.floor:
            tracker_floor_section()
            print(f"passed in {time.time() - start:.1f} s")
            return 0
        if args.loop:
            loop_gain_section()
            loop_tone_section(args.workers)
            print(f"passed in {time.time() - start:.1f} s")
            return 0
        experiment1()
        model = gaussian_model()
        sanity_section(model)
        if not args.quick:
            recommended_name = "stencil lags 1-3 x 2, blind, tone-safe"
            fixed, searched = theory_section(model)
            robustness_section(searched, [recommended_name, recommended_name + ", robust"])
            measured = monte_carlo_section(fixed, searched, recommended_name, model, args.workers)
            verdict_section(fixed, searched, measured, recommended_name)
            loop_gain_section()
            tracker_floor_section()
            tracker_mode_section(workers=args.workers)
            best_setting_section()
            loop_tone_section(args.workers)
    except CheckError as error:
        print(f"FAILED: {error}", file=sys.stderr)
        return 1
    print(f"passed in {time.time() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
