"""Floating-point front end with ideal synchronization.

The received samples are derotated with the true carrier, premultiplied by
the conjugate of the true fade (the premultiply form of section 5.2.4 of the
thesis "Reduced-Complexity Coded GMSK Systems Using Iterative Decoding"),
brought onto the symbol grid with the true delay, and filtered with h0
sampled at two samples per symbol. The soft value of symbol n is

    y(n) = Re(j^-(n+1) * sum_m r(m/2) * h0(m/2 - n)),

which is R0*p(n) - R2*(p(n-2) + p(n+2)) plus noise. The log-likelihood of a p
sequence is then sum_n (L(n)/2)*p(n) + w(n)*p(n)*p(n-2) with the exact values
L(n) = 4*y(n)/sigma^2 and w(n) = 2*|f(n)|^2*R2/sigma^2, where sigma^2 is the
complex noise variance per sample and R0, R2 the correlations of the sampled
pulse.
"""

from dataclasses import dataclass

import numpy as np

from . import channel, gmsk


@dataclass
class FloatResult:
    y: np.ndarray
    llr: np.ndarray
    isi_weight: np.ndarray
    r0: float
    r2: float
    noise_var: float


def sampled_correlation(taps, lag_samples):
    taps = np.asarray(taps, dtype=float)
    if lag_samples == 0:
        return float(np.dot(taps, taps))
    return float(np.dot(taps[lag_samples:], taps[:-lag_samples]))


def fractional_shift(x, shift):
    """Delay x by shift samples (any real value) with a band-limited FFT shift."""
    size = len(x)
    freqs = np.fft.fftfreq(size)
    return np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * freqs * shift))


def align(samples, impairments, fade=None, sps=gmsk.SPS):
    """Samples on the burst's own grid t = m/sps, m = 0, 1, ..., carrier and fade removed.

    Also returns the fade on that grid.
    """
    samples = np.asarray(samples, dtype=complex)
    k = np.arange(len(samples))
    t = (k - impairments.delay) / sps
    clean = samples * np.conj(impairments.carrier(t)) / impairments.amplitude
    if fade is None:
        fade = np.ones(len(samples), dtype=complex)
    clean = clean * np.conj(fade)

    # Move the burst start onto sample 0
    whole = int(np.floor(impairments.delay))
    fraction = impairments.delay - whole
    if fraction != 0.0:
        clean = fractional_shift(clean, -fraction)
        fade = fractional_shift(fade, -fraction)
    return clean[whole:], fade[whole:]


def matched_filter(aligned, num_symbols, sps=gmsk.SPS):
    """Real soft values y(n) for symbols 0 .. num_symbols-1 of an aligned burst."""
    taps = gmsk.h0_samples(sps)
    span = len(taps)
    padded = np.concatenate([aligned, np.zeros(sps * num_symbols + span, dtype=complex)])
    n = np.arange(num_symbols)
    windows = padded[sps * n[:, None] + np.arange(span)[None, :]]
    z = windows @ taps
    rotation = (-1j) ** ((n + 1) % 4)
    return np.real(rotation * z)


def front_end(samples, burst, impairments, fade=None, noise_var=None, sps=gmsk.SPS):
    """Exact channel LLRs of the spilled symbols of a burst under ideal synchronization.

    noise_var is the complex noise variance per sample relative to the signal
    amplitude. It defaults to the one of impairments.esn0_db, or 1 when the
    burst is noiseless (the LLRs are then only meaningful in sign).
    """
    if noise_var is None:
        noise_var = 1.0 if impairments.esn0_db is None else channel.noise_variance(impairments.esn0_db, 1.0, sps)
    aligned, fade_grid = align(samples, impairments, fade, sps)
    total = burst.spill_start + burst.num_syms
    y_all = matched_filter(aligned, total, sps)

    taps = gmsk.h0_samples(sps)
    r0 = sampled_correlation(taps, 0)
    r2 = sampled_correlation(taps, 2 * sps)
    # Take each symbol's fade power at its pulse peak
    peak = np.clip(sps * np.arange(total) + 2 * sps, 0, len(fade_grid) - 1)
    symbol_fade = np.abs(fade_grid[peak]) ** 2

    span = slice(burst.spill_start, total)
    y = y_all[span]
    return FloatResult(y=y, llr=4 * y / noise_var, isi_weight=2 * symbol_fade[span] * r2 / noise_var,
                       r0=r0, r2=r2, noise_var=noise_var)
