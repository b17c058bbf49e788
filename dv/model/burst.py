"""Burst transmitter."""

from dataclasses import dataclass, field, replace

import numpy as np

from . import gmsk

PREAMBLE_LEN = 32
GUARD_MIN = 8
MAX_SYMS = 2352
SAMPLE_W = 12

KIND_PREAMBLE = 0
KIND_LEAD = 1
KIND_DATA = 2
KIND_PILOT = 3
KIND_GUARD = 4

DEFAULT_PREAMBLE = 0x86ABBC11


@dataclass(frozen=True)
class Profile:
    """One burst profile, with the fields of prof_t; the defaults are the reset profile."""

    k: int = 64
    d: int = 32
    p: int = 4
    lead_len: int = 24
    lead_pat: int = 0x00B5A6C3
    pilot_pat: int = 0x6
    gen0: int = 0o23
    gen1: int = 0o35
    f1: int = 101
    f2: int = 42
    iter_limit: int = 6
    verify_thr: int = 0x4000

    @property
    def n(self):
        return 2 * (self.k + 20)

    @property
    def segments(self):
        return -(-self.n // self.d)

    @property
    def num_syms(self):
        return self.n + self.p * (self.segments - 1)


DEFAULT_PROFILE = Profile()


@dataclass
class Burst:
    """Everything the transmitter decided for one burst."""

    profile: Profile
    preamble: int
    info: np.ndarray
    u: np.ndarray
    coded: np.ndarray
    perm: np.ndarray
    alpha: np.ndarray
    p: np.ndarray
    kind: np.ndarray
    spill_start: int
    num_syms: int
    data_index: np.ndarray = field(repr=False)

    @property
    def spilled_p(self):
        return self.p[self.spill_start:self.spill_start + self.num_syms]

    @property
    def spilled_kind(self):
        return self.kind[self.spill_start:self.spill_start + self.num_syms]

    @property
    def start_state(self):
        lead_end = PREAMBLE_LEN + self.profile.lead_len
        return int(self.p[lead_end - 1] < 0) | (int(self.p[lead_end - 2] < 0) << 1)


def pattern_signs(pattern, length):
    """PAM signs of a pattern register: bit i is symbol i, 0 means +1."""
    return np.array([1 - 2 * ((pattern >> i) & 1) for i in range(length)], dtype=np.int64)


def bytes_to_bits(payload):
    """Information bits of a payload, u(8b) in bit 0 of byte b."""
    return np.array([(byte >> i) & 1 for byte in payload for i in range(8)], dtype=np.int64)


def bits_to_bytes(bits):
    bits = np.asarray(bits, dtype=np.int64)
    return bytes(int(sum(int(bits[8 * b + i]) << i for i in range(8))) for b in range(len(bits) // 8))


def crc16_register(bits, init=0xFFFF):
    """CRC-16 register after the bits, polynomial 0x1021."""
    c = init
    for u in bits:
        feedback = ((c >> 15) & 1) ^ int(u)
        c = (c << 1) & 0xFFFF
        if feedback:
            c ^= 0x1021
    return c


def crc16_bits(bits):
    """The 16 CRC bits appended after the information bits, c[15] first."""
    c = crc16_register(bits)
    return np.array([(c >> (15 - i)) & 1 for i in range(16)], dtype=np.int64)


def crc16_of_bytes(data):
    """CRC-16/IBM-3740 of a byte string, each byte fed MSB first."""
    bits = [(byte >> (7 - i)) & 1 for byte in data for i in range(8)]
    return crc16_register(bits)


def encoder_input(info):
    """Information bits followed by the CRC and four zero tail bits."""
    info = np.asarray(info, dtype=np.int64)
    return np.concatenate([info, crc16_bits(info), np.zeros(4, dtype=np.int64)])


def encode(u, gen0=0o23, gen1=0o35):
    """Rate-1/2 feed-forward encoding.

    The state is u(i-1)*8 + u(i-2)*4 + u(i-3)*2 + u(i-4). Returns the coded
    bits and the state after every input.
    """
    coded = np.zeros(2 * len(u), dtype=np.int64)
    states = np.zeros(len(u), dtype=np.int64)
    state = 0
    for i, bit in enumerate(u):
        register = (int(bit) << 4) | state
        coded[2 * i] = bin(register & gen0).count("1") & 1
        coded[2 * i + 1] = bin(register & gen1).count("1") & 1
        state = register >> 1
        states[i] = state
    return coded, states


def qpp_permutation(n, f1, f2):
    """pi(j) = (f1*j + f2*j^2) mod n for j = 0 .. n-1."""
    j = np.arange(n, dtype=np.int64)
    return (f1 * j + f2 * ((j * j) % n)) % n


def is_bijection(perm):
    n = len(perm)
    return bool(np.all((perm >= 0) & (perm < n)) and len(np.unique(perm)) == n)


def burst_layout(profile):
    """Kinds of the symbols from the first data symbol to the last."""
    kinds = []
    remaining = profile.n
    while remaining > 0:
        take = min(profile.d, remaining)
        kinds += [KIND_DATA] * take
        remaining -= take
        if remaining > 0:
            kinds += [KIND_PILOT] * profile.p
    return np.array(kinds, dtype=np.int64)


def build_burst(info, profile=DEFAULT_PROFILE, preamble=DEFAULT_PREAMBLE, guard_len=GUARD_MIN,
                guard_alpha=None):
    """Assemble the symbols of one burst.

    guard_alpha gives the guard's alpha values; by default they are all +1.
    """
    info = np.asarray(info, dtype=np.int64)
    assert len(info) == profile.k, "information length must equal K"
    assert guard_len >= GUARD_MIN

    u = encoder_input(info)
    coded, _ = encode(u, profile.gen0, profile.gen1)
    perm = qpp_permutation(profile.n, profile.f1, profile.f2)
    assert is_bijection(perm), "profile's interleaver is not a bijection"
    data = np.zeros(profile.n, dtype=np.int64)
    data[perm] = coded

    # Lay out the known and data symbols
    layout = burst_layout(profile)
    assert len(layout) <= MAX_SYMS
    kind = np.concatenate([
        np.full(PREAMBLE_LEN, KIND_PREAMBLE),
        np.full(profile.lead_len, KIND_LEAD),
        layout,
        np.full(guard_len, KIND_GUARD),
    ]).astype(np.int64)
    spill_start = PREAMBLE_LEN + profile.lead_len
    pilot_signs = pattern_signs(profile.pilot_pat, profile.p)
    known = {
        KIND_PREAMBLE: iter(pattern_signs(preamble, PREAMBLE_LEN)),
        KIND_LEAD: iter(pattern_signs(profile.lead_pat, profile.lead_len)),
    }
    guard = np.ones(guard_len, dtype=np.int64) if guard_alpha is None else np.asarray(guard_alpha)

    # Pick alpha so that p follows the patterns
    alpha = np.zeros(len(kind), dtype=np.int64)
    p = np.zeros(len(kind), dtype=np.int64)
    data_index = np.flatnonzero(kind == KIND_DATA)
    previous = 1
    data_pos = 0
    pilot_pos = 0
    guard_pos = 0
    for n, k in enumerate(kind):
        if k in known:
            p[n] = next(known[k])
            alpha[n] = p[n] * previous
        elif k == KIND_PILOT:
            p[n] = pilot_signs[pilot_pos % profile.p]
            pilot_pos += 1
            alpha[n] = p[n] * previous
        elif k == KIND_DATA:
            alpha[n] = 1 - 2 * data[data_pos]
            data_pos += 1
            p[n] = previous * alpha[n]
        else:
            alpha[n] = guard[guard_pos]
            guard_pos += 1
            p[n] = previous * alpha[n]
        previous = p[n]

    return Burst(profile=profile, preamble=preamble, info=info, u=u, coded=coded, perm=perm,
                 alpha=alpha, p=p, kind=kind, spill_start=spill_start, num_syms=len(layout),
                 data_index=data_index)


def random_burst(rng, profile=DEFAULT_PROFILE, **kwargs):
    info = rng.integers(0, 2, profile.k)
    return build_burst(info, profile, **kwargs)


def waveform(burst, t):
    """Unit-amplitude complex envelope at times t (symbols from the burst start), zero outside it."""
    t = np.asarray(t, dtype=float)
    inside = (t >= 0) & (t < len(burst.alpha))
    return np.where(inside, np.exp(1j * gmsk.gmsk_phase(burst.alpha, t)), 0.0)


def quantize_iq(x, level):
    """12-bit I and Q of x*level, rounded half away from zero and saturated."""
    x = np.asarray(x)
    return (gmsk.quantize_signed(np.real(x) * level, SAMPLE_W),
            gmsk.quantize_signed(np.imag(x) * level, SAMPLE_W))


def transmit(burst, level=512.0, sps=gmsk.SPS):
    """Noiseless quantized samples of a burst at t = k/sps, k = 0 .. sps*len - 1."""
    t = np.arange(sps * len(burst.alpha)) / sps
    return quantize_iq(waveform(burst, t), level)


def with_profile(profile=DEFAULT_PROFILE, **changes):
    return replace(profile, **changes)
