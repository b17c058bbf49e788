"""Model self-tests: fixed-point front end."""

import numpy as np
import pytest

from model import burst, channel, float_rx, frontend, gmsk, records

LEAD_PROFILE = burst.with_profile(verify_thr=20000)


def make_config(profile=LEAD_PROFILE, **changes):
    cfg = frontend.Config(prof=[[profile, profile] for _ in range(8)])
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
        expected = delay + 63 + frontend.ACQ_HOLD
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
        cfg = frontend.Config(fade_en=fade_en)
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
    print(f"detections {run.detects}, failed verifications {run.false_alarms}, bursts {len(run.bursts)}")
    assert run.detects[0] < 560 and not run.bursts

    # Check that a detection in the data after the reset fails verification
    assert len(run.false_alarms) == len(run.detects) - 1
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
    assert 0x040 not in writes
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
    run = frontend.run_channel(0, list(zip(i_val, q_val)), frontend.Config())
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
                                cfg=frontend.Config())
    spilled = run.bursts[0]
    expected = records.expected_job(spilled.header, spilled.llrs, maxstar_table=[0] * 8)
    print(f"status {expected.status}, {expected.status_fields['iterations']} iterations")
    assert expected.status == records.STATUS_OK
    assert expected.payload == burst.bits_to_bytes(b.info)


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
    # Run lead-mode strobe 11 (k = 6, shift 2, r = 3) on y = 40 and d = +1
    profile = burst.with_profile(LEAD_PROFILE, lead_pat=0)
    cfg = make_config(profile, snr_shift=6)
    strobe = 11
    assert strobe % 4 == 3
    window = [(0, 0)] * 8 + [(0, -10)] + [(0, 0)] * 7
    st = {"amp": 101, "pow": 1001, "q_prev": 0, "d_prev": 0, "d_prev2": 0}
    common = {"mode": frontend.MODE_LEAD, "seq": 0, "hold": 1, "sym_cnt": strobe,
              "err_carrier": 0, "err_timing": 0, "err_valid": 0, "vfy": 0}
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
    cand = {"cand_metric": metric, "cand_minus": minus, "cand_plus": plus, "cand_lo": minus, "cand_hi": plus,
            "cand_h": 3, "cand_v_re": 100, "cand_v_im": 0}
    word, info = frontend.detection_sync_slice(cand)
    st = frontend.SYNC_SLICE.unpack(word)
    print(f"metrics {minus}, {metric}, {plus}: fraction {info['delta']}/32, pos {st['pos']}")
    assert info["delta"] == delta and info["delta_f"] == delta
    assert st["freq"] == delta * frontend.ACQ_FREQ_STEP
    assert st["sym_next"] == (delta < 0)
    assert st["pos"] == 16384 * (delta if delta >= 0 else 32 + delta)


def test_hypothesis_bank_matches_rotation():
    rng = np.random.default_rng(60)
    for _ in range(200):
        segments = [tuple(int(v) for v in rng.integers(-768, 769, 2)) for _ in range(4)]
        bank = frontend.hypothesis_bank(segments)
        for h in range(-4, 5):
            exact = sum(complex(*c) * np.exp(-2j * np.pi * h * (2 * s - 3) * 3 / 128) for s, c in enumerate(segments))
            got = complex(*bank[h])
            spread = sum(abs(complex(*c)) for c in segments)
            assert abs(got - exact) < 2 + 0.0056 * spread, (h, got, exact)


def test_best_hypothesis_prefers_the_lowest_on_a_tie():
    metrics = {h: 10 for h in range(-4, 5)}
    metrics[4] = 99
    assert frontend.best_hypothesis(metrics) == (10, -3)
    metrics[1] = metrics[2] = 50
    assert frontend.best_hypothesis(metrics) == (50, 1)


@pytest.mark.parametrize("freq", [-0.02, -0.0117, 0.0, 0.003, 0.0176, 0.02])
def test_bank_finds_the_carrier_offset(freq):
    rng = np.random.default_rng(61)
    _, _, _, _, run = run_burst(rng, LEAD_PROFILE, esn0_db=20, freq=freq)
    info = run.detect_info[0]
    step = 2 * 3 / 1024
    print(f"offset {freq:+.4f}: hypothesis {info['hyp']}, refined {info['freq'] / 2 ** 31:+.4f} cycle per symbol")
    assert abs(info["hyp"] * step - freq) <= 0.5 * step + 1e-9
    assert abs(info["freq"] / 2 ** 31 - freq) < 0.0015


@pytest.mark.parametrize("metric, level, floor, thr, expected", [
    (1000, 300, 300, 49, True),
    (999, 300, 300, 49, False),
    (4000, 600, 100, 49, True),
    (3999, 600, 100, 49, False),
    (0, 0, 0, 0, True),
])
def test_threshold_and_strong_floor(metric, level, floor, thr, expected):
    # X = 2^19 * 1000 / 49 rounded down puts the threshold exactly at M = 1000
    x = (1000 << 19) // 49
    if level == 600:
        # At L = 6F the floor needs M * 2^16 * L^2 >= 13 X (L^2 - F^2)
        x = (4000 << 16) * 360000 // (13 * 350000)
    got = frontend.crosses(metric, x, level, floor, thr)
    print(f"M {metric}, X {x}, L {level}, F {floor}: crossing {got}")
    assert got == expected


def test_no_metric_before_a_full_history():
    rng = np.random.default_rng(62)
    cfg = make_config()
    i_val, q_val = burst.quantize_iq(channel.awgn(np.zeros(200, dtype=complex), 0, rng), 512)
    record = frontend.make_rec(frontend.COMMON.unpack(0), 1 << 415)
    for n in range(70):
        out = frontend.acq_step(frontend.sample_token(1, int(i_val[n]), int(q_val[n]), record), cfg)
        record = out.rec
        sv = frontend.SEARCH_VIEW.unpack(frontend.rec_view(record))
        assert ("metric" in out.extra) == (n + 1 >= 64)
        if n + 1 == 64:
            assert not out.extra["crossing"]
        if n + 1 < 64:
            assert sv["prev_metric"] == 0


def test_held_candidate_commits_after_the_hold():
    cfg = make_config()
    view = frontend.SEARCH_VIEW.pack({
        "fill": 128, "warm": 1, "cand_valid": 1, "cand_age": frontend.ACQ_HOLD - 1, "cand_h": 5,
        "cand_metric": 3000, "cand_minus": 900, "cand_plus": 1000, "cand_lo": 2000, "cand_hi": 1000,
        "cand_v_re": 0, "cand_v_im": 500,
    })
    rec = frontend.make_rec({"level": 200, "noise": 3000, "vfy": -5, "sym_cnt": 0}, view)
    out = frontend.acq_step(frontend.sample_token(6, 40, -40, rec), cfg)
    common = frontend.rec_common(out.rec)
    st = frontend.SYNC_SLICE.unpack(frontend.sync_slice(frontend.rec_view(out.rec)))
    delta_f = frontend.parabola_offset(2000, 3000, 1000)
    print(f"commit: mode {common['mode']}, hypothesis {out.extra['hyp']}, freq {st['freq']}, phase {st['phase']}")
    assert out.detect and common["mode"] == frontend.MODE_LEAD and common["vfy"] == 0 and common["noise"] == 3000
    assert st["freq"] == (64 + delta_f) * frontend.ACQ_FREQ_STEP
    assert st["phase"] == (frontend.cordic_angle(0, 500) * 256 + ((st["freq"] * 87) >> 9)) % (1 << 24)


def test_floor_warm_up_is_a_running_mean():
    rng = np.random.default_rng(53)
    cfg = make_config(noise_shift=8)
    i_val, q_val = burst.quantize_iq(channel.awgn(np.zeros(200, dtype=complex), 10, rng), 512)
    record, levels, floors = 0, [], []
    for n in range(200):
        out = frontend.acq_step(frontend.sample_token(1, int(i_val[n]), int(q_val[n]), record), cfg)
        record = out.rec
        common = frontend.rec_common(record)
        levels.append(common["level"])
        floors.append(common["noise"])

    # Recompute the floor on the wide accumulator with a shift of floor(log2(n)) for the n-th level, up to fill 127
    fx = 0
    for n, level in enumerate(levels[:127], start=1):
        fx = fx + ((2048 * level - fx) >> min(8, n.bit_length() - 1))
        assert floors[n - 1] == fx >> 7, n
    print(f"level after 127 samples {levels[126]}, floor {floors[126] / 16:.1f}, mean level {np.mean(levels[:127]):.1f}")
    assert abs(floors[126] / 16 - np.mean(levels[:127])) < 0.25 * np.mean(levels[:127])


@pytest.mark.parametrize("ahead", [0, 6, 16, 40])
def test_clean_start_ahead_of_a_preamble_detects(ahead):
    # The clean start (end of a burst or a failed verification) comes this many samples ahead of the preamble
    rng = np.random.default_rng(54 + ahead)
    cfg = make_config()
    b = burst.random_burst(rng, LEAD_PROFILE)
    delay = 500.0
    samples, _ = channel.receive(b, int(delay) + 300, channel.Impairments(delay=delay, esn0_db=14), rng)
    i_val, q_val = burst.quantize_iq(samples, 512)

    # Settle the level and floor on the lead-in, then restart the view as fol_mf leaves it
    record = 0
    for n in range(400):
        record = frontend.acq_step(frontend.sample_token(0, int(i_val[n]), int(q_val[n]), record), cfg).rec
    record = frontend.make_rec(frontend.rec_common(record), 1 << 415)
    detect_at = None
    for n in range(int(delay) - ahead, len(i_val)):
        out = frontend.acq_step(frontend.sample_token(0, int(i_val[n]), int(q_val[n]), record), cfg)
        record = out.rec
        if out.detect:
            detect_at = n
            break
    print(f"clean start {ahead} samples ahead: detection at {detect_at}, peak expected at {delay + 63}")
    assert detect_at is not None and abs(detect_at - frontend.ACQ_HOLD - (delay + 63)) <= 1


def lead_run(transmitted, profile, fade_en, rng, esn0_db=30.0):
    """Run a burst whose lead follows transmitted through a receiver expecting profile."""
    sent = burst.with_profile(profile, lead_pat=transmitted)
    b = burst.random_burst(rng, sent)
    impairments = channel.Impairments(delay=300.3, phase=0.4, freq=0.004, esn0_db=esn0_db)
    samples, _ = channel.receive(b, 300 + 2 * len(b.alpha) + 40, impairments, rng)
    i_val, q_val = burst.quantize_iq(samples, 512)
    cfg = make_config(profile, fade_en=fade_en)
    return frontend.run_channel(0, list(zip(i_val, q_val)), cfg, trace=True)


def verified_sum(run):
    values = [stages["mf"].extra["vfy"] for stages in run.trace if "vfy" in stages["mf"].extra]
    return values[-1] if values else None


def test_lead_mode_hands_over_to_verify_mode():
    rng = np.random.default_rng(63)
    run = lead_run(LEAD_PROFILE.lead_pat, LEAD_PROFILE, True, rng)
    modes = [frontend.rec_common(stages["mf"].rec)["mode"] for stages in run.trace]
    lead = LEAD_PROFILE.lead_len
    strobes = [frontend.rec_common(stages["mf"].rec)["sym_cnt"] for stages in run.trace
               if stages["sync"].interp_strobe and frontend.rec_common(stages["sync"].rec)["mode"] == frontend.MODE_LEAD]
    print(f"lead-mode strobe counts after each strobe {strobes}")
    assert strobes == list(range(1, lead - 13)) + [0]
    assert frontend.MODE_LEAD in modes and len(run.bursts) == 1
    outputs = sum(1 for stages in run.trace if "vfy" in stages["mf"].extra)
    assert outputs == lead - 5


@pytest.mark.parametrize("fade_en", [True, False], ids=["default", "lean"])
def test_verification_separates_lead_patterns(fade_en):
    rng = np.random.default_rng(64)
    profile = LEAD_PROFILE
    n = profile.lead_len - 5
    tau = profile.verify_thr >> 8
    h_min = n * (256 - tau) // 512 + 1
    own = profile.lead_pat
    mask_lead = (1 << profile.lead_len) - 1

    # Flip h_min verified symbols early in the lead, away from fol_fade's part
    flips = sum(1 << (5 + i) for i in range(h_min))
    other = own ^ flips
    complement = own ^ mask_lead
    results = {}
    for name, pattern in (("own", own), ("h_min apart", other), ("complement", complement)):
        run = lead_run(pattern, profile, fade_en, rng)
        results[name] = (len(run.bursts), len(run.false_alarms), verified_sum(run))
        print(f"{name}: jobs {results[name][0]}, failed verifications {results[name][1]}, "
              f"last vfy {results[name][2]}")
    assert results["own"][0] == 1 and results["own"][2] > 0
    assert results["h_min apart"][0] == 0 and results["h_min apart"][1] >= 1
    assert results["complement"][0] == 0 and results["complement"][1] >= 1


def test_verification_term_range():
    assert frontend.verify_term(1, 511, 0, 0) == 64
    assert frontend.verify_term(-1, 511, 512, 255) == (256 * -511 - 255 * 1023 + 1024) >> 11 == -191
    assert frontend.verify_term(1, 70, 10, 77) == (17920 - 77 * 80 + 1024) >> 11 == 6


def test_burst_gain_keeps_every_level_in_its_band():
    # Rebuild the gain from the specification's rule and check G * L for every level estimate
    table = [round(3712 / (17 + 2 * f)) for f in range(8)]
    products = []
    for level in range(2048):
        value = max(level, 16)
        msb = value.bit_length() - 1
        expected = (table[(value >> (msb - 3)) & 7], 8 - msb)
        assert frontend.sync_gain(level) == expected, level
        if level >= 16:
            products.append(expected[0] * 2.0 ** expected[1] / 128 * level)
    print(f"G * L from {min(products):.1f} to {max(products):.1f}")
    assert 436 <= min(products) and max(products) <= 491
    assert frontend.sync_gain(464) == (128, 0)


@pytest.mark.parametrize("quiet, level, dropped", [(1, 81, True), (1, 80, False), (0, 200, False)])
def test_quiet_candidate_is_dropped_when_a_burst_comes_into_sight(quiet, level, dropped):
    cfg = make_config()
    view = frontend.SEARCH_VIEW.pack({
        "fill": 128, "warm": 1, "cand_valid": 1, "cand_age": frontend.ACQ_HOLD - 1, "cand_h": 3,
        "cand_metric": 3000, "cand_minus": 900, "cand_plus": 1000, "cand_lo": 1000, "cand_hi": 1000,
        "cand_quiet": quiet,
    })
    rec = frontend.make_rec({"level": level, "noise": 16 * 40}, view)
    out = frontend.acq_step(frontend.sample_token(6, 40, -40, rec), cfg)
    common = frontend.rec_common(out.rec)
    print(f"quiet {quiet}, level {level} against floor 40: detect {out.detect}, mode {common['mode']}")
    assert out.detect == (not dropped)
    if dropped:
        assert common["mode"] == frontend.MODE_SEARCH and out.extra.get("dropped")
