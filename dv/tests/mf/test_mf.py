"""fol_mf unit test: every output token against the model's mf_step, plus directed checks."""

from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import stage_unit as su
from common import runner
from model import burst as tx
from model import frontend as fe

TIMEOUT_US = 3000
PROFILE = tx.DEFAULT_PROFILE


async def run_burst(drv, cfg, slots, rec, ch=3, label=""):
    """Drive the slots of one channel, compare every token with the model, return the outputs."""
    outputs = []
    for n, group in enumerate(slots):
        tok = su.interp_token(group, rec, ch)
        want = fe.mf_step(tok, cfg)
        got = await drv.slot(tok)
        diff = su.token_diff(got, want)
        assert not diff, (f"{label} slot {n}: token fields {diff} differ, record fields "
                          f"{su.track_diff(got.rec, want.rec)}")
        outputs.append(got)
        rec = got.rec
    return outputs, rec


def spilled(outputs):
    return [t for t in outputs if t.sym_valid]


def check_burst_end(outputs, burst, seq_before, label):
    """Symbol indices, the last flag and the record after the last symbol."""
    syms = spilled(outputs)
    assert [t.sym_idx for t in syms] == list(range(burst.num_syms)), f"{label}: sym_idx sequence"
    lasts = [n for n, t in enumerate(syms) if t.sym_last]
    assert lasts == [burst.num_syms - 1], f"{label}: sym_last on {lasts}"
    end = next(t for t in outputs if t.sym_last)
    common = fe.rec_common(end.rec)
    assert common["mode"] == fe.MODE_SEARCH and common["hold"] == 0, f"{label}: end mode"
    assert common["seq"] == (seq_before + 1) % 65536, f"{label}: seq {common['seq']}"
    assert common["sym_cnt"] == 0 and common["err_valid"] == 0, f"{label}: end counters"
    assert sum(t.verify_pass for t in outputs) == 1, f"{label}: verify_pass count"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_clean_burst(dut):
    """A clean burst gives LLR signs equal to the sent p, every index once and a closed burst."""
    cfg = su.make_config(PROFILE, llr_scale_max=96)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(21)
    burst = tx.random_burst(rng, PROFILE)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=30.0), rng)
    outputs, _ = await run_burst(drv, cfg, slots, su.detection_record(seq=41), label="clean")
    syms = spilled(outputs)
    dut._log.info("clean burst: %d symbols, %d slots", len(syms), len(slots))

    check_burst_end(outputs, burst, 41, "clean")
    llr = np.array([t.llr for t in syms])
    sent = burst.spilled_p
    wrong = int(np.sum(np.sign(llr) != sent))
    assert wrong == 0, f"{wrong} LLR signs differ from the sent p"

    # Cap and ISI weight
    scales = {t.llr_scale for t in syms}
    assert max(scales) <= 96, f"llr_scale above the cap: {sorted(scales)}"
    assert {t.isi_w for t in syms} == {1}, "ISI weight not 1 at the capped scale"
    assert np.mean(np.abs(llr)) > 18, f"mean |LLR| {np.mean(np.abs(llr)):.1f} too small"
    assert drv.false_alarms == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_saturation(dut):
    """At 20 dB the uncapped scale clips most LLRs, while the capped scale keeps R0 inside the range."""
    rng = np.random.default_rng(5)
    burst = tx.random_burst(rng, PROFILE)
    interps = su.burst_interpolants(burst, rng, esn0_db=20.0)
    slots = su.slot_groups(interps, rng)
    results = {}
    for cap in (255, 96):
        cfg = su.make_config(PROFILE, llr_scale_max=cap)
        if cap == 255:
            drv = su.SlotDriver(dut, cfg)
            await drv.start()
        else:
            drv.set_cfg(cfg)
        outputs, _ = await run_burst(drv, cfg, slots, su.detection_record(seq=3), label=f"cap {cap}")
        syms = spilled(outputs)
        llr = np.array([t.llr for t in syms])
        clipped = float(np.mean(np.abs(llr) == 31))
        results[cap] = (clipped, syms[-1].llr_scale, syms[-1].isi_w)
        dut._log.info("cap %d: %.0f%% clipped, llr_scale %d, isi_w %d, snr_est %d", cap,
                      100 * clipped, syms[-1].llr_scale, syms[-1].isi_w, syms[-1].snr_est)
        assert np.all(np.sign(llr) == burst.spilled_p), f"cap {cap}: sign errors at 20 dB"
    assert results[255][0] > 0.9, "uncapped LLRs do not saturate at 20 dB"
    assert results[255][1] > 124, "uncapped nominal amplitude not above the 6-bit range"
    assert results[96][0] < 0.05, "capped LLRs still clip"
    assert results[96][1] <= 96 and results[96][2] == 1, "capped scale or ISI weight wrong"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_false_alarm(dut):
    """Noise fails verification at strobe 13: false alarm, search mode, no symbols."""
    cfg = su.make_config(PROFILE)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(77)
    for trial in range(3):
        interps = su.noise_interpolants(rng, 60)
        slots = su.slot_groups(interps, rng)
        before = drv.false_alarms
        outputs, rec = await run_burst(drv, cfg, slots, su.detection_record(seq=9),
                                       label=f"noise {trial}")
        fails = [n for n, t in enumerate(outputs) if t.verify_fail]
        assert len(fails) == 1, f"trial {trial}: verify_fail in slots {fails}"
        assert drv.false_alarms - before == 1, f"trial {trial}: false-alarm pulses"
        assert not any(t.sym_valid or t.verify_pass for t in outputs), f"trial {trial}: output"
        common = fe.rec_common(rec)
        assert common["mode"] == fe.MODE_SEARCH and common["hold"] == 0, f"trial {trial}: mode"
        assert common["seq"] == 9 and common["sym_cnt"] == 0, f"trial {trial}: counters"
        dut._log.info("noise trial %d: false alarm in slot %d", trial, fails[0])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_pass_through(dut):
    """Empty, reset and search-mode tokens pass with the matched-filter outputs at 0."""
    cfg = su.make_config(PROFILE)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(3)
    search = fe.make_rec(fe.COMMON.unpack(0) | {"level": 300, "noise": 77}, 0x1234 << 200)
    cases = [
        ("empty", fe.Token(valid=0, rec=search, llr=5, sym_valid=1)),
        ("reset", fe.Token(valid=1, is_reset=1, ch=4, rec=0, interp_cnt=1, interp_strobe=1,
                           interp=[(900, -300), (0, 0)], sym_valid=1, snr_est=3)),
        ("search", fe.Token(valid=1, ch=4, rec=search, interp_cnt=1, interp_strobe=1,
                            interp=[(900, -300), (0, 0)])),
        ("no interpolant", su.interp_token([], su.detection_record())),
    ]
    for name, tok in cases:
        for _ in range(2):
            want = fe.mf_step(tok, cfg)
            got = await drv.slot(tok)
            assert not su.token_diff(got, want), f"{name}: fields {su.token_diff(got, want)}"
            assert got.rec == tok.rec, f"{name}: record changed"
            tok.rec = int(rng.integers(0, 1 << 62)) << 300 if name == "empty" else tok.rec
    assert drv.false_alarms == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_two_channels(dut):
    """Two channels on different profiles, interleaved slot by slot, each bit-exact at 4 dB."""
    profile_b = tx.with_profile(PROFILE, lead_len=30, d=40, p=5, pilot_pat=0x13,
                                lead_pat=0x2C7B19E5)
    cfg = su.make_config(PROFILE, llr_scale_max=96, snr_shift=5)
    cfg.prof[2] = [profile_b, profile_b]
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(8)
    bursts = [tx.random_burst(rng, PROFILE), tx.random_burst(rng, profile_b)]
    streams = [su.slot_groups(su.burst_interpolants(b, rng, esn0_db=4.0, phase=0.1), rng)
               for b in bursts]
    recs = [su.detection_record(seq=100), su.detection_record(prof_idx=2, seq=65535)]
    outputs = [[], []]
    for n in range(max(len(s) for s in streams)):
        for index, ch in ((0, 3), (1, 9)):
            if n >= len(streams[index]):
                continue
            tok = su.interp_token(streams[index][n], recs[index], ch)
            want = fe.mf_step(tok, cfg)
            got = await drv.slot(tok)
            diff = su.token_diff(got, want)
            assert not diff, (f"channel {ch} slot {n}: fields {diff}, record "
                              f"{su.track_diff(got.rec, want.rec)}")
            recs[index] = got.rec
            outputs[index].append(got)
    for index, seq in ((0, 100), (1, 65535)):
        check_burst_end(outputs[index], bursts[index], seq, f"channel {index}")
        llr = np.array([t.llr for t in spilled(outputs[index])])
        agree = float(np.mean(np.sign(llr) == bursts[index].spilled_p))
        dut._log.info("channel %d: %d symbols, %.1f%% hard decisions right", index, len(llr),
                      100 * agree)
        assert agree > 0.85, f"channel {index}: only {agree:.2f} of the signs agree at 4 dB"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_reset_mid_burst(dut):
    """A reset in the middle of a slot clears the output; the next slot, in the first cycle after
    reset, continues the burst from its record bit-exactly."""
    cfg = su.make_config(PROFILE, llr_scale_max=96)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(44)
    burst = tx.random_burst(rng, PROFILE)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=10.0), rng)
    cut = 60
    outputs, rec = await run_burst(drv, cfg, slots[:cut], su.detection_record(seq=5), label="before")
    got = await drv.reset_in_slot(su.interp_token(slots[cut], rec))
    assert fe.pack_token(got) == 0, "output token not cleared by reset"
    dut._log.info("reset in slot %d, resuming in the first cycle after reset", cut)
    more, _ = await run_burst(drv, cfg, slots[cut:], rec, label="after")
    check_burst_end(outputs + more, burst, 5, "reset")
    assert drv.false_alarms == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_lead_mode(dut):
    """A burst entered in lead mode, as fol_acq leaves it, switches to verification and closes bit-exactly."""
    cfg = su.make_config(PROFILE, llr_scale_max=96)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(46)
    burst = tx.random_burst(rng, PROFILE)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=12.0, phase=0.4, lead=True), rng)
    rec = su.detection_record(seq=12, mode=fe.MODE_LEAD)
    outputs, _ = await run_burst(drv, cfg, slots, rec, label="lead")
    modes = [fe.rec_common(t.rec)["mode"] for t in outputs]
    switch = modes.index(fe.MODE_VERIFY)
    dut._log.info("lead mode: verification from slot %d of %d, %d symbols", switch, len(slots),
                  len(spilled(outputs)))
    assert switch > 0 and all(m == fe.MODE_LEAD for m in modes[:switch]), "lead mode left early"
    check_burst_end(outputs, burst, 12, "lead")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_full_scale(dut):
    """Full-scale interpolants through a flat coefficient set clip y, the amplitude and the power as the model does."""
    cfg = su.make_config(PROFILE, mf_coef=[2047] * 16, snr_shift=0, llr_scale_max=0)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    common = fe.COMMON.unpack(0)
    common.update(mode=fe.MODE_TRACK, hold=1, prof_idx=0, prof_copy=1, sym_cnt=20, seq=7)
    start = fe.make_rec(common, su.SYNC_MARKER)

    # Phasors turning by 0 and by +-45 degrees per interpolant, strobed on every other one
    for step in (0, 1, -1):
        interps = []
        for n in range(48):
            x = 32767 * np.exp(1j * np.pi / 4 * step * n)
            interps.append((0.0, n % 2 == 1, int(np.round(x.real)), int(np.round(x.imag))))
        outputs, rec = await run_burst(drv, cfg, su.slot_groups(interps, np.random.default_rng(step + 60)),
                                       start, label=f"turn {step}")
        syms = spilled(outputs)
        mf = fe.MF_SLICE.unpack(fe.rec_view(rec) & ((1 << 192) - 1))
        dut._log.info("turn %+d: %d symbols, LLRs %s, mode %d, amp %d, pow %d", step, len(syms),
                      sorted({t.llr for t in syms}), fe.rec_common(rec)["mode"], mf["amp"], mf["pow"])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_verify_limits(dut):
    """Verification sums entered at their 12-bit limits saturate as the model does."""
    cfg = su.make_config(PROFILE, llr_scale_max=96)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(47)
    burst = tx.random_burst(rng, PROFILE)
    clean = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=20.0, level=2 * su.LEVEL), rng)
    noise = su.slot_groups(su.noise_interpolants(rng, 60, level=2 * su.LEVEL), rng)
    for name, slots, vfy in (("clean", clean[:40], 2047), ("noise", noise, -2048)):
        before = drv.false_alarms
        outputs, rec = await run_burst(drv, cfg, slots, su.detection_record(seq=2, vfy=vfy), label=name)
        dut._log.info("%s from %d: verify pass %d, fail %d, false alarms %d", name, vfy,
                      sum(t.verify_pass for t in outputs), sum(t.verify_fail for t in outputs),
                      drv.false_alarms - before)


def model_verify_sum(cfg, slots, rec):
    """Verification sum of the model on the token that decides, and whether it passed."""
    for group in slots:
        want = fe.mf_step(su.interp_token(group, rec), cfg)
        if want.verify_pass or want.verify_fail:
            return fe.rec_common(want.rec)["vfy"], bool(want.verify_pass)
        rec = want.rec
    raise AssertionError("stimulus: no verification in the slots")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_verify_zero_sum(dut):
    """A verification sum that ends at exactly 0 fails, because a pass needs vfy > 0."""
    cfg = su.make_config(PROFILE, llr_scale_max=96)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(53)
    burst = tx.random_burst(rng, PROFILE)
    slots = su.slot_groups(su.burst_interpolants(burst, rng, esn0_db=30.0), rng)[:60]

    # Enter the record with the negated sum of the clean lead
    clean_sum, passed = model_verify_sum(cfg, slots, su.detection_record(seq=6))
    assert passed and 0 < clean_sum < 2048, f"stimulus: clean lead sums to {clean_sum}"
    rec = su.detection_record(seq=6, vfy=-clean_sum)
    final_sum, passed = model_verify_sum(cfg, slots, rec)
    assert final_sum == 0 and not passed, f"stimulus: model ends at {final_sum}, pass {passed}"
    dut._log.info("clean lead sums to %d, record entered with vfy %d", clean_sum, -clean_sum)

    # Compare every token and check the failure
    outputs, rec = await run_burst(drv, cfg, slots, rec, label="zero sum")
    fails = [n for n, t in enumerate(outputs) if t.verify_fail]
    assert len(fails) == 1 and not any(t.verify_pass for t in outputs), f"verify_fail in slots {fails}"
    assert drv.false_alarms == 1, f"{drv.false_alarms} false-alarm pulses"
    assert not any(t.sym_valid for t in outputs), "symbols output after a failed verification"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def mf_false_alarm_reset(dut):
    """A reset that starts in the cycle of a false-alarm pulse ends the pulse, so it counts once."""
    cfg = su.make_config(PROFILE)
    drv = su.SlotDriver(dut, cfg)
    await drv.start()
    rng = np.random.default_rng(78)
    slots = su.slot_groups(su.noise_interpolants(rng, 60), rng)

    # Find the slot that fails verification in the model
    rec = su.detection_record(seq=9)
    for fail_at, group in enumerate(slots):
        want = fe.mf_step(su.interp_token(group, rec), cfg)
        if want.verify_fail:
            break
        rec = want.rec
    else:
        raise AssertionError("stimulus: the model passes verification on noise")
    outputs, rec = await run_burst(drv, cfg, slots[:fail_at], su.detection_record(seq=9), label="noise")
    assert not any(t.verify_fail for t in outputs), "verify_fail before the model's slot"

    # Start the failing slot and wait for the pulse
    dut.i_tok.value = fe.pack_token(su.interp_token(slots[fail_at], rec))
    dut.i_slot.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_slot.value = 0
    for cycle in range(su.SLOT_CYCLES):
        await FallingEdge(dut.i_clk)
        if int(dut.o_evt_false_alarm.value):
            break
    else:
        raise AssertionError(f"no false-alarm pulse in slot {fail_at}")
    dut._log.info("false-alarm pulse %d cycles into slot %d, reset starts at the next edge", cycle + 1, fail_at)

    # Hold reset from the next edge and watch the pulse
    dut.i_rst_n.value = 0
    high_in_reset = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
        high_in_reset += int(dut.o_evt_false_alarm.value)
    dut.i_rst_n.value = 1
    await ClockCycles(dut.i_clk, su.SLOT_CYCLES)
    dut._log.info("false-alarm output high in %d reset cycles, %d pulses counted", high_in_reset, drv.false_alarms)
    assert high_in_reset == 0, f"false-alarm output high in {high_in_reset} cycles of reset"
    assert drv.false_alarms == 1, f"{drv.false_alarms} false-alarm pulses counted, expected 1"


def test_mf():
    rtl = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_mf",
        sources=[rtl / "fol_pkg.sv", rtl / "fol_mf_pkg.sv", rtl / "fol_div.sv", rtl / "fol_mf_scale.sv",
                 rtl / "fol_slot_input.sv", rtl / "fol_mf.sv"],
        test_module="test_mf",
        test_dir=Path(__file__).parent,
        build_name="mf",
    )
