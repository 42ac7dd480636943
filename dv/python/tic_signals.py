import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

# INPUT FILTER
LOWPASS_TAPS = 193
LOWPASS_CUTOFF = 0.2  # fraction of fs, 6 dB point
LOWPASS_BETA = 8.6

# FRACTIONAL DELAY
DELAY_TAPS = 32
DELAY_BETA = 12.0

# CONVERTER
BITS = 12
GAUSSIAN_RMS = 360.0  # LSB, so a +2% gain and a 16 LSB offset clip about 3 times in 10^8 samples
SNR_DB = 60.0


def lowpass_taps(taps=LOWPASS_TAPS, cutoff=LOWPASS_CUTOFF, beta=LOWPASS_BETA):
    index = np.arange(taps) - (taps - 1) / 2
    coef = 2 * cutoff * np.sinc(2 * cutoff * index) * np.kaiser(taps, beta)
    return coef / coef.sum()


def delay_taps(delay, taps=DELAY_TAPS, beta=DELAY_BETA):
    """Offsets j and weights c_j with sum c_j s[t + j] = s(t + delay)."""
    whole = int(np.round(delay))
    offsets = np.arange(taps) - (taps // 2 - 1) + whole
    distance = offsets - delay
    half = taps / 2
    window = np.i0(beta * np.sqrt(np.clip(1 - (distance / half) ** 2, 0, None))) / np.i0(beta)
    return offsets, np.sinc(distance) * window


def delay_reach(skews, taps=DELAY_TAPS):
    whole = int(np.ceil(np.max(np.abs(skews)))) if len(skews) else 0
    return taps // 2 + whole


def gaussian_frames(channels, frames, skews, rng, rms=1.0, lowpass=None):
    """Band-limited Gaussian input sampled at instants (n K + m + skews[m]) Ts, shape (frames, channels)."""
    lowpass = lowpass_taps() if lowpass is None else lowpass
    reach = delay_reach(skews)
    length = channels * frames + 2 * reach
    white = rng.standard_normal(length + len(lowpass) - 1)
    stream = np.convolve(white, lowpass, "valid") * (rms / np.sqrt(np.sum(lowpass**2)))

    values = np.empty((frames, channels))
    for channel in range(channels):
        offsets, weights = delay_taps(skews[channel])
        start = reach + channel + offsets[0]
        windows = sliding_window_view(stream[start:], len(weights))[::channels][:frames]
        values[:, channel] = windows @ weights
    return values


def tone_frames(channels, frames, skews, freq, amplitude=1.0, phase=0.0):
    """Sine of frequency freq (fraction of fs) sampled at the skewed instants, shape (frames, channels)."""
    instants = np.arange(frames)[:, None] * channels + np.arange(channels)[None, :] + np.asarray(skews)[None, :]
    return amplitude * np.sin(2 * np.pi * freq * instants + phase)


def noise_rms_for_snr(signal_rms, snr_db=SNR_DB):
    """White noise added before quantization so that it and the quantization noise together give snr_db."""
    total = signal_rms**2 * 10 ** (-snr_db / 10)
    return np.sqrt(max(total - 1.0 / 12.0, 0.0))


def converter(values, gains, offsets, noise_rms, rng, bits=BITS):
    """Gain (1 + g), offset, noise, rounding and clipping of a sub-ADC, in LSB."""
    analog = values * (1.0 + np.asarray(gains))[None, :] + np.asarray(offsets)[None, :]
    analog = analog + noise_rms * rng.standard_normal(values.shape)
    codes = np.round(analog)
    low = -(2 ** (bits - 1))
    high = 2 ** (bits - 1) - 1
    clipped = (codes < low) | (codes > high)
    return np.clip(codes, low, high).astype(np.int64), clipped


def random_mismatch(channels, rng, skew=0.06, gain=0.02, offset=16.0):
    skews = rng.uniform(-skew, skew, channels)
    gains = rng.uniform(-gain, gain, channels)
    offsets = rng.uniform(-offset, offset, channels)
    return skews, gains, offsets
