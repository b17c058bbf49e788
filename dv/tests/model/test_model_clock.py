"""Model self-tests: symbol-clock offset"""

import numpy as np
import pytest
from scipy.optimize import minimize_scalar

from model import burst, channel, frontend, gmsk, records

SPS = gmsk.SPS
PPM = 1e-6
LONG_PROFILE = burst.with_profile(burst.DEFAULT_PROFILE, k=1024, f1=365, f2=522)

# Stretch of the burst on which each timing estimate is made, in symbols. The
# estimate weights the stretch by the waveform's slope, so it can stand for
# any time within it, and the tolerance is the drift over half the stretch.
WINDOW = 16


def timing_lead(samples, reference, delay, start):
    """How far ahead of the unshifted waveform the samples run, in symbols, over WINDOW symbols from start.

    The lead is the shift tau for which reference at t + tau best matches
    the samples at receiver time t.
    """
    k = np.arange(int(delay) + SPS * start, int(delay) + SPS * (start + WINDOW))
    t = (k - delay) / SPS

    def mismatch(tau):
        return float(np.sum(np.abs(samples[k] - burst.waveform(reference, t + tau)) ** 2))

    return minimize_scalar(mismatch, bounds=(-0.5, 0.5), method="bounded", options={"xatol": 1e-6}).x


def test_clock_default_is_zero():
    rng = np.random.default_rng(70)
    b = burst.random_burst(rng)
    impairments = channel.Impairments(delay=12.7, phase=0.3, freq=0.011)
    assert impairments.clock == 0.0
    samples, _ = channel.receive(b, 2 * len(b.alpha) + 40, impairments, rng)

    # Build the same stream from the waveform on the receiver's own time
    t = (np.arange(len(samples)) - 12.7) / SPS
    direct = burst.waveform(b, t) * np.exp(1j * (0.3 + 2 * np.pi * 0.011 * t))
    assert np.allclose(samples, direct, rtol=0, atol=1e-12)


@pytest.mark.parametrize("ppm", [100, -100])
def test_clock_drift_over_long_burst(ppm):
    rng = np.random.default_rng(71)
    clock = ppm * PPM
    b = burst.random_burst(rng, LONG_PROFILE)
    symbols = len(b.alpha)
    # Place the end so that the shortened or lengthened burst changes its last sample
    delay = 20.3 if ppm > 0 else 20.7
    samples, _ = channel.receive(b, int(delay) + SPS * symbols + 40, channel.Impairments(delay=delay, clock=clock),
                                 rng)

    # Measure the lead at the first and the last stretch of the burst
    first = timing_lead(samples, b, delay, 0)
    last_start = symbols - WINDOW - 4
    last = timing_lead(samples, b, delay, last_start)

    # Expect a lead of clock·t at receiver time t, taken at the middle of each stretch
    want_first = clock * WINDOW / 2
    want_last = clock * (last_start + WINDOW / 2)
    print(f"{ppm:+d} ppm over {symbols} symbols: lead {first:+.5f} symbol at the start (expected "
          f"{want_first:+.5f}), {last:+.5f} at the end (expected {want_last:+.5f})")
    tolerance = abs(clock) * WINDOW / 2
    assert abs(first - want_first) < tolerance
    assert abs(last - want_last) < tolerance
    assert 0.23 < abs(last - first) < 0.25

    # Expect the burst to end N/(1 + clock) symbols after its start
    nonzero = np.flatnonzero(np.abs(samples) > 0)
    end = delay + SPS * symbols / (1 + clock)
    print(f"last burst sample {nonzero[-1]}, burst ends at sample {end:.3f}")
    assert nonzero[0] == int(np.ceil(delay))
    assert nonzero[-1] == int(np.ceil(end)) - 1
    assert int(np.ceil(end)) != int(np.ceil(delay + SPS * symbols))


@pytest.mark.parametrize("fade_en", [True, False], ids=["default", "lean"])
@pytest.mark.parametrize("ppm", [100, -100])
def test_model_follows_clock_offset(ppm, fade_en):
    rng = np.random.default_rng(72)
    cfg = frontend.Config(prof=[[LONG_PROFILE, LONG_PROFILE] for _ in range(8)], fade_en=fade_en)
    b = burst.random_burst(rng, LONG_PROFILE)
    impairments = channel.Impairments(delay=90.4, phase=-1.2, freq=0.008, esn0_db=10.0, clock=ppm * PPM)
    samples, _ = channel.receive(b, 90 + SPS * len(b.alpha) + 40, impairments, rng)
    i_val, q_val = burst.quantize_iq(samples, 512)
    run = frontend.run_channel(0, list(zip(i_val.tolist(), q_val.tolist())), cfg)
    assert len(run.bursts) == 1
    spilled = run.bursts[0]

    # Check the spilled signs and the decoded payload
    errors = int(np.sum((np.asarray(spilled.llrs) >= 0) != (b.spilled_p > 0)))
    expected = records.expected_job(spilled.header, spilled.llrs)
    timing = frontend.parse_header(spilled.header)["timing"]
    print(f"{ppm:+d} ppm, fade {fade_en}: {errors} sign errors in {len(spilled.llrs)} LLRs, status "
          f"{expected.status}, {expected.status_fields['iterations']} iterations, header timing {timing} "
          f"(the clock alone gives {ppm * PPM * frontend.INTERP_ONE:+.0f})")
    assert errors < 0.02 * len(spilled.llrs)
    assert expected.status == records.STATUS_OK
    assert expected.payload == burst.bits_to_bytes(b.info)
