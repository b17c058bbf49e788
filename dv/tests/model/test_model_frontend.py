"""Model self-tests: fixed-point front end."""

import numpy as np
import pytest

from model import burst, channel, float_rx, frontend, gmsk, records

LEAD_PROFILE = burst.with_profile(verify_thr=20000)


def make_config(profile=LEAD_PROFILE, **changes):
    cfg = frontend.Config(prof=[[profile, profile] for _ in range(8)], acq_thr=96)
    for name, value in changes.items():
        setattr(cfg, name, value)
    return cfg


def run_burst(rng, profile, esn0_db=30.0, freq=0.0, delay=400.0, phase=0.0, cfg=None):
    b = burst.random_burst(rng, profile)
    impairments = channel.Impairments(delay=delay, phase=phase, freq=freq, esn0_db=esn0_db)
    samples, fade = channel.receive(b, int(delay) + 2 * len(b.alpha) + 40, impairments, rng)
    i_val, q_val = burst.quantize_iq(samples, 512)
    run = frontend.run_channel(3, list(zip(i_val, q_val)), cfg or make_config(profile))
    return b, impairments, samples, fade, run


def test_cordic_angle_accuracy():
    rng = np.random.default_rng(1)
    worst = 0
    for _ in range(500):
        x, y = (int(v) for v in rng.integers(-32768, 32768, 2))
        if abs(x) + abs(y) < 64:
            continue
        exact = np.angle(x + 1j * y) / (2 * np.pi) * 65536
        error = (frontend.cordic_angle(x, y) - exact + 32768) % 65536 - 32768
        worst = max(worst, abs(error))
    print(f"worst CORDIC error {worst:.2f} units of 2^-16 cycle")
    assert worst < 8


def test_farrow_is_exact_on_cubics():
    def cubic(t):
        return 3 * t ** 3 - 20 * t ** 2 + 7 * t + 100

    for mu in (0, 128, 512, 777, 1023):
        value = frontend.farrow(cubic(-1), cubic(0), cubic(1), cubic(2), mu)
        assert abs(value - 16 * cubic(mu / 1024)) <= 4


def test_default_tables():
    coef = gmsk.mf_table()
    print("default matched filter", coef)
    assert coef[8] == 2047
    assert all(coef[8 - i] == coef[8 + i] for i in range(1, 8))
    assert all(-8 <= re <= 7 and -8 <= im <= 7 for re, im in frontend.default_acq_ref())
    assert frontend.COS_TABLE[0] == 16383 and frontend.SIN_TABLE[64] == 16383


def test_token_pack_round_trip():
    rng = np.random.default_rng(3)
    tok = frontend.Token(valid=1, ch=77, prof_sel=6, sample=(-2048, 2047), interp_cnt=2, interp_strobe=1,
                         interp=[(-5, 9), (32767, -32768)], freq_est=-3, timing_est=12, sym_valid=1,
                         llr=-31, sym_idx=2351, sym_last=1, snr_est=65535, isi_w=4, llr_scale=200,
                         hold_in=1, hold_in_prof=5, hold_in_copy=1, rec=int(rng.integers(0, 1 << 62)) << 440)
    word = frontend.pack_token(tok)
    back = frontend.unpack_token(word)
    for name, _, _ in frontend.TOKEN_MEMBERS:
        if hasattr(tok, name):
            assert getattr(back, name) == getattr(tok, name), name
    assert back.sample == tok.sample and back.interp == tok.interp


def test_spilled_count_matches_burst_layout():
    for k, d, p in [(64, 48, 4), (64, 8, 1), (1024, 64, 8), (520, 100, 0), (64, 168, 6)]:
        profile = burst.with_profile(k=k, d=d, p=p)
        assert frontend.spilled_count(profile) == len(burst.burst_layout(profile))
        layout = burst.burst_layout(profile)
        for j in range(len(layout)):
            is_pilot, _, _ = frontend.spilled_position(j, profile)
            assert is_pilot == (layout[j] == burst.KIND_PILOT)


def test_clean_burst_detects_and_spills_signs():
    rng = np.random.default_rng(10)
    b, impairments, _, _, run = run_burst(rng, LEAD_PROFILE, delay=400.4, phase=1.2, freq=0.011)
    print("detections", run.detects, "false alarms", run.false_alarms)
    assert len(run.bursts) == 1 and not run.false_alarms
    spilled = run.bursts[0]
    assert len(spilled.llrs) == b.num_syms
    assert np.array_equal(np.sign(spilled.llrs), b.spilled_p)
    assert spilled.fields["seq"] == 1
    assert spilled.fields["num_syms"] == b.num_syms
    assert (spilled.fields["iter_state"] >> 4) == b.start_state
    assert frontend.parse_header(spilled.header)["freq"] == spilled.fields["freq"]


def test_detection_commit_sample():
    rng = np.random.default_rng(12)
    for delay in (300.0, 301.5, 302.25):
        _, impairments, _, _, run = run_burst(rng, LEAD_PROFILE, delay=delay)
        commit = 2 * (LEAD_PROFILE.lead_len - 7)
        expected = delay + 63 + commit
        print(f"delay {delay}: detection at sample {run.detects}, peak plus commit near {expected}")
        assert len(run.detects) == 1 and abs(run.detects[0] - expected) <= 1


def test_frequency_estimate_at_detection():
    rng = np.random.default_rng(14)
    for freq in (-0.02, -0.007, 0.0, 0.015):
        _, impairments, _, _, run = run_burst(rng, LEAD_PROFILE, esn0_db=15, freq=freq)
        acquired = run.detect_info[0]["freq"] / 2 ** 32 * 2
        tracked = run.bursts[0].fields["freq"] / 2 ** 20 * 2
        print(f"offset {freq:+.4f} cycles per symbol, acquired {acquired:+.4f}, at burst end {tracked:+.4f}")
        assert abs(acquired - freq) < 0.002
        assert frontend.rec_common(run.record)["mode"] == frontend.MODE_SEARCH


def test_noise_only_gives_no_job():
    rng = np.random.default_rng(20)
    noise = channel.awgn(np.zeros(4000), 0.0, rng)
    i_val, q_val = burst.quantize_iq(noise, 512)
    run = frontend.run_channel(0, list(zip(i_val, q_val)), make_config())
    print(f"detections {len(run.detects)}, false alarms {len(run.false_alarms)}")
    assert not run.bursts
    assert len(run.detects) == len(run.false_alarms)


def test_fixed_point_tracks_float_twin():
    rng = np.random.default_rng(16)
    b, impairments, samples, fade, run = run_burst(rng, LEAD_PROFILE, esn0_db=10, freq=0.005, delay=350.7)
    twin = float_rx.front_end(samples, b, impairments, fade)
    fixed = np.array(run.bursts[0].llrs)
    correlation = np.corrcoef(fixed, twin.llr)[0, 1]
    fixed_errors = int(np.sum(np.sign(fixed) != b.spilled_p))
    twin_errors = int(np.sum(np.sign(twin.llr) != b.spilled_p))
    print(f"correlation {correlation:.3f}, sign errors fixed {fixed_errors} float {twin_errors}")
    assert correlation > 0.8


def test_two_bursts_in_a_row():
    rng = np.random.default_rng(18)
    profile = LEAD_PROFILE
    first = burst.random_burst(rng, profile)
    second = burst.random_burst(rng, profile)
    gap = 2 * len(first.alpha) + 200
    total = 300 + 2 * gap
    parts = []
    for index, b in enumerate((first, second)):
        impairments = channel.Impairments(delay=300 + index * gap, phase=0.5 * index)
        signal, _ = channel.receive(b, total, impairments, rng)
        parts.append(signal)
    i_val, q_val = burst.quantize_iq(channel.awgn(parts[0] + parts[1], 20, rng), 512)
    run = frontend.run_channel(5, list(zip(i_val, q_val)), make_config())
    assert [s.seq for s in run.bursts] == [1, 2]
    assert run.bursts[1].position == run.bursts[0].size
    for spilled, b in zip(run.bursts, (first, second)):
        assert np.array_equal(np.sign(spilled.llrs), b.spilled_p)


def test_burst_writes_layout():
    llrs = list(range(-20, 20)) + [5]
    header = bytes(range(32))
    writes = frontend.burst_writes(126, 128, llrs, header)
    assert [offset for offset, _ in writes] == [127 * 32, 127 * 32 + 16, 0, 126 * 32]
    assert writes[0][1][0] == 0xEC
    assert writes[-2][1] == frontend.llr_bytes(llrs[32:]) + bytes(16 - len(llrs[32:]))


def test_default_profile_and_lean_build():
    profile = burst.DEFAULT_PROFILE
    for fade_en in (True, False):
        rng = np.random.default_rng(30)
        cfg = frontend.Config(acq_thr=96, fade_en=fade_en)
        b, _, _, _, run = run_burst(rng, profile, esn0_db=25, freq=-0.012, delay=280.2, cfg=cfg)
        print(f"fade_en {fade_en}: {len(run.bursts)} burst, header {run.bursts[0].fields}")
        assert len(run.bursts) == 1
        assert run.bursts[0].fields["num_syms"] == 188
        assert np.array_equal(np.sign(run.bursts[0].llrs), b.spilled_p)


def test_stages_pass_idle_tokens():
    cfg = make_config()
    record = frontend.make_rec({"mode": frontend.MODE_TRACK, "sym_cnt": 3}, 12345)
    tok = frontend.Token(valid=1, ch=9, sample=(100, -100), rec=record, interp_cnt=1,
                         interp=[(7, 7), (0, 0)], llr=5)
    assert frontend.acq_step(tok, cfg) == tok
    empty = frontend.Token()
    assert frontend.sync_step(empty, cfg).interp_cnt == 0
    assert frontend.fade_step(empty, cfg) == empty
    out = frontend.mf_step(frontend.Token(valid=1, is_reset=1, llr=5, sym_valid=1), cfg)
    assert out.llr == 0 and out.sym_valid == 0
    search = frontend.sync_step(frontend.Token(valid=1, rec=0, freq_est=9, interp_cnt=2), cfg)
    assert search.freq_est == 0 and search.interp_cnt == 0 and search.rec == 0


def test_reset_mid_burst_discards_burst():
    rng = np.random.default_rng(32)
    b = burst.random_burst(rng, LEAD_PROFILE)
    impairments = channel.Impairments(delay=300.0, esn0_db=25)
    samples, _ = channel.receive(b, 300 + 2 * len(b.alpha) + 40, impairments, rng)
    i_val, q_val = burst.quantize_iq(samples, 512)
    items = list(zip(i_val, q_val))
    items.insert(560, None)
    run = frontend.run_channel(1, items, make_config())
    print(f"detections {run.detects}, bursts {len(run.bursts)}")
    assert len(run.detects) == 1 and not run.bursts
    assert frontend.rec_common(run.record)["seq"] == 0


def test_interleaved_channels():
    rng = np.random.default_rng(34)
    cfg = make_config()
    per_channel = {}
    truth = {}
    for ch in (0, 5, 127):
        b = burst.random_burst(rng, LEAD_PROFILE)
        impairments = channel.random_impairments(rng, max_freq=0.01, delay_range=(200.0, 260.0), esn0_db=20)
        samples, _ = channel.receive(b, 260 + 2 * len(b.alpha) + 40, impairments, rng)
        per_channel[ch] = list(zip(*burst.quantize_iq(samples, 512)))
        truth[ch] = b
    stream = [(ch, int(i), int(q)) for k in range(len(per_channel[0])) for ch, items in per_channel.items()
              for i, q in [items[k]]]
    expected = frontend.expected_front_end(stream, cfg)
    for ch, run in expected.items():
        assert len(run.bursts) == 1, ch
        assert run.bursts[0].fields["ch"] == ch
        assert np.array_equal(np.sign(run.bursts[0].llrs), truth[ch].spilled_p)


def test_register_writes_encoding():
    cfg = make_config()
    writes = dict(frontend.register_writes(cfg))
    assert writes[0x040] == cfg.preamble
    first = cfg.acq_ref[0]
    assert writes[0x200] & 0xFF == (first[0] & 0xF) | ((first[1] & 0xF) << 4)
    assert writes[0x180 + 4 * 8] == 2047
    words = frontend.profile_words(burst.DEFAULT_PROFILE)
    assert words[1] == 32 | (4 << 8) | (24 << 16)
    assert words[5] == 101 | (42 << 16)


def test_back_to_back_minimum_guard():
    # Both bursts of a pair separated by the minimum guard must be received.
    rng = np.random.default_rng(36)
    profile = burst.DEFAULT_PROFILE
    first = burst.random_burst(rng, profile, guard_len=burst.GUARD_MIN)
    second = burst.random_burst(rng, profile)
    start = 300 + 2 * len(first.alpha)
    total = start + 2 * len(second.alpha) + 100
    one, _ = channel.receive(first, total, channel.Impairments(delay=300), rng)
    two, _ = channel.receive(second, total, channel.Impairments(delay=start, phase=1.0), rng)
    i_val, q_val = burst.quantize_iq(channel.awgn(one + two, 20, rng), 512)
    run = frontend.run_channel(0, list(zip(i_val, q_val)), frontend.Config(acq_thr=96))
    print(f"detections at {run.detects}, second burst starts at sample {start}")
    assert len(run.bursts) == 2


def test_stage_pairs_replay():
    rng = np.random.default_rng(38)
    b = burst.random_burst(rng, LEAD_PROFILE)
    impairments = channel.Impairments(delay=260.0, freq=0.006, esn0_db=20)
    samples, _ = channel.receive(b, 260 + 2 * len(b.alpha) + 20, impairments, rng)
    cfg = make_config()
    run = frontend.run_channel(2, list(zip(*burst.quantize_iq(samples, 512))), cfg, trace=True)
    steps = {"acq": frontend.acq_step, "sync": frontend.sync_step, "fade": frontend.fade_step,
             "mf": frontend.mf_step}

    # Replay every stage from packed tokens, as a unit testbench would
    for stage, step in steps.items():
        for before, after in frontend.stage_pairs(run, stage):
            replayed = step(frontend.unpack_token(frontend.pack_token(before)), cfg)
            assert frontend.pack_token(replayed) == frontend.pack_token(after), stage
    print(f"replayed {len(run.trace)} slots through {len(steps)} stages")


def test_front_end_feeds_decoder():
    rng = np.random.default_rng(40)
    profile = burst.DEFAULT_PROFILE
    b, _, _, _, run = run_burst(rng, profile, esn0_db=10, freq=0.017, delay=300.6, phase=-2.0,
                                cfg=frontend.Config(acq_thr=96))
    spilled = run.bursts[0]
    expected = records.expected_job(spilled.header, spilled.llrs, maxstar_table=[0] * 8)
    print(f"status {expected.status}, {expected.status_fields['iterations']} iterations")
    assert expected.status == records.STATUS_OK
    assert expected.payload == burst.bits_to_bytes(b.info)


def test_failed_lead_check_drops_candidate_as_read():
    cfg = make_config(acq_thr=0)
    commit_age = 2 * (LEAD_PROFILE.lead_len - 7)
    view = frontend.SEARCH_VIEW.pack({
        "hist": 0x9C3A_51E7 * (1 << 100) + 12345, "fill": 128, "noise_frac": 17, "prev_metric": 55,
        "cand_valid": 1, "cand_age": commit_age - 1, "cand_metric": 30000, "cand_minus": 40,
        "cand_plus": 41, "lead_corr": -100, "lead_energy": 300,
    })
    tok = frontend.sample_token(4, 300, -200, frontend.make_rec({"level": 200, "noise": 900}, view))
    out = frontend.acq_step(tok, cfg)
    before = frontend.SEARCH_VIEW.unpack(view)
    after = frontend.SEARCH_VIEW.unpack(frontend.rec_view(out.rec))
    print("after the drop", {name: after[name] for name in ("cand_valid", "cand_age", "lead_corr", "noise_frac")})
    assert out.extra.get("dropped") and not out.detect

    # Check that the zero threshold recaptures at once, since no candidate is held after the drop
    assert out.extra.get("captured") and after["cand_valid"] == 1 and after["cand_age"] == 0

    # Check that the noise estimate stays put, because a candidate was held as read
    assert frontend.rec_common(out.rec)["noise"] == 900 and after["noise_frac"] == before["noise_frac"]


def test_failed_lead_check_keeps_fields_without_recapture():
    cfg = make_config(acq_thr=65535)
    commit_age = 2 * (LEAD_PROFILE.lead_len - 7)
    fields = {"fill": 128, "cand_valid": 1, "cand_age": commit_age - 1, "cand_metric": 3000,
              "cand_minus": 40, "cand_plus": 41, "lead_corr": -100, "lead_energy": 300,
              "cand_d_re": -77, "cand_s_im": 300}
    view = frontend.SEARCH_VIEW.pack(fields)
    tok = frontend.sample_token(4, 300, -200, frontend.make_rec({"level": 200, "noise": 900}, view))
    after = frontend.SEARCH_VIEW.unpack(frontend.rec_view(frontend.acq_step(tok, cfg).rec))
    assert after["cand_valid"] == 0
    for name in ("cand_age", "cand_metric", "cand_minus", "cand_plus", "lead_corr", "lead_energy",
                 "cand_d_re", "cand_s_im"):
        assert after[name] == fields[name], name


def test_fade_idle_gain_is_unity():
    cfg = make_config()
    record = frontend.make_rec({"mode": frontend.MODE_VERIFY, "sym_cnt": 0}, 0)
    tok = frontend.Token(valid=1, ch=2, rec=record, interp_cnt=2, interp_strobe=1,
                         interp=[(2048, -1500), (-32768, 32767)])
    out = frontend.fade_step(tok, cfg)
    assert out.interp == tok.interp
    assert frontend.FADE_SLICE.unpack(frontend.rec_view(out.rec) >> frontend.FADE_BASE) == \
        {name: 0 for name in frontend.FADE_SLICE.names}


def test_fade_slice_layout():
    word = frontend.FADE_SLICE.pack({"g_re": -4096, "g_im": 4095, "slope_re": -64, "slope_im": 63,
                                     "acc_re": -2048, "acc_im": 2047})
    assert word >> 51 == 0x1000 and (word >> 38) & 0x1FFF == 0x0FFF
    assert (word >> 31) & 0x7F == 0x40 and (word >> 24) & 0x7F == 0x3F
    assert (word >> 12) & 0xFFF == 0x800 and word & 0xFFF == 0x7FF


def test_snr_statistics_round():
    # Run one lead strobe with k = 7 (shift 2) on y = 40 and d = +1
    profile = burst.with_profile(LEAD_PROFILE, lead_pat=0)
    cfg = make_config(profile, snr_shift=6)
    strobe = 12
    assert (strobe + profile.lead_len + 3) % 4 == 3
    window = [(0, 0)] * 8 + [(0, -10)] + [(0, 0)] * 7
    st = {"amp": 101, "pow": 1001, "q_prev": 0, "d_prev": 0, "d_prev2": 0}
    common = {"mode": frontend.MODE_VERIFY, "seq": 0, "hold": 1, "sym_cnt": strobe,
              "err_carrier": 0, "err_timing": 0, "err_valid": 0}
    out, extra = {}, {}
    frontend._mf_output(strobe, window, st, common, profile, cfg, out, extra)
    print(f"y {extra['y']}, amp {st['amp']}, pow {st['pow']}")
    assert extra["y"] == 40 and extra["d"] == 1
    assert st["amp"] == 101 + ((160 - 101 + 2) >> 2) == 116
    assert st["pow"] == 1001 + ((1600 - 1001 + 2) >> 2) == 1151


def test_fade_first_lead_strobe():
    # Run strobe 1 with a plain lead (c = +1, e = 0, n = 1) and r = 0
    profile = burst.with_profile(LEAD_PROFILE, lead_pat=0)
    cfg = make_config(profile)
    record = frontend.make_rec({"mode": frontend.MODE_VERIFY, "sym_cnt": 1}, 0)
    tok = frontend.Token(valid=1, ch=2, rec=record, interp_cnt=2, interp_strobe=1,
                         interp=[(1280, 0), (1000, -300)])
    out = frontend.fade_step(tok, cfg)
    st = frontend.FADE_SLICE.unpack(frontend.rec_view(out.rec) >> frontend.FADE_BASE)
    print(f"fade slice after strobe 1: {st}, interpolants {out.interp}")
    assert st["acc_re"] == 10 and st["acc_im"] == 0
    assert (st["g_re"], st["g_im"]) == ((10 * 4096 + 32) >> 6, 0) == (640, 0)

    # Check that the strobe passes at unit gain and the later interpolant sees the new estimate
    assert out.interp[0] == (1280, 0)
    assert out.interp[1] == ((640 * 1000 + 512) >> 10, (640 * -300 + 512) >> 10) == (625, -187)


@pytest.mark.parametrize("minus, metric, plus, delta", [
    (900, 700, 300, -16),
    (300, 700, 900, 16),
    (500, 500, 500, 0),
    (400, 400, 401, 16),
    (0, 100, 32767, 16),
    (650, 700, 500, -9),
    (100, 700, 100, 0),
])
def test_parabola_without_vertex_clamps(minus, metric, plus, delta):
    cand = {"cand_metric": metric, "cand_minus": minus, "cand_plus": plus, "cand_d_re": 0, "cand_d_im": 0,
            "cand_s_re": 0, "cand_s_im": 0}
    word, info = frontend.detection_sync_slice(cand, 24)
    st = frontend.SYNC_SLICE.unpack(word)
    print(f"metrics {minus}, {metric}, {plus}: fraction {info['delta']}/32, pos {st['pos']}")
    assert info["delta"] == delta
    assert st["sym_next"] == (delta < 0)
    assert st["pos"] == 16384 * (delta if delta >= 0 else 32 + delta)


def held_candidate_record(hist, lead_corr, lead_energy):
    """Search record with a candidate one sample before its commit age."""
    commit_age = 2 * (LEAD_PROFILE.lead_len - 7)
    view = frontend.SEARCH_VIEW.pack({
        "hist": hist, "fill": 128, "warm": 1, "cand_valid": 1, "cand_age": commit_age - 1,
        "cand_metric": 3000, "cand_minus": 900, "cand_plus": 1000, "lead_corr": lead_corr,
        "lead_energy": lead_energy,
    })
    return frontend.make_rec({"level": 200, "noise": 300}, view)


@pytest.mark.parametrize("loud, lead_corr, lead_energy, commits", [
    (64, -1, 120, False),
    (52, -1, 120, False),
    (51, -1, 120, True),
    (64, 0, 120, True),
    (0, -20, 120, True),
    (0, -21, 120, False),
    (51, -30, 180, True),
    (51, -31, 180, False),
])
def test_lead_check_tightens_in_a_loud_history(loud, lead_corr, lead_energy, commits):
    cfg = make_config(acq_thr=65535)

    # Make the newest entries loud (I magnitude bit set) and the rest quiet
    hist = sum(0b0100 << (4 * j) for j in range(loud))
    tok = frontend.sample_token(6, 40, -40, held_candidate_record(hist, lead_corr, lead_energy))
    out = frontend.acq_step(tok, cfg)
    print(f"loud {loud}, lead sum {lead_corr} of {lead_energy}: detect {out.detect}, "
          f"dropped {out.extra.get('dropped', False)}")
    assert out.extra["loud"] == loud
    assert out.detect == commits and bool(out.extra.get("dropped")) != commits


def test_partial_window_counts_missing_entries_as_zero():
    rng = np.random.default_rng(52)
    cfg = frontend.Config()
    entries = [int(v) for v in rng.integers(0, 16, 64)]
    for fill in (32, 40, 63, 64, 128):
        kept = [e if j < fill else None for j, e in enumerate(entries)]
        want = []
        for s in range(4):
            c_re = c_im = 0
            for k in range(16 * s, 16 * s + 16):
                if kept[63 - k] is None:
                    continue
                r_re, r_im = cfg.acq_ref[k]
                q_re, q_im = frontend.hist_value(kept[63 - k])
                c_re += r_re * q_re + r_im * q_im
                c_im += r_re * q_im - r_im * q_re
            want.append((c_re, c_im))
        assert frontend.acq_correlate(entries, cfg.acq_ref, fill) == want, fill


def test_warm_up_estimate_is_a_running_mean():
    rng = np.random.default_rng(53)
    cfg = make_config(noise_shift=8)
    i_val, q_val = burst.quantize_iq(channel.awgn(np.zeros(130, dtype=complex), 10, rng), 512)
    record, metrics, estimates = 0, [], []
    for n in range(130):
        out = frontend.acq_step(frontend.sample_token(1, int(i_val[n]), int(q_val[n]), record), cfg)
        record = out.rec
        if "metric" in out.extra:
            metrics.append(out.extra["metric"])
            sv = frontend.SEARCH_VIEW.unpack(frontend.rec_view(record))
            estimates.append(frontend.rec_common(record)["noise"] * 256 + sv["noise_frac"])

    # Recompute the estimate with a shift of floor(log2(n)) for the n-th metric
    nx = 0
    for n, metric in enumerate(metrics[:64], start=1):
        nx = nx + ((256 * metric - nx) >> min(8, n.bit_length() - 1))
        assert estimates[n - 1] == nx, n
    print(f"first metric {metrics[0]}, estimate after 64 metrics {estimates[63] / 256:.1f}, "
          f"mean {np.mean(metrics[:64]):.1f}")
    assert estimates[0] == 256 * metrics[0]
    assert abs(estimates[63] / 256 - np.mean(metrics[:64])) < 0.25 * np.mean(metrics[:64])


@pytest.mark.parametrize("lost", [-16, -8, 0, 12, 24, 31, 32])
def test_clean_start_in_a_preamble_still_detects(lost):
    # A clean start (failed verification) lost the first samples of a preamble,
    # or came a minimum guard or half of it ahead of the preamble
    rng = np.random.default_rng(54 + lost)
    profile = burst.with_profile(LEAD_PROFILE, lead_pat=0x00B5A6C3)
    cfg = make_config(profile, acq_thr=72, noise_shift=8)
    b = burst.random_burst(rng, profile)
    delay = 500.0
    samples, _ = channel.receive(b, int(delay) + 300, channel.Impairments(delay=delay, esn0_db=14), rng)
    i_val, q_val = burst.quantize_iq(samples, 512)

    # Settle the level and noise on the lead-in, then restart the view as fol_mf leaves it
    record = 0
    for n in range(400):
        record = frontend.acq_step(frontend.sample_token(0, int(i_val[n]), int(q_val[n]), record), cfg).rec
    record = frontend.make_rec(frontend.rec_common(record), 1 << 415)
    commit_age = 2 * (profile.lead_len - 7)
    detect_at = None
    for n in range(int(delay) + lost, len(i_val)):
        out = frontend.acq_step(frontend.sample_token(0, int(i_val[n]), int(q_val[n]), record), cfg)
        record = out.rec
        if out.detect:
            detect_at = n
            break
    print(f"{lost} preamble samples lost: detection at {detect_at}, peak expected at {delay + 63}")
    assert detect_at is not None and abs(detect_at - commit_age - (delay + 63)) <= 1
