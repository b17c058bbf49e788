"""GMSK pulses and the Laurent main pulse.

Time is in symbols (T = 1) throughout. The transmitter starts its phase at 0 at
the start of the first preamble symbol (t = 0), and symbol i contributes the
frequency pulse g(t - i), which is non-zero on [0, L). The signal is
exp(j*phi(t)) with

    phi(t) = pi*h * sum_i alpha(i) * integral_0^t g(tau - i) dtau,

so every symbol advances the phase by exactly pi*h = pi/2 once its pulse has
passed. Samples are taken at t = k/2 for k = 0, 1, ... (two per symbol, the
first at the start of symbol 0). burst.quantize_iq maps the unit-amplitude
envelope to 12-bit two's-complement I and Q, with the LSB count of unit
amplitude (level) as its scale parameter.

The frequency pulse is the Gaussian-filtered rectangle of BT = 0.3, truncated
to L = 3 symbols and rescaled to unit area over [0, L), so that the phase
advance per symbol is exact.

The Laurent main pulse h0 follows Appendix A of the thesis "Reduced-Complexity
Coded GMSK Systems Using Iterative Decoding". It is built from the phase pulse
of the untruncated Gaussian pulse, held at 0 up to and including t = 0 and
at 1/2 from t = L on, so its cut-off tails are lumped into the ends. This keeps h0
symmetric and reproduces the ISI term of 0.057 Eb of section 3.3.1 ("Gray
coding" property of the Laurent PAM process). Building h0 from the rescaled
pulse instead gives 0.0548 Eb. The two versions of h0 differ by less than 0.5%
of the peak.

The Laurent PAM form of the signal is s(t) ~ sum_n j^(n+1)*p(n)*h0(t - n),
with p(n) = p(n-1)*alpha(n) and p(-1) = +1. h0 spans [0, L+1) and peaks at
t = 2 (sample 4 at two samples per symbol).
"""

import numpy as np
from scipy.special import erfc

BT = 0.3
L = 3
H = 0.5
SPS = 2

MF_TAPS = 16
COEF_W = 12
ACQ_HIST = 64
ACQ_REF_W = 4

_QUAD_STEP = 1.0 / 4096


def _q_func(x):
    return 0.5 * erfc(x / np.sqrt(2.0))


def _q_antiderivative(u, c):
    # integral of Q(c*u) du
    return u * _q_func(c * u) - np.exp(-0.5 * (c * u) ** 2) / (c * np.sqrt(2 * np.pi))


def _gauss_c(bt):
    return 2 * np.pi * bt / np.sqrt(np.log(2))


def frequency_pulse(t, bt=BT, length=L, rescale=True):
    """Frequency pulse g(t) on [0, length), zero elsewhere.

    With rescale the truncated pulse has unit area, otherwise it is the
    Gaussian-filtered unit rectangle cut at the truncation points.
    """
    t = np.asarray(t, dtype=float)
    c = _gauss_c(bt)
    u = t - length / 2
    g = _q_func(c * (u - 0.5)) - _q_func(c * (u + 0.5))
    g = np.where((t >= 0) & (t < length), g, 0.0)
    if rescale:
        g = g / _truncated_area(bt, length)
    return g


def _untruncated_integral(t, bt, length):
    # integral of the unit-area Gaussian-filtered rectangle from -length/2 to t
    c = _gauss_c(bt)

    def prim(u):
        return _q_antiderivative(u - 0.5, c) - _q_antiderivative(u + 0.5, c)

    return prim(np.asarray(t, dtype=float) - length / 2) - prim(-length / 2)


def _truncated_area(bt, length):
    return float(_untruncated_integral(length, bt, length))


def phase_pulse(t, bt=BT, length=L, rescale=True):
    """Phase pulse q(t), 0 before t = 0 and 1/2 from t = length on.

    With rescale, q is half the integral of the rescaled truncated pulse.
    Otherwise q follows the untruncated Gaussian pulse inside [0, length),
    with half of each cut-off tail added at the ends.
    """
    t = np.asarray(t, dtype=float)
    area = _truncated_area(bt, length)
    inside = 0.5 * _untruncated_integral(np.clip(t, 0, length), bt, length)
    if rescale:
        inside = inside / area
    else:
        inside = inside + 0.25 * (1 - area)
    below = t <= 0 if not rescale else t < 0
    return np.where(below, 0.0, np.where(t >= length, 0.5, inside))


def gmsk_phase(alpha, t, bt=BT, length=L, h=H):
    """Phase phi(t) of the GMSK signal for symbols alpha(0), alpha(1), ... at times t."""
    alpha = np.asarray(alpha, dtype=float)
    t = np.asarray(t, dtype=float)

    # Add the phase of every symbol whose pulse has passed
    settled = np.concatenate(([0.0], np.cumsum(alpha)))
    first_active = np.floor(t).astype(np.int64) - length + 1
    index_settled = np.clip(first_active, 0, len(alpha))
    phi = 2 * np.pi * h * 0.5 * settled[index_settled]

    # Add the symbols still inside their pulse
    for lag in range(length):
        index = first_active + lag
        valid = (index >= 0) & (index < len(alpha))
        a = np.where(valid, alpha[np.clip(index, 0, len(alpha) - 1)], 0.0)
        phi = phi + 2 * np.pi * h * a * np.where(valid, phase_pulse(t - index, bt, length), 0.0)
    return phi


def modulate(alpha, num_samples=None, t0=0.0, sps=SPS):
    """Complex baseband samples exp(j*phi) at t = t0 + k/sps."""
    if num_samples is None:
        num_samples = sps * len(alpha)
    t = t0 + np.arange(num_samples) / sps
    return np.exp(1j * gmsk_phase(alpha, t))


def laurent_h0(t, bt=BT, length=L, h=H, rescale=False):
    """Laurent main pulse h0(t) = prod_i S(t + i), non-zero on [0, length + 1)."""
    t = np.asarray(t, dtype=float)

    def s_func(x):
        first = np.sin(2 * np.pi * h * phase_pulse(x, bt, length, rescale))
        second = np.sin(np.pi * h - 2 * np.pi * h * phase_pulse(x - length, bt, length, rescale))
        out = np.where((x >= 0) & (x < length), first, 0.0)
        out = np.where((x >= length) & (x < 2 * length), second, out)
        return out / np.sin(np.pi * h)

    pulse = np.ones_like(t)
    for i in range(length):
        pulse = pulse * s_func(t + i)
    return pulse


def _fine_grid(length=L):
    return np.arange(0, (length + 1) / _QUAD_STEP + 1) * _QUAD_STEP


def _simpson(values, step):
    weights = np.ones(len(values))
    weights[1:-1:2] = 4
    weights[2:-1:2] = 2
    return float(np.dot(weights, values) * step / 3)


def pulse_correlation(lag, bt=BT, length=L, rescale=False):
    """Continuous-time correlation of h0 with itself delayed by lag symbols."""
    t = _fine_grid(length)
    return _simpson(laurent_h0(t, bt, length, rescale=rescale)
                    * laurent_h0(t - lag, bt, length, rescale=rescale), _QUAD_STEP)


def h0_energy(bt=BT, length=L, rescale=False):
    """Energy of h0, which is its share of the unit-power signal's energy per symbol."""
    return pulse_correlation(0, bt, length, rescale)


def isi_term(bt=BT, length=L, rescale=False):
    """The ISI term of the Gray-coding argument, in units of Eb (the energy of h0)."""
    return pulse_correlation(2, bt, length, rescale) / pulse_correlation(0, bt, length, rescale)


def h0_samples(sps=SPS, offset=0.0, bt=BT, length=L):
    """h0 at t = offset + k/sps for every k with the time inside [0, length + 1]."""
    count = int(np.floor((length + 1 - offset) * sps)) + 1
    t = offset + np.arange(count) / sps
    return laurent_h0(t, bt, length)


def quantize_signed(values, bits):
    """Round half away from zero and saturate to a signed two's-complement range."""
    values = np.asarray(values, dtype=float)
    rounded = np.sign(values) * np.floor(np.abs(values) + 0.5)
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return np.clip(rounded, low, high).astype(np.int64)


def mf_table(taps=MF_TAPS, peak=2047):
    """Default matched-filter coefficients c(k) = round(peak*h0(k/2 - 4)/h0(0)), h0 centred."""
    t = np.arange(taps) / SPS - taps / (2 * SPS) + (L + 1) / 2
    centre = laurent_h0(np.array([(L + 1) / 2]))[0]
    return [int(v) for v in quantize_signed(peak * laurent_h0(t) / centre, COEF_W)]


def acq_reference(preamble_signs, scale=7):
    """Preamble reference at t = k/2, k = 0 .. 63, as (re, im) pairs of 4-bit values.

    preamble_signs are the PAM signs p(0) .. p(31); alpha(0) = p(0) because p(-1) = +1.
    """
    p = np.asarray(preamble_signs)
    alpha = p * np.concatenate(([1], p[:-1]))
    x = modulate(alpha, ACQ_HIST)
    re = quantize_signed(x.real * scale, ACQ_REF_W)
    im = quantize_signed(x.imag * scale, ACQ_REF_W)
    return [(int(a), int(b)) for a, b in zip(re, im)]
