"""Model self-tests: tracking, fade estimate and LLR scale."""

import re
from pathlib import Path

import numpy as np
import pytest

from model import burst, channel, float_rx, frontend

HEADER = Path(__file__).resolve().parents[3] / "sw" / "fol_regs.h"
PROFILE = burst.DEFAULT_PROFILE


def header_value(name):
    match = re.search(rf"#define {name} (0x[0-9A-Fa-f]+|\d+)u", HEADER.read_text())
    assert match, f"{name} is missing from the register header"
    return int(match.group(1), 0)


def track_token(sym_cnt, err_carrier, mode=frontend.MODE_TRACK):
    """A track-mode token whose record holds an error term, at a given symbol count."""
    common = frontend.COMMON.unpack(0)
    common.update(mode=mode, sym_cnt=sym_cnt, err_carrier=err_carrier, err_valid=1)
    view = frontend.with_sync_slice(0, frontend.SYNC_SLICE.pack({"marker": 1}))
    return frontend.Token(valid=1, ch=1, sample=(100, -50), rec=frontend.make_rec(common, view))


def sync_state(tok):
    return frontend.SYNC_SLICE.unpack(frontend.sync_slice(frontend.rec_view(tok.rec)))


def test_reset_settings_match_header():
    cfg = frontend.reset_config()
    gains = (cfg.carrier_kp | (cfg.carrier_ki << 4) | (cfg.carrier_kr << 8) | (cfg.timing_kp << 16)
             | (cfg.timing_ki << 20))
    want = {
        "FOL_LOOP_GAIN_RESET": gains,
        "FOL_DOPPLER_RATE_MAX_RESET": cfg.doppler_rate_max,
        "FOL_FADE_SHIFT_RESET": cfg.fade_shift,
        "FOL_FADE_SLOPE_MAX_RESET": cfg.fade_slope_max,
        "FOL_SNR_SHIFT_RESET": cfg.snr_shift,
        "FOL_LLR_SCALE_MAX_RESET": cfg.llr_scale_max,
    }
    for name, value in want.items():
        print(f"{name} = {value:#x}")
        assert header_value(name) == value, name
    default = frontend.Config()
    for name in ("carrier_kp", "carrier_ki", "carrier_kr", "timing_kp", "timing_ki", "doppler_rate_max",
                 "fade_shift", "fade_slope_max", "snr_shift", "llr_scale_max"):
        assert getattr(default, name) == getattr(cfg, name), name


def test_reset_profile_matches_header():
    words = frontend.profile_words(burst.DEFAULT_PROFILE)
    for name, value in zip(("K", "FRAME", "LEAD", "PILOT", "CODE", "QPP", "VERIFY"), words):
        print(f"FOL_PROF_{name}_RESET = {value:#010x}")
        assert header_value(f"FOL_PROF_{name}_RESET") == value, name
    cfg = frontend.reset_config()
    assert all(copy == burst.DEFAULT_PROFILE for pair in cfg.prof for copy in pair)


@pytest.mark.parametrize("sym_cnt,step", [(0, 0), (9, 0), (135, 0), (136, 1), (263, 1), (264, 2), (4095, 2)])
def test_carrier_loop_narrows(sym_cnt, step):
    cfg = frontend.Config(carrier_kp=4, carrier_ki=10, doppler_rate_max=0)
    ec = 100
    out = frontend.sync_step(track_token(sym_cnt, ec), cfg)
    assert frontend.loop_step(sym_cnt) == step
    state = sync_state(out)

    # Undo the NCO advance of the sample to get the loop's phase step
    advance = (state["freq"] >> 8) % (1 << 24)
    phase_step = (state["phase"] - advance) % (1 << 24)
    print(f"sym_cnt {sym_cnt}: step {step}, phase step {phase_step}, frequency {state['freq']}")
    assert phase_step == (ec << 14) >> (4 + step)
    assert state["freq"] == (ec << 22) >> (10 + 2 * step)


def test_loop_shifts_saturate():
    cfg = frontend.Config(carrier_kp=14, carrier_ki=14, doppler_rate_max=0)
    state = sync_state(frontend.sync_step(track_token(1000, 200), cfg))
    assert state["freq"] == (200 << 22) >> 15


def known_strobes(profile, count):
    return [s for s in range(count) if frontend._fade_known(s, profile) is not None]


def test_fade_uses_every_pilot_of_a_group():
    profile = burst.with_profile(PROFILE, d=32, p=4, pilot_pat=0x6)
    first_group = [10 + 32 + i for i in range(4)]
    marks = {s: frontend._fade_known(s, profile) for s in first_group}
    print("first group", marks)
    assert [m[2] for m in marks.values()] == [1, 2, 3, 4]
    assert [m[3] for m in marks.values()] == [False, False, False, True]

    # Data neighbours count as 0: pilot 0 sees only pilot 1, pilot 3 only pilot 2
    signs = [1 - 2 * ((0x6 >> i) & 1) for i in range(4)]
    assert marks[first_group[0]][1] == signs[1]
    assert marks[first_group[3]][1] == -signs[2]

    # The last group has no data after it, so the estimate never uses it
    last = 10 + frontend.spilled_count(profile)
    assert not [s for s in known_strobes(profile, last) if s > 10 + frontend.spilled_count(profile) - 4]


def test_single_pilot_groups_update_the_estimate():
    profile = burst.with_profile(PROFILE, d=16, p=1)
    strobes = [s for s in known_strobes(profile, 200) if s >= 10]
    assert strobes and all(frontend._fade_known(s, profile)[3] for s in strobes)


def fade_run(profile, cfg, gain, esn0_db, rng):
    """Strobes of a burst (peaks of h0 at level 2,048) through fade_step; the estimate after each.

    Only the symbol instants are fed, one per slot, because only they move the estimate.
    """
    b = burst.random_burst(rng, profile)
    t = 24 + profile.lead_len + np.arange(14 + b.num_syms)
    wave = burst.waveform(b, t) * gain
    if esn0_db is not None:
        wave = channel.awgn(wave, esn0_db, rng, abs(gain))
    x = np.round(wave * 2048)
    common = frontend.COMMON.unpack(0)
    common.update(mode=frontend.MODE_VERIFY)
    rec = frontend.make_rec(common, 0)
    estimates = []
    for value in x:
        tok = frontend.Token(valid=1, ch=0, rec=rec, interp_cnt=1, interp_strobe=1,
                             interp=[(int(value.real), int(value.imag)), (0, 0)])
        rec = frontend.fade_step(tok, cfg).rec
        st = frontend.FADE_SLICE.unpack(frontend._slice(frontend.rec_view(rec), frontend.FADE_BASE, 64))
        estimates.append(complex(st["g_re"], st["g_im"]))
        common = frontend.rec_common(rec)
        common["sym_cnt"] += 1
        rec = frontend.make_rec(common, frontend.rec_view(rec))
    return np.array(estimates)


def test_fade_group_update_is_smoothed():
    profile = burst.with_profile(PROFILE, k=512, f1=31, f2=266)
    rng = np.random.default_rng(3)
    true_gain = 0.8 * np.exp(0.6j)
    spread = {}
    for gain_shift in (0, 3):
        cfg = frontend.Config(prof=[[profile, profile] for _ in range(8)], fade_shift=10,
                              fade_slope_max=gain_shift << 8)
        runs = [fade_run(profile, cfg, true_gain, 3.0, rng) for _ in range(3)]
        after = np.concatenate([run[400:] for run in runs])
        angle = np.angle(after * np.conj(true_gain))
        spread[gain_shift] = float(np.std(angle))
        print(f"smoothing shift {gain_shift}: phase spread of the estimate {spread[gain_shift]:.3f} rad, "
              f"mean magnitude {np.mean(np.abs(after)):.0f}")
    assert spread[3] < 0.6 * spread[0]


def test_fade_estimate_noiseless_level():
    profile = burst.with_profile(PROFILE, k=128, f1=7, f2=74)
    cfg = frontend.Config(prof=[[profile, profile] for _ in range(8)])
    est = fade_run(profile, cfg, np.exp(-1.0j), None, np.random.default_rng(5))
    settled = est[60:]
    print(f"noiseless estimate {settled[0]:.0f}, phase error {np.degrees(np.angle(settled[0]) + 1.0):.1f} deg")
    assert np.all(np.abs(np.angle(settled) + 1.0) < 0.1)
    assert np.all(np.abs(np.abs(settled) - 1024) < 200)


def test_llr_units_are_quarter_llr():
    amp, sigma = 4 * 68, 40.0
    pow_ = int(round((amp / 4) ** 2 + sigma ** 2))
    cfg = frontend.Config(llr_scale_max=255)
    _, m1, m = frontend.mf_scale(amp, pow_, cfg)
    natural = 2 * (amp / 4) / sigma ** 2
    print(f"scale {m / 4096:.4f} per y unit, natural LLR {natural:.4f} per y unit")
    assert abs(m / 4096 - 4 * natural) < 0.02 * 4 * natural


def raw_sign_errors(fade_en, count, esn0_db, seed):
    cfg = frontend.Config(prof=[[PROFILE, PROFILE] for _ in range(8)], fade_en=fade_en)
    rng = np.random.default_rng(seed)
    fixed = twin = symbols = 0
    for _ in range(count):
        b = burst.random_burst(rng, PROFILE)
        imp = channel.random_impairments(rng, max_freq=0.019, delay_range=(200.0, 240.0), esn0_db=esn0_db)
        samples, fade = channel.receive(b, int(imp.delay) + 2 * len(b.alpha) + 32, imp, rng)
        i_val, q_val = burst.quantize_iq(samples, 512)
        run = frontend.run_channel(0, list(zip(i_val.tolist(), q_val.tolist())), cfg)
        reference = float_rx.front_end(samples, b, imp, fade)
        good = [x for x in run.bursts if abs(x.detect_sample - (imp.delay + 63 + frontend.ACQ_HOLD)) <= 3]
        if not good:
            continue
        fixed += int(np.sum(np.sign(good[0].llrs) != b.spilled_p))
        twin += int(np.sum(np.sign(reference.llr) != b.spilled_p))
        symbols += len(b.spilled_p)
    return fixed / symbols, twin / symbols


@pytest.mark.parametrize("fade_en", [True, False], ids=["default", "lean"])
def test_raw_sign_errors_near_float_twin(fade_en):
    fixed, twin = raw_sign_errors(fade_en, 16, 3.0, 11)
    print(f"Es/N0 3 dB, fade {fade_en}: raw sign errors fixed {fixed:.4f}, floating-point twin {twin:.4f}")
    assert fixed < 2.0 * twin
