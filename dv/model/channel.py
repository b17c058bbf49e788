"""Test channels: AWGN, carrier and timing offsets, Clarke fading."""

from dataclasses import dataclass

import numpy as np

from . import burst as tx
from . import gmsk


def esn0_from_ebn0(ebn0_db, info_bits, symbols):
    """Es/N0 in dB for an Eb/N0 in dB when info_bits are carried by symbols."""
    return ebn0_db + 10 * np.log10(info_bits / symbols)


def noise_variance(esn0_db, amplitude=1.0, sps=gmsk.SPS):
    """Complex noise variance per sample for signal amplitude and Es/N0 at sps samples per symbol."""
    return sps * amplitude ** 2 / 10 ** (esn0_db / 10)


def awgn(x, esn0_db, rng, amplitude=1.0, sps=gmsk.SPS):
    """Add complex white Gaussian noise at the given Es/N0."""
    sigma = np.sqrt(noise_variance(esn0_db, amplitude, sps) / 2)
    x = np.asarray(x, dtype=complex)
    return x + sigma * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape))


def doppler_filter(doppler, size=None, taps=None, amplitude_response=True):
    """FIR Doppler filter of the Clarke generator.

    The steps follow Appendix B of the thesis "Reduced-Complexity Coded GMSK
    Systems Using Iterative Decoding".

    doppler is the maximum Doppler shift as a fraction of the sampling rate.
    The size-point spectrum S(k) = 1/(pi*fm*sqrt(1 - (f/fm)^2)) is sampled at
    f = k/size, its two edge points are extrapolated linearly from their two
    inner neighbours, and the impulse response is its inverse FFT, centred,
    cut to taps and scaled to unit energy. With amplitude_response the filter
    uses sqrt(S) so that the output spectrum is S itself.
    """
    if size is None:
        size = 1 << int(np.ceil(np.log2(max(1024, 64 / doppler))))
    edge = int(np.floor(doppler * size))
    assert edge >= 3, "Doppler spread too small for the spectrum size"
    k = np.arange(-(size // 2), size // 2)
    f = k / size
    spectrum = np.zeros(size)
    inner = np.abs(k) < edge
    spectrum[inner] = 1 / (np.pi * doppler * np.sqrt(1 - (f[inner] / doppler) ** 2))
    for sign in (1, -1):
        at = size // 2 + sign * edge
        spectrum[at] = 2 * spectrum[at - sign] - spectrum[at - 2 * sign]
    if amplitude_response:
        spectrum = np.sqrt(spectrum)
    response = np.real(np.fft.fftshift(np.fft.ifft(np.fft.ifftshift(spectrum))))
    if taps is not None:
        centre = size // 2
        response = response[centre - taps // 2:centre - taps // 2 + taps]
    return response / np.sqrt(np.sum(response ** 2))


def clarke_fading(num_samples, doppler, rng, taps=None, size=None):
    """Complex fade of unit mean power; its magnitude is the Rayleigh fade amplitude."""
    # Import scipy.signal only here, because loading it takes about 2 s and
    # every simulation that imports this module would pay for it
    from scipy.signal import fftconvolve

    response = doppler_filter(doppler, size, taps)
    extra = len(response)
    in_phase = rng.standard_normal(num_samples + extra) * np.sqrt(0.5)
    quadrature = rng.standard_normal(num_samples + extra) * np.sqrt(0.5)
    fade = (fftconvolve(in_phase, response, mode="valid")
            + 1j * fftconvolve(quadrature, response, mode="valid"))
    return fade[:num_samples]


@dataclass
class Impairments:
    """Channel truth for one burst.

    delay is the burst start in samples of the received stream (any real
    value). phase is the carrier phase in radians at the burst start, freq the
    carrier offset in cycles per symbol and rate its drift in cycles per
    symbol squared, both counted from the burst start. clock is the relative
    offset of the transmitter's symbol clock (1e-4 for +100 ppm), so the burst
    waveform is taken at t·(1 + clock) and a burst of N symbols lasts
    N/(1 + clock) symbols of the receiver. The carrier terms stay on the
    receiver's time.
    """

    delay: float = 0.0
    phase: float = 0.0
    freq: float = 0.0
    rate: float = 0.0
    amplitude: float = 1.0
    esn0_db: float = None
    doppler: float = None
    fade_taps: int = None
    clock: float = 0.0

    def carrier(self, t):
        return np.exp(1j * (self.phase + 2 * np.pi * (self.freq * t + 0.5 * self.rate * t * t)))


def random_impairments(rng, max_freq=0.02, max_rate=0.0, delay_range=(16.0, 48.0), **kwargs):
    """Random timing, phase, frequency and rate within the given ranges."""
    return Impairments(delay=rng.uniform(*delay_range), phase=rng.uniform(-np.pi, np.pi),
                       freq=rng.uniform(-max_freq, max_freq), rate=rng.uniform(-max_rate, max_rate),
                       **kwargs)


def receive(burst, num_samples, impairments, rng, sps=gmsk.SPS, fade=None):
    """Complex received samples of one channel, the burst placed per impairments.

    Returns the samples and the complex fade applied to each (ones without
    fading). The noise covers every sample, before and after the burst.
    """
    k = np.arange(num_samples)
    t = (k - impairments.delay) / sps
    signal = tx.waveform(burst, t * (1 + impairments.clock)) * impairments.carrier(t) * impairments.amplitude
    if fade is None:
        if impairments.doppler is not None:
            fade = clarke_fading(num_samples, impairments.doppler, rng, impairments.fade_taps)
        else:
            fade = np.ones(num_samples, dtype=complex)
    signal = signal * fade
    if impairments.esn0_db is not None:
        signal = awgn(signal, impairments.esn0_db, rng, impairments.amplitude, sps)
    return signal, fade


def received_iq(burst, num_samples, impairments, rng, level, sps=gmsk.SPS):
    """12-bit I and Q samples of one channel; level is the LSB count of unit amplitude."""
    signal, _ = receive(burst, num_samples, impairments, rng, sps)
    return tx.quantize_iq(signal, level)
