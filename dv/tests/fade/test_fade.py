"""fol_fade unit test: every output token against the model's fade_step, plus directed checks."""

import sys
from pathlib import Path

import cocotb
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "mf"))
import stage_unit as su  # noqa: E402
from common import runner  # noqa: E402
from model import burst as tx  # noqa: E402
from model import frontend as fe  # noqa: E402

TIMEOUT_US = 3000
PROFILE = tx.DEFAULT_PROFILE


def count_strobes(rec, group):
    """Advance sym_cnt as fol_mf does after the stage, one per strobed interpolant."""
    common = fe.rec_common(rec)
    common["sym_cnt"] += sum(1 for g in group if g[1])
    return fe.make_rec(common, fe.rec_view(rec))


async def run_stream(drv, cfg, slots, rec, ch=6, label=""):
    """Drive one channel's slots, compare every token with the model, return (group, token) pairs."""
    outputs = []
    for n, group in enumerate(slots):
        tok = su.interp_token(group, rec, ch)
        want = fe.fade_step(tok, cfg)
        got = await drv.slot(tok)
        diff = su.token_diff(got, want)
        if diff:
            gs = fe.FADE_SLICE.unpack((fe.rec_view(got.rec) >> fe.FADE_BASE) & ((1 << 64) - 1))
            ws = fe.FADE_SLICE.unpack((fe.rec_view(want.rec) >> fe.FADE_BASE) & ((1 << 64) - 1))
            drv.dut._log.error("slot %d sym_cnt %d: got %s, expected %s", n,
                               fe.rec_common(tok.rec)["sym_cnt"], gs, ws)
        assert not diff, (f"{label} slot {n}: token fields {diff} differ, record fields "
                          f"{su.track_diff(got.rec, want.rec)}")
        outputs.append((group, got))
        rec = count_strobes(got.rec, group)
    return outputs


def with_accumulator(rec, value):
    """Set both group accumulator parts of a record."""
    view = fe.rec_view(rec)
    mask = (1 << 64) - 1
    st = fe.FADE_SLICE.unpack((view >> fe.FADE_BASE) & mask)
    st["acc_re"] = st["acc_im"] = value
    view = (view & ~(mask << fe.FADE_BASE)) | (fe.FADE_SLICE.pack(st) << fe.FADE_BASE)
    return fe.make_rec(fe.rec_common(rec), view)


def with_gain(rec, gain, slope):
    """Set both parts of the gain estimate and of its slope in a record."""
    view = fe.rec_view(rec)
    mask = (1 << 64) - 1
    st = fe.FADE_SLICE.unpack((view >> fe.FADE_BASE) & mask)
    st["g_re"] = st["g_im"] = gain
    st["slope_re"] = st["slope_im"] = slope
    view = (view & ~(mask << fe.FADE_BASE)) | (fe.FADE_SLICE.pack(st) << fe.FADE_BASE)
    return fe.make_rec(fe.rec_common(rec), view)


def wrap(angle):
    return (angle + np.pi) % (2 * np.pi) - np.pi


def gain_of(rec):
    st = fe.FADE_SLICE.unpack((fe.rec_view(rec) >> fe.FADE_BASE) & ((1 << 64) - 1))
    return complex(st["g_re"], st["g_im"]), (st["slope_re"], st["slope_im"])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_phase_ramp(dut):
    """The estimate follows a slow phase rotation through the pilot groups."""
    profile = tx.with_profile(PROFILE, k=128, f1=7, f2=74, d=60, p=4)
    cfg = su.make_config(profile, fade_slope_max=63, fade_shift=6)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(31)
    burst = tx.random_burst(rng, profile)
    phase0, freq = 0.7, 0.0005
    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=15.0, phase=phase0, freq=freq),
                           rng)
    outputs = await run_stream(drv, cfg, slots, su.detection_record(), label="ramp")

    # Compare the estimate's angle with the channel phase after the second pilot group
    first_data = 32 + profile.lead_len
    settle = first_data + 2 * (profile.d + profile.p) + 2
    errors = []
    for group, tok in outputs:
        for t, is_strobe, _, _ in group:
            if is_strobe and settle <= t < first_data + burst.num_syms:
                gain, _ = gain_of(tok.rec)
                errors.append(wrap(np.angle(gain) - (phase0 + 2 * np.pi * freq * t)))
    errors = np.abs(np.array(errors))
    dut._log.info("phase ramp: %d strobes checked, worst error %.3f rad, mean %.3f rad",
                  len(errors), errors.max(), errors.mean())
    assert len(errors) > 50, "too few strobes after settling"
    # Two interior pilot symbols per group leave about 0.1 rad of noise at 15 dB
    assert errors.mean() < 0.1, f"estimate lags the rotation by {errors.mean():.3f} rad on average"
    assert errors.max() < 0.25, f"estimate lags the rotation by up to {errors.max():.3f} rad"
    _, slope = gain_of(outputs[-1][1].rec)
    assert slope != (0, 0), "slope never left 0 on a rotating channel"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_compensates(dut):
    """After the first pilot group, premultiplied strobes have the phase of the ideal waveform."""
    cfg = su.make_config(PROFILE, fade_slope_max=63, fade_shift=6)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(32)
    burst = tx.random_burst(rng, PROFILE)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, phase=-2.4, freq=0.0005), rng)
    outputs = await run_stream(drv, cfg, slots, su.detection_record(), label="compensate")
    first_data = 32 + PROFILE.lead_len
    angles = []
    levels = []
    for group, tok in outputs:
        for k, (t, is_strobe, _, _) in enumerate(group):
            if is_strobe and first_data + PROFILE.d + PROFILE.p + 2 <= t < first_data + burst.num_syms:
                ideal = complex(tx.waveform(burst, np.array([t]))[0])
                re, im = tok.interp[k]
                angles.append(abs(wrap(np.angle(complex(re, im) / ideal))))
                levels.append(abs(complex(re, im)))
    dut._log.info("compensated strobes: %d, worst angle %.3f rad, level %.0f to %.0f",
                  len(angles), max(angles), min(levels), max(levels))
    assert max(angles) < 0.1, "a compensated strobe is off the ideal waveform's phase"
    assert 1500 < float(np.median(levels)) < 3000, "premultiplied level off the nominal"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_amplitude(dut):
    """A slow amplitude fade and short pilot groups, bit-exact with the model at 8 dB."""
    profile = tx.with_profile(PROFILE, d=40, p=3, pilot_pat=0x5)
    cfg = su.make_config(profile, fade_slope_max=20, fade_shift=5)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(33)
    burst = tx.random_burst(rng, profile)

    def gain(t):
        return (1.0 - 0.5 * np.sin(2 * np.pi * t / 400)) * np.exp(1j * 0.3)

    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=8.0, gain=gain), rng)
    outputs = await run_stream(drv, cfg, slots, su.detection_record(), label="amplitude")
    mags = [abs(gain_of(tok.rec)[0]) for _, tok in outputs]
    dut._log.info("amplitude fade: |g| from %.0f to %.0f", min(mags[40:]), max(mags[40:]))
    assert max(mags[40:]) > 1.5 * min(mags[40:]), "estimate does not follow the amplitude"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_pass_through(dut):
    """Empty, reset and search-mode tokens pass unchanged."""
    cfg = su.make_config(PROFILE)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    search = fe.make_rec(fe.COMMON.unpack(0) | {"level": 300}, 0x5A5A << 300)
    cases = [
        ("empty", fe.Token(valid=0, rec=search, interp_cnt=1, interp=[(5, 6), (0, 0)])),
        ("reset", fe.Token(valid=1, is_reset=1, ch=4, rec=0, interp_cnt=1, interp_strobe=1,
                           interp=[(900, -300), (0, 0)])),
        ("search", fe.Token(valid=1, ch=4, rec=search, interp_cnt=2, interp_strobe=2,
                            interp=[(900, -300), (-20, 40)])),
    ]
    for name, tok in cases:
        got = await drv.slot(tok)
        assert not su.token_diff(got, tok), f"{name}: fields {su.token_diff(got, tok)} changed"
        want = fe.fade_step(tok, cfg)
        assert not su.token_diff(got, want), f"{name}: differs from the model"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_reset_mid_burst(dut):
    """A reset in the middle of a slot clears the output, and the stream resumes from its record."""
    cfg = su.make_config(PROFILE, fade_slope_max=63, fade_shift=6)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(45)
    burst = tx.random_burst(rng, PROFILE)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=10.0, phase=1.0), rng)
    cut = 150
    outputs = await run_stream(drv, cfg, slots[:cut], su.detection_record(), label="before")
    rec = count_strobes(outputs[-1][1].rec, outputs[-1][0])
    got = await drv.reset_in_slot(su.interp_token(slots[cut], rec), cycles_in=11)
    assert fe.pack_token(got) == 0, "output token not cleared by reset"
    dut._log.info("reset in slot %d, resuming in the first cycle after reset", cut)
    more = await run_stream(drv, cfg, slots[cut:], rec, label="after")
    assert len(more) == len(slots) - cut


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_strong_signal(dut):
    """A clean burst far above the nominal level fills the pattern accumulators, bit-exact with the model."""
    profile = tx.with_profile(PROFILE, lead_len=32, d=128, p=16, lead_pat=0x0, pilot_pat=0x0)
    cfg = su.make_config(profile, fade_slope_max=63, fade_shift=6)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(51)
    burst = tx.random_burst(rng, profile)

    # Drive eight times the nominal level, so every pattern product clips at 63
    slots = su.slot_groups(su.burst_interpolants(burst, rng, phase=0.4, level=8 * su.LEVEL), rng)
    outputs = await run_stream(drv, cfg, slots, su.detection_record(), label="strong")
    gains = [gain_of(tok.rec)[0] for _, tok in outputs]
    peak = max(max(abs(g.real), abs(g.imag)) for g in gains)
    dut._log.info("strong signal: %d slots match the model, peak gain component %d", len(outputs), peak)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_accumulator_limits(dut):
    """Records entered with the group accumulators at their 12-bit limits saturate as the model does."""
    profile = tx.with_profile(PROFILE, lead_len=32, d=128, p=16, lead_pat=0x0, pilot_pat=0x0)
    cfg = su.make_config(profile, fade_slope_max=63, fade_shift=6)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(52)
    burst = tx.random_burst(rng, profile)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, phase=0.4, level=8 * su.LEVEL), rng)

    # Run the burst in pieces, each from a record at the upper or lower limit
    rec = su.detection_record()
    piece_len = 12
    for start in range(0, len(slots), piece_len):
        limit = 2047 if (start // piece_len) % 2 == 0 else -2048
        piece = slots[start:start + piece_len]
        outputs = await run_stream(drv, cfg, piece, with_accumulator(rec, limit),
                                   label=f"limit {limit} from slot {start}")
        rec = count_strobes(outputs[-1][1].rec, outputs[-1][0])
    dut._log.info("accumulator limits: %d pieces of %d slots match the model",
                  -(-len(slots) // piece_len), piece_len)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_gain_limits(dut):
    """Records entered with the gain at its limits and a full slope saturate the prediction as the model does."""
    cfg = su.make_config(PROFILE, fade_slope_max=63, fade_shift=6)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(53)
    burst = tx.random_burst(rng, PROFILE)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=12.0, phase=-0.7), rng)

    # Run the burst in pieces, each from a record at the upper or lower limit
    rec = su.detection_record()
    piece_len = 10
    for start in range(0, len(slots), piece_len):
        gain, slope = (4095, 63) if (start // piece_len) % 2 == 0 else (-4096, -63)
        piece = slots[start:start + piece_len]
        outputs = await run_stream(drv, cfg, piece, with_gain(rec, gain, slope),
                                   label=f"gain {gain} from slot {start}")
        rec = count_strobes(outputs[-1][1].rec, outputs[-1][0])
    dut._log.info("gain limits: %d pieces of %d slots match the model", -(-len(slots) // piece_len), piece_len)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fade_smoothed_groups(dut):
    """Smoothing on, so every pilot counts, with 16-symbol pilot groups, bit-exact with the model."""
    profile = tx.with_profile(PROFILE, d=48, p=16, pilot_pat=0x9C35)
    cfg = su.make_config(profile, fade_slope_max=(3 << 8) | 40, fade_shift=5)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(54)
    burst = tx.random_burst(rng, profile)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=10.0, phase=2.2, freq=-0.0004), rng)
    outputs = await run_stream(drv, cfg, slots, su.detection_record(), label="smoothed")
    gains = [gain_of(tok.rec)[0] for _, tok in outputs]
    dut._log.info("smoothed groups: %d slots match the model, final |g| %.0f", len(outputs), abs(gains[-1]))


def test_fade():
    rtl = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_fade",
        sources=[rtl / "fol_pkg.sv", rtl / "fol_fade_pkg.sv", rtl / "fol_div.sv",
                 rtl / "fol_slot_input.sv", rtl / "fol_fade.sv"],
        test_module="test_fade",
        test_dir=Path(__file__).parent,
        build_name="fade",
    )
