"""fol_sync unit test and the fol_acq to fol_sync chain, against the model's stage functions."""

import math
import sys
from dataclasses import replace
from pathlib import Path

import cocotb
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "acq"))

import fe_unit  # noqa: E402
from common import runner  # noqa: E402
from model import frontend as fe  # noqa: E402
from model import gmsk  # noqa: E402

TIMEOUT_US = 4000
LEVEL = 512.0
AMPLITUDE = 512

# Level estimate of unit gain, so that the closed-loop cases see the input scale of a design without the gain
UNIT_GAIN_LEVEL = 464


def random_slice(rng):
    return fe.SYNC_SLICE.pack({
        "marker": 1,
        "sym_next": int(rng.integers(0, 2)),
        "phase": int(rng.integers(0, 1 << 24)),
        "freq": int(rng.integers(-(1 << 27), 1 << 27)),
        "rate": int(rng.integers(-2048, 2048)),
        "pos": int(rng.choice([rng.integers(0, 1 << 20), rng.integers(0, 3000),
                               rng.integers((1 << 19) - 3000, (1 << 19) + 3000)])),
        "trate": int(rng.integers(-2048, 2048)),
        "h1": int(rng.integers(0, 1 << 20)),
        "h2": int(rng.integers(0, 1 << 20)),
        "h3": int(rng.integers(0, 1 << 20)),
    })


def track_rec(slice_word, mode=fe.MODE_TRACK, **common):
    values = {"mode": mode, "hold": 1, "level": UNIT_GAIN_LEVEL}
    values.update(common)
    return fe.make_rec(values, fe.with_sync_slice(0, slice_word))


async def check_slot(drv, cfg, tok, label):
    want = fe.sync_step(tok, cfg)
    got = await drv.slot(tok)
    diff = fe_unit.token_diff(got, want)
    if diff:
        got_st = fe.SYNC_SLICE.unpack(fe.sync_slice(fe.rec_view(got.rec)))
        want_st = fe.SYNC_SLICE.unpack(fe.sync_slice(fe.rec_view(want.rec)))
        fields = {k: (got_st[k], want_st[k]) for k in got_st if got_st[k] != want_st[k]}
        assert not diff, f"{label}: fields {diff} differ, sync slice (got, model) {fields}"
    return got


def tone_err(value):
    """Carrier error of a derotated unmodulated carrier, in 2^-10 cycle."""
    angle = math.atan2(value[1], value[0]) / (2 * math.pi)
    return max(-512, min(511, int(round(angle * 1024))))


async def run_tone(drv, cfg, freqs, rec, label, observe=None):
    """Closed loop on a carrier whose frequency per sample is freqs[n]; the testbench plays fol_mf."""
    phase = 0.3
    for n, f in enumerate(freqs):
        phase += 2 * math.pi * f
        x = (int(round(AMPLITUDE * math.cos(phase))), int(round(AMPLITUDE * math.sin(phase))))
        tok = fe.sample_token(7, x[0], x[1], rec)
        got = await check_slot(drv, cfg, tok, f"{label} sample {n}")
        rec = got.rec
        strobed = [got.interp[k] for k in range(got.interp_cnt) if (got.interp_strobe >> k) & 1]
        if strobed:
            rec = fe.with_common(rec, err_carrier=tone_err(strobed[-1]), err_timing=0, err_valid=1)
        if observe:
            observe(n, got)
    return rec


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_random_states(dut):
    """Random states, samples, error terms and gains, including every clamp and wrap."""
    rng = np.random.default_rng(21)
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    counts = [0, 0, 0]
    for batch in range(8):
        cfg = replace(cfg, carrier_kp=int(rng.integers(0, 16)), carrier_ki=int(rng.integers(0, 16)),
                      carrier_kr=int(rng.integers(0, 16)), timing_kp=int(rng.integers(0, 16)),
                      timing_ki=int(rng.integers(0, 16)),
                      doppler_rate_max=int(rng.choice([0, 5, 700, 2047, 4000, 65535])))
        drv.set_cfg(cfg)
        for n in range(60):
            mode = int(rng.choice([fe.MODE_TRACK, fe.MODE_VERIFY, fe.MODE_TRACK, fe.MODE_SEARCH,
                                   fe.MODE_LEAD]))
            rec = track_rec(random_slice(rng), mode=mode, err_carrier=int(rng.integers(-512, 512)),
                            err_timing=int(rng.integers(-512, 512)), err_valid=int(rng.integers(0, 2)),
                            level=int(rng.integers(0, 2048)))
            tok = fe.sample_token(int(rng.integers(0, 128)), int(rng.integers(-2048, 2048)),
                                  int(rng.integers(-2048, 2048)), rec)
            tok.valid = int(rng.random() < 0.95)
            got = await check_slot(drv, cfg, tok, f"batch {batch} slot {n}")
            counts[got.interp_cnt] += 1
    dut._log.info("random states: interpolant counts 0/1/2 = %s", counts)
    assert counts[0] > 0 and counts[2] > 0 and counts[1] > 0


def gain_levels():
    """One level estimate for every gain step (T, e), and the levels under 16 that share the largest gain."""
    levels = {}
    for level in range(2048):
        levels.setdefault(fe.sync_gain(level), []).append(level)
    return levels


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_gain_steps(dut):
    """Every gain step of the level estimate, at random phases and samples from small to full scale."""
    rng = np.random.default_rng(24)
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    levels = gain_levels()
    saturated = 0
    for (table, exponent), members in sorted(levels.items(), key=lambda item: -item[0][1]):
        # Take both ends of the step and one level inside it
        picks = sorted({members[0], members[-1], int(rng.choice(members))})
        for level in picks:
            for n in range(4):
                scale = int(rng.choice([40, 300, 2047]))
                st = fe.SYNC_SLICE.unpack(random_slice(rng))
                rec = track_rec(fe.SYNC_SLICE.pack(st), level=level, err_valid=0)
                x = (int(rng.integers(-scale, scale + 1)), int(rng.integers(-scale - 1, scale + 1)))
                got = await check_slot(drv, cfg, fe.sample_token(3, x[0], x[1], rec),
                                       f"gain ({table}, {exponent}) level {level} case {n}")
                h1 = fe.unpack_iq10(fe.SYNC_SLICE.unpack(fe.sync_slice(fe.rec_view(got.rec)))["h1"])
                saturated += any(abs(part) >= 511 for part in h1)
        dut._log.info("gain step T = %d, e = %d: levels %d to %d checked", table, exponent, members[0], members[-1])

    # Drive full-scale corners at the largest gain, where the sum of products is widest
    for n, x in enumerate([(2047, 2047), (-2048, -2048), (2047, -2048), (-2048, 2047)]):
        for phase in (0x200000, 0x600000, 0xA00000, 0xE00000):
            st = fe.SYNC_SLICE.unpack(random_slice(rng))
            st.update(phase=phase)
            rec = track_rec(fe.SYNC_SLICE.pack(st), level=16, err_valid=0)
            await check_slot(drv, cfg, fe.sample_token(3, x[0], x[1], rec), f"full scale {n} phase {phase:#x}")
    dut._log.info("gain steps: %d steps, %d derotated samples at the rail", len(levels), saturated)
    assert len(levels) == 56 and saturated > 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_interp_count(dut):
    """A timing rate away from zero gives 0 or 2 interpolants only where the position wraps."""
    rng = np.random.default_rng(22)
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    for trate in (-1500, 1500):
        st = fe.SYNC_SLICE.unpack(random_slice(rng))
        st.update(trate=trate, pos=int(rng.integers(0, 1 << 19)), freq=0, rate=0)
        rec = track_rec(fe.SYNC_SLICE.pack(st))
        total = 0
        strobes = []
        samples = 700
        for n in range(samples):
            pos_in = fe.SYNC_SLICE.unpack(fe.sync_slice(fe.rec_view(rec)))["pos"]
            x = (int(300 * math.cos(0.3 * n)), int(300 * math.sin(0.3 * n)))
            got = await check_slot(drv, cfg, fe.sample_token(2, x[0], x[1], rec), f"trate {trate} sample {n}")
            if got.interp_cnt == 2:
                assert pos_in < 1500, f"two interpolants with position {pos_in}"
            if got.interp_cnt == 0:
                assert pos_in >= fe.INTERP_ONE, f"no interpolant with position {pos_in}"
            strobes += [(got.interp_strobe >> k) & 1 for k in range(got.interp_cnt)]
            total += got.interp_cnt
            rec = got.rec
        expected = samples * fe.INTERP_ONE / (fe.INTERP_ONE + trate)
        dut._log.info("trate %d: %d interpolants for %d samples, expected %.1f", trate, total, samples,
                      expected)
        assert abs(total - expected) <= 1.5
        assert all(a != b for a, b in zip(strobes, strobes[1:])), "strobes do not alternate"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_frequency_step(dut):
    """The carrier loop pulls in a frequency offset and then follows a step."""
    cfg = fe_unit.unit_config(carrier_kp=3, carrier_ki=8, carrier_kr=15, doppler_rate_max=0)
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    f1, f2 = 0.002, 0.0045
    freqs = [f1] * 600 + [f2] * 600
    trace = []
    rec = track_rec(fe.SYNC_SLICE.pack({"marker": 1, "pos": 1 << 18}))
    await run_tone(drv, cfg, freqs, rec, "step", observe=lambda n, got: trace.append(got.freq_est))
    est = [v / 2.0 ** 20 for v in trace]
    dut._log.info("frequency step: estimate %.6f before the step, %.6f at the end", est[599], est[-1])
    assert abs(est[599] - f1) < 0.02 * f1, f"did not pull in {f1}: {est[599]}"
    assert abs(est[-1] - f2) < 0.02 * f2, f"did not follow the step to {f2}: {est[-1]}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_doppler_rate_clamp(dut):
    """The rate integrator never leaves the programmed clamp, and a ramp inside it is followed."""
    cfg = fe_unit.unit_config(carrier_kp=3, carrier_ki=8, carrier_kr=9, doppler_rate_max=40)
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    rates = []
    freq_est = []

    def observe(n, got):
        rates.append(fe.SYNC_SLICE.unpack(fe.sync_slice(fe.rec_view(got.rec)))["rate"])
        freq_est.append(got.freq_est / 2.0 ** 20)

    # Ramp far beyond the clamp: 4e5 units of 2^-32 cycle per sample per update of two samples
    steep = 2e5 * 2.0 ** -32
    freqs = [0.001 + steep * n for n in range(500)]
    rec = track_rec(fe.SYNC_SLICE.pack({"marker": 1, "freq": int(0.001 * 2 ** 32), "pos": 1 << 18}))
    await run_tone(drv, cfg, freqs, rec, "steep", observe=observe)
    dut._log.info("steep ramp: rate range %d to %d, last %d", min(rates), max(rates), rates[-1])
    assert max(abs(r) for r in rates) <= 40, "rate left the clamp"
    assert sum(1 for r in rates[-300:] if r == 40) > 250, "rate is not held at the clamp"

    # Ramp inside the clamp, 1,000 units per update, on a narrow loop that needs the rate integrator
    cfg = replace(cfg, carrier_ki=12, doppler_rate_max=2047)
    drv.set_cfg(cfg)
    rates.clear()
    freq_est.clear()
    gentle = 500 * 2.0 ** -32
    freqs = [0.001 + gentle * n for n in range(3000)]
    rec = track_rec(fe.SYNC_SLICE.pack({"marker": 1, "freq": int(0.001 * 2 ** 32), "pos": 1 << 18}))
    await run_tone(drv, cfg, freqs, rec, "gentle", observe=observe)
    mean_rate = sum(rates[-1000:]) / 1000
    lag = freqs[-1] - freq_est[-1]
    dut._log.info("gentle ramp: mean rate %.1f over the last 1000 samples (ramp 1000), frequency lag %.2e",
                  mean_rate, lag)
    # The narrow loop's rate still swings around the ramp, so only its mean is checked
    assert 600 < mean_rate < 1400, f"rate {mean_rate} does not follow the ramp"
    assert abs(lag) < 2e-5, f"frequency lags the ramp by {lag}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_frequency_limits(dut):
    """An error or rate update that would leave the 28-bit frequency range stops at its end."""
    cfg = fe_unit.unit_config(carrier_kp=3, carrier_ki=8, carrier_kr=15, doppler_rate_max=2047)
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    top = (1 << 27) - 1
    bottom = -(1 << 27)

    # Each case is the stored frequency, the stored rate, the carrier error and the expected frequency.
    # At these gains an error e adds e * 2^14 to the frequency and e / 2 to the rate, which the
    # frequency update also takes.
    cases = [
        (top, 0, 300, top),
        (top - 1000, 2000, 0, top),
        (top - 3 * (1 << 14), 0, 2, top - (1 << 14) + 1),
        (top, 0, -300, top - 300 * (1 << 14) - 150),
        (bottom, 0, -300, bottom),
        (bottom + 1000, -2000, 0, bottom),
        (bottom, 0, 300, bottom + 300 * (1 << 14) + 150),
    ]
    for n, (freq, rate, err, expected) in enumerate(cases):
        st = {"marker": 1, "freq": freq, "rate": rate, "pos": 1 << 18}
        rec = track_rec(fe.SYNC_SLICE.pack(st), err_carrier=err, err_timing=0, err_valid=1)
        got = await check_slot(drv, cfg, fe.sample_token(5, 200, -100, rec), f"limit case {n}")
        result = fe.SYNC_SLICE.unpack(fe.sync_slice(fe.rec_view(got.rec)))["freq"]
        dut._log.info("frequency limit case %d: %d plus error %d and rate %d gives %d", n, freq, err, rate,
                      result)
        assert result == expected, f"limit case {n}: frequency {result}, expected {expected}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_acq_sync(dut):
    """Detection hands sync a slice whose strobed interpolants sit on the transmitted phase."""
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(23)
    for case, (delay, freq, phase) in enumerate([(180.4, 0.011, 0.5), (201.7, -0.017, -2.0)]):
        signal, burst = fe_unit.burst_samples(rng, cfg, 440, delay, freq, phase, esn0_db=30.0)
        samples = fe_unit.quantize(signal, LEVEL)
        rec = 0
        other = 0
        pending = None
        strobed = []
        detect_at = None
        for n, x in enumerate(samples):
            # Slot for the burst channel, then a slot for an idle channel
            tok = fe.sample_token(11, x[0], x[1], rec)
            want = fe.sync_step(fe.acq_step(tok, cfg), cfg)
            if want.rec and fe.rec_common(want.rec)["mode"] != fe.MODE_SEARCH and detect_at is None:
                detect_at = n
            out = await drv.slot(tok)
            if pending is not None:
                assert not fe_unit.token_diff(out, pending), f"case {case} idle slot {n - 1}"
            idle = fe.sample_token(12, 0, 0, other)
            pending = fe.sync_step(fe.acq_step(idle, cfg), cfg)
            got = await drv.slot(idle)
            diff = fe_unit.token_diff(got, want)
            assert not diff, f"case {case} sample {n}: fields {diff} differ"
            rec = got.rec
            if detect_at is not None:
                strobed += [got.interp[k] for k in range(got.interp_cnt) if (got.interp_strobe >> k) & 1]
            if len(strobed) >= 8:
                break
        assert detect_at is not None, f"case {case}: no detection"

        # Compare with the transmitted phase at integer t from 37 on (lead symbol 3), skipping
        # the two strobes whose window still holds zeros
        t = 37 + np.arange(len(strobed))
        t, strobed = t[2:], strobed[2:]
        ideal = np.exp(1j * gmsk.gmsk_phase(burst.alpha, t))
        errors = [math.remainder(math.atan2(v[1], v[0]) - np.angle(i), 2 * math.pi) / (2 * math.pi)
                  for v, i in zip(strobed, ideal)]
        dut._log.info("case %d: detection at sample %d, strobed phase errors %s cycle", case, detect_at,
                      ", ".join(f"{e:.3f}" for e in errors))
        assert all(abs(e) < 0.08 for e in errors), f"case {case}: phase errors {errors}"
        table, exponent = fe.sync_gain(fe.rec_common(rec)["level"])
        gain = table * 2.0 ** exponent / 128
        amplitude = [math.hypot(*v) for v in strobed]
        dut._log.info("case %d: gain %.3f, strobed amplitudes %s", case, gain, ", ".join(f"{a:.0f}" for a in amplitude))
        assert all(abs(a / (4 * LEVEL * gain) - 1) < 0.2 for a in amplitude), f"case {case}: amplitudes {amplitude}"
    assert drv.detects == 2


def test_sync():
    rtl = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_sync",
        sources=[rtl / "fol_pkg.sv", rtl / "fol_sync_pkg.sv", rtl / "fol_slot_input.sv", rtl / "fol_sync.sv"],
        test_module="test_sync",
        test_dir=Path(__file__).parent,
        build_name="sync/unit",
        testcase=["sync_random_states", "sync_gain_steps", "sync_interp_count", "sync_frequency_step",
                  "sync_doppler_rate_clamp", "sync_frequency_limits"],
    )


def test_chain():
    rtl = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_front_tb",
        sources=[rtl / "fol_pkg.sv", rtl / "fol_acq_pkg.sv", rtl / "fol_sync_pkg.sv", rtl / "fol_slot_input.sv",
                 rtl / "fol_cordic.sv", rtl / "fol_acq_vertex.sv", rtl / "fol_acq.sv", rtl / "fol_sync.sv",
                 Path(__file__).parent / "fol_front_tb.sv"],
        test_module="test_sync",
        test_dir=Path(__file__).parent,
        build_name="sync/chain",
        testcase="chain_acq_sync",
    )
