"""Model self-tests: the per-burst gain of fol_sync against the specification's rule."""

import math

import numpy as np

from model import frontend

# The level field of the record is 12 bits wide
LEVEL_CODES = range(1 << 12)

# A level estimate follows magnitudes clamped to 2,047, so it never exceeds them
LEVEL_MAX = 2047

# Smallest level estimate with a gain of its own, and the largest gain
LEVEL_FLOOR = 16
GAIN_MAX = 27.25

# Bounds of gain times level estimate from the floor up
GAIN_LEVEL_RANGE = (436, 491)

SAMPLES_PER_CODE = 3

def table_entry(f):
    """T(f) = round(3712 / (17 + 2f)), by integer arithmetic with ties away from zero."""
    return (2 * 3712 + 17 + 2 * f) // (2 * (17 + 2 * f))


def gain_of(level):
    """(T, e) for a level estimate, written from the words of the rule."""
    clamped = max(level, LEVEL_FLOOR)
    lead = clamped.bit_length() - 1
    f = (clamped >> (lead - 3)) & 0b111
    return table_entry(f), 8 - lead


def gain_value(level):
    t, e = gain_of(level)
    return t * 2.0 ** e / 128


def nco(index):
    """COS and SIN of a phase index, rounded to 16,383 full scale."""
    angle = 2 * math.pi * index / 256
    return math.floor(16383 * math.cos(angle) + 0.5), math.floor(16383 * math.sin(angle) + 0.5)


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def derotate(sample, index, level):
    """The derotated sample of fol_sync's step 2, from the rule's words."""
    t, e = gain_of(level)
    cos_value, sin_value = nco(index)
    c = (cos_value * t + 64) >> 7
    s = (sin_value * t + 64) >> 7
    r = 16 - e
    x_i, x_q = sample
    half = 1 << (r - 1)
    return (saturate((x_i * c + x_q * s + half) >> r, 10), saturate((x_q * c - x_i * s + half) >> r, 10))


def track_record(level, phase):
    """A record in track mode with the given level estimate and NCO phase, and no error term pending."""
    sync = frontend.SYNC_SLICE.pack({"marker": 1, "phase": phase, "pos": frontend.INTERP_ONE})
    view = frontend.with_sync_slice(0, sync)
    return frontend.make_rec({"mode": frontend.MODE_TRACK, "level": level}, view)


def newest_derotated(rec):
    st = frontend.SYNC_SLICE.unpack(frontend.sync_slice(frontend.rec_view(rec)))
    return frontend.unpack_iq10(st["h1"])


def test_table_from_formula():
    """The rule's formula gives the table the specification prints."""
    table = [table_entry(f) for f in range(8)]
    print(f"gain: T(f) = {table}", flush=True)
    assert table == [218, 195, 177, 161, 148, 137, 128, 120]
    assert table == [int(math.floor(3712 / (17 + 2 * f) + 0.5)) for f in range(8)]


def test_model_gain_every_level_code():
    """The model's gain equals the rule's for every code of the 12-bit level field."""
    differ = []
    for level in LEVEL_CODES:
        want = gain_of(level)
        seen = tuple(frontend.sync_gain(level))
        if seen != want:
            differ.append((level, seen, want))
    print(f"gain: {len(LEVEL_CODES) - len(differ)} of {len(LEVEL_CODES)} level codes agree", flush=True)
    assert not differ, f"{len(differ)} level codes differ (level, model, rule), first {differ[:8]}"


def test_gain_range():
    """Gain times level lies within the specification's bounds from the floor up, and the gain stops at 27.25 below it."""
    products = [gain_value(level) * level for level in range(LEVEL_FLOOR, LEVEL_MAX + 1)]
    print(f"gain: G*L from {min(products):.2f} to {max(products):.2f} for L = {LEVEL_FLOOR} to {LEVEL_MAX}",
          flush=True)
    assert GAIN_LEVEL_RANGE[0] <= min(products) and max(products) <= GAIN_LEVEL_RANGE[1]
    assert all(gain_value(level) == GAIN_MAX for level in range(LEVEL_FLOOR + 1))
    assert gain_of(464) == (128, 0)


def test_model_derotation_every_level_code():
    """fol_sync's derotation in the model equals the rule's for random samples and phases at every level code."""
    rng = np.random.default_rng(7)
    cfg = frontend.Config()
    checked = 0
    differ = []
    for level in LEVEL_CODES:
        for _ in range(SAMPLES_PER_CODE):
            sample = (int(rng.integers(-2048, 2048)), int(rng.integers(-2048, 2048)))
            phase = int(rng.integers(0, 1 << 24))
            tok = frontend.Token(valid=1, sample=sample, rec=track_record(level, phase))
            seen = newest_derotated(frontend.sync_step(tok, cfg).rec)
            want = derotate(sample, phase >> 16, level)
            checked += 1
            if seen != want:
                differ.append((level, sample, phase >> 16, seen, want))
    print(f"gain: {checked - len(differ)} of {checked} derotated samples agree", flush=True)
    assert not differ, f"{len(differ)} derotated samples differ (level, sample, index, model, rule), first {differ[:4]}"
