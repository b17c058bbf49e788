"""fol_acq unit test: every output token against the model's acq_step, plus directed checks."""

import math
from pathlib import Path

import cocotb
import numpy as np

import fe_unit
from common import runner
from model import burst as tx
from model import channel
from model import frontend as fe

TIMEOUT_US = 2000
LEVEL = 512.0


async def feed(drv, cfg, samples, ch=5, rec=0, stop_on_detect=True, label=""):
    """Drive one channel's samples, carrying its record, and compare every token with the model."""
    events = []
    detect_at = None
    last = None
    for n, (re, im) in enumerate(samples):
        tok = fe.sample_token(ch, re, im, rec, cfg.ch_profile[ch])
        want = fe.acq_step(tok, cfg)
        got = await drv.slot(tok)
        diff = fe_unit.token_diff(got, want)
        assert not diff, (f"{label} sample {n}: token fields {diff} differ, record fields "
                          f"{fe_unit.rec_diff(got.rec, want.rec)}")
        for key in ("captured", "dropped"):
            if want.extra.get(key):
                events.append((n, key))
        rec = got.rec
        last = want
        if want.detect:
            detect_at = n
            if stop_on_detect:
                break
    return detect_at, rec, last, events


def noise(rng, count, esn0_db=3.0):
    sigma = math.sqrt(channel.noise_variance(esn0_db) / 2)
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def wrap(x):
    return (x + 0.5) % 1.0 - 0.5


def decode_timing(slice_fields):
    delta = slice_fields["pos"] // 16384
    if slice_fields["sym_next"]:
        delta -= 32
    return delta


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def acq_clean_preamble(dut):
    """A burst at 10 dB is detected at the right sample with the right coarse frequency and phase."""
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(11)
    cases = [(190.3, 0.013, 1.0), (207.8, -0.019, -2.5), (183.0, 0.0, 0.3)]
    commit_age = fe.ACQ_HOLD
    for index, (delay, freq, phase) in enumerate(cases):
        signal, _ = fe_unit.burst_samples(rng, cfg, 500, delay, freq, phase, esn0_db=10.0)
        samples = fe_unit.quantize(signal, LEVEL)
        detect_at, rec, want, _ = await feed(drv, cfg, samples, ch=5 + index, label=f"case {index}")
        assert detect_at is not None, f"case {index}: no detection"
        peak = detect_at - commit_age
        dut._log.info("case %d: detected at sample %d, peak %d, expected near %.1f",
                      index, detect_at, peak, delay + 63)
        assert abs(peak - (delay + 63)) <= 1.0, f"case {index}: peak at {peak}"

        # Check the sync slice written at detection
        st = fe.SYNC_SLICE.unpack(fe.sync_slice(fe.rec_view(rec)))
        assert st["marker"] == 1 and fe.rec_common(rec)["mode"] == fe.MODE_LEAD
        freq_est = st["freq"] / 2.0 ** 32
        assert abs(freq_est - freq / 2) < 0.001, f"case {index}: frequency {freq_est} vs {freq / 2}"
        timing = peak + decode_timing(st) / 32
        assert abs(timing - (delay + 63)) < 0.35, f"case {index}: timing {timing} vs {delay + 63}"
        phase_true = phase / (2 * math.pi) + freq * (detect_at - delay) / 2
        phase_err = wrap(st["phase"] / 2.0 ** 24 - phase_true)
        dut._log.info("case %d: frequency error %.5f, timing error %.3f, phase error %.4f cycle",
                      index, freq_est - freq / 2, timing - delay - 63, phase_err)
        assert abs(phase_err) < 0.08, f"case {index}: phase error {phase_err} cycle"
    assert drv.detects == len(cases), f"{drv.detects} detect pulses for {len(cases)} bursts"
    assert all(h == (1, 0, 0) for h in drv.holds), f"hold pulses {drv.holds}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def acq_noise_alone(dut):
    """Noise alone at the programmed threshold creates no detection."""
    cfg = fe_unit.unit_config(acq_thr=16 * 5)
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(12)
    samples = fe_unit.quantize(noise(rng, 3000), LEVEL)
    detect_at, rec, _, events = await feed(drv, cfg, samples, ch=9, stop_on_detect=False)
    common = fe.rec_common(rec)
    dut._log.info("noise alone: %d candidate events, level %d, noise %d", len(events),
                  common["level"], common["noise"])
    assert detect_at is None and drv.detects == 0, "noise created a detection"
    assert common["noise"] > 0 and common["level"] > 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def acq_larger_peak_replaces(dut):
    """A weaker false peak 10 samples ahead, inside the hold, is replaced by the real preamble."""
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(14)
    delay = 220.0
    signal, _ = fe_unit.burst_samples(rng, cfg, 500, delay, 0.004, 0.2, esn0_db=12.0)
    decoy_alpha = tx.pattern_signs(tx.DEFAULT_PREAMBLE, 32)
    decoy_alpha = decoy_alpha * np.concatenate(([1], decoy_alpha[:-1]))
    decoy = 0.55 * np.exp(1j * 2.0) * fe.gmsk.modulate(decoy_alpha, 64)
    start = int(delay) - 10
    signal[start:start + 64] += decoy
    samples = fe_unit.quantize(signal, LEVEL)
    detect_at, rec, _, events = await feed(drv, cfg, samples, ch=17)
    commit_age = fe.ACQ_HOLD
    dut._log.info("decoy then burst: events %s, detection at %s", events, detect_at)
    assert sum(1 for _, e in events if e == "captured") >= 2, "the decoy never became a candidate"
    assert detect_at is not None and abs(detect_at - commit_age - (delay + 63)) <= 1, "wrong peak won"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def acq_channels_and_passthrough(dut):
    """Interleaved channels, empty, reset and track tokens, and a stale track view in search."""
    cfg = fe_unit.unit_config(ch_profile=[0] * 128)
    cfg.ch_profile[21] = 3
    cfg.prof_cur = [0, 0, 0, 1, 0, 0, 0, 0]
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(15)
    sig_a, _ = fe_unit.burst_samples(rng, cfg, 330, 150.5, 0.01, 0.0, esn0_db=10.0)
    sig_b, _ = fe_unit.burst_samples(rng, cfg, 330, 167.25, -0.015, 2.0, esn0_db=8.0)
    channels = {
        20: fe_unit.quantize(sig_a, LEVEL),
        21: fe_unit.quantize(sig_b, LEVEL),
        22: fe_unit.quantize(noise(rng, 330), LEVEL),
    }

    # Start channel 22 from a stale track view left in search mode
    stale = fe.make_rec({"mode": fe.MODE_SEARCH, "level": 300, "noise": 1000},
                        (1 << 415) | int(rng.integers(0, 1 << 62)) << 300)
    recs = {20: 0, 21: 0, 22: stale}
    detections = {}
    for n in range(330):
        for ch, samples in channels.items():
            tok = fe.sample_token(ch, *samples[n], recs[ch], cfg.ch_profile[ch])
            want = fe.acq_step(tok, cfg)
            got = await drv.slot(tok)
            diff = fe_unit.token_diff(got, want)
            assert not diff, f"ch {ch} sample {n}: {diff} {fe_unit.rec_diff(got.rec, want.rec)}"
            recs[ch] = got.rec
            if want.detect:
                detections[ch] = n
        if n % 37 == 0:
            # Empty, reset and verify-mode tokens pass unchanged
            for tok in (fe.Token(valid=0, ch=4, sample=(5, -5), rec=int(rng.integers(0, 1 << 60))),
                        fe.Token(valid=1, is_reset=1, ch=20, rec=0, hold_in=1),
                        fe.Token(valid=1, ch=30, sample=(100, 7),
                                 rec=fe.make_rec({"mode": fe.MODE_TRACK}, 12345 << 200))):
                got = await drv.slot(tok)
                assert not fe_unit.token_diff(got, tok), f"sample {n}: token changed in passing"
    dut._log.info("interleaved channels: detections %s, hold pulses %s", detections, drv.holds)
    assert set(detections) == {20, 21}, f"detections on {sorted(detections)}"
    assert sorted(drv.holds) == [(1, 0, 0), (1, 3, 1)], f"hold pulses {drv.holds}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def acq_random_config(dut):
    """Thresholds, noise shifts and lead lengths at and beyond their limits, against the model."""
    rng = np.random.default_rng(16)
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    settings = [(0, 0, 5), (16, 15, 63), (40, 2, 8), (16 * 4, 9, 32), (1, 4, 40), (65535, 6, 24)]
    for batch, (thr, shift, lead_len) in enumerate(settings):
        cfg = fe_unit.unit_config(lead_len=lead_len, acq_thr=thr, noise_shift=shift)
        cfg.prof_cur = [int(b) for b in rng.integers(0, 2, 8)]
        drv.set_cfg(cfg)
        signal, _ = fe_unit.burst_samples(rng, cfg, 330, float(rng.uniform(130, 180)),
                                          float(rng.uniform(-0.02, 0.02)), float(rng.uniform(-3, 3)),
                                          esn0_db=float(rng.uniform(0, 12)), amplitude=float(rng.uniform(0.2, 3)))
        samples = fe_unit.quantize(signal, LEVEL)
        detect_at, _, _, events = await feed(drv, cfg, samples, ch=int(rng.integers(0, 128)),
                                             stop_on_detect=False, label=f"batch {batch}")
        dut._log.info("thr %d shift %d lead %d: %d candidate events, detection at %s", thr, shift,
                      lead_len, len(events), detect_at)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def acq_parabola_edges(dut):
    """Commits whose three metrics give no vertex within half a sample clamp the timing to half a sample."""
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    commit_age = fe.ACQ_HOLD

    # Metrics before, at and after the peak, with the timing fraction they must give
    cases = [
        ((900, 700, 300), -16),
        ((300, 700, 900), 16),
        ((500, 500, 500), 0),
        ((400, 400, 400 + 1), 16),
        ((32767, 100, 32767), 0),
        ((0, 100, 32767), 16),
        ((650, 700, 500), -9),
    ]
    for index, ((minus, metric, plus), want) in enumerate(cases):
        view = fe.SEARCH_VIEW.pack({
            "hist": 0x5A3C_96E1 * (1 << 90) + 777, "fill": 128, "warm": 1, "prev_metric": 321, "cand_valid": 1,
            "cand_age": commit_age - 1, "cand_metric": metric, "cand_minus": minus, "cand_plus": plus,
            "cand_h": 3 + index % 4, "cand_lo": (metric * 3) // 4, "cand_hi": metric // 2,
            "cand_v_re": 1200 - 700 * index, "cand_v_im": -300 + 500 * index,
        })
        rec = fe.make_rec({"level": 300, "noise": 500}, view)
        detect_at, out, want_tok, _ = await feed(drv, cfg, [(120, -40)], ch=11, rec=rec, label=f"case {index}")
        assert detect_at == 0, f"case {index}: the candidate did not commit"
        delta = want_tok.extra["delta"]
        st = fe.SYNC_SLICE.unpack(fe.sync_slice(fe.rec_view(out)))
        dut._log.info("metrics %d, %d, %d: timing fraction %d/32, pos %d, sym_next %d", minus, metric, plus,
                      delta, st["pos"], st["sym_next"])
        assert delta == want and decode_timing(st) == want, f"case {index}: fraction {delta}, expected {want}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def acq_clean_start_in_preamble(dut):
    """Clean starts 16, 4 and 1 samples ahead of a preamble detect it at its peak on a full history."""
    cfg = fe_unit.unit_config(acq_thr=72, noise_shift=8)
    cfg.prof = [[tx.with_profile(p, lead_pat=0x00B5A6C3) for p in pair] for pair in cfg.prof]
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(17)
    commit_age = fe.ACQ_HOLD
    for index, lost in enumerate((-16, -4, -1)):
        delay = 420.0 + 0.3 * index
        signal, _ = fe_unit.burst_samples(rng, cfg, 700, delay, 0.006, 1.1, esn0_db=14.0)
        samples = fe_unit.quantize(signal, LEVEL)

        # Settle the level and noise on the lead-in, then restart as fol_mf leaves a failed verification
        ch = 60 + index
        _, rec, _, _ = await feed(drv, cfg, samples[:330], ch=ch, stop_on_detect=False, label="lead-in")
        rec = fe.make_rec(fe.rec_common(rec), 1 << 415)
        start = int(delay) + lost
        detect_at, _, _, events = await feed(drv, cfg, samples[start:], ch=ch, rec=rec, label=f"restart {lost}")
        assert detect_at is not None, f"clean start at {lost}: no detection"
        peak = start + detect_at - commit_age
        dut._log.info("clean start %d samples into the preamble: events %s, peak at %d, expected near %.1f",
                      lost, events, peak, delay + 63)
        assert abs(peak - (delay + 63)) <= 1.0, f"clean start at {lost}: peak at {peak}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def acq_quiet_candidate_dropped(dut):
    """A weak preamble captured in quiet is dropped when a strong burst starts under its hold."""
    cfg = fe_unit.unit_config()
    drv = fe_unit.SlotDriver(dut, cfg)
    await drv.start()
    commit_age = fe.ACQ_HOLD

    # Seed 17 captures the weak peak with L^2 <= 2 F^2, seed 15 with the level already above that
    for seed, dropped in ((17, True), (15, False)):
        rng = np.random.default_rng(seed)
        weak, _ = fe_unit.burst_samples(rng, cfg, 600, 200.0, 0.005, 0.4, esn0_db=2.0)
        strong, _ = fe_unit.burst_samples(rng, cfg, 600, 264.0, -0.01, 1.9, esn0_db=None, amplitude=25.0)
        samples = fe_unit.quantize(weak + strong, 40.0)
        detect_at, _, _, events = await feed(drv, cfg, samples, ch=30 + seed, label=f"seed {seed}")
        dut._log.info("seed %d: events after sample 250 %s, detection at %s", seed,
                      [e for e in events if e[0] > 250], detect_at)
        assert any(e == "dropped" for _, e in events) == dropped, f"seed {seed}: events {events}"
        peak = 264.0 + 63 if dropped else 200.0 + 63
        assert detect_at is not None and abs(detect_at - commit_age - peak) <= 1.0, f"seed {seed}: {detect_at}"


def test_acq():
    rtl = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_acq",
        sources=[rtl / "fol_pkg.sv", rtl / "fol_acq_pkg.sv", rtl / "fol_sync_pkg.sv",
                 rtl / "fol_slot_input.sv", rtl / "fol_cordic.sv", rtl / "fol_acq_vertex.sv",
                 rtl / "fol_acq.sv"],
        test_module="test_acq",
        test_dir=Path(__file__).parent,
        build_name="acq",
    )
