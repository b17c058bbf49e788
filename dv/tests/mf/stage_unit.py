"""Slot driver, configuration packing and synthetic interpolant streams for fol_fade and fol_mf."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model import burst as tx
from model import channel
from model import frontend as fe

SLOT_CYCLES = 20
LEVEL = 2048.0
SYNC_MARKER = 1 << 415
# Time of the first lead-mode strobe; lead strobe n is burst strobe n
LEAD_FIRST_TIME = 37

# fade_prof_t and fade_cfg_t members in declaration order, first member at the top
FADE_PROF_FIELDS = [("k", 11), ("d", 8), ("p", 5), ("lead_len", 6), ("lead_pat", 32), ("pilot_pat", 16)]
FADE_PROF_W = sum(w for _, w in FADE_PROF_FIELDS)
FADE_CFG_FIELDS = [("fade_shift", 4), ("fade_slope_max", 16), ("prof", 8 * 2 * FADE_PROF_W)]

# mf_prof_t and mf_cfg_t members
MF_PROF_FIELDS = FADE_PROF_FIELDS + [("verify_thr", 16)]
MF_PROF_W = sum(w for _, w in MF_PROF_FIELDS)
MF_CFG_FIELDS = [("mf_coef", 16 * 12), ("snr_shift", 4), ("llr_scale_max", 8), ("prof", 8 * 2 * MF_PROF_W)]


def _pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def _pack_profiles(cfg, fields):
    width = sum(w for _, w in fields)
    prof = 0
    for index in range(8):
        for copy in range(2):
            p = cfg.prof[index][copy]
            word = _pack(fields, {name: getattr(p, name) for name, _ in fields})
            prof |= word << ((2 * index + copy) * width)
    return prof


def pack_cfg(dut, cfg):
    """fade_cfg_t or mf_cfg_t word of a model Config, for the unit under test."""
    if dut._name == "fol_fade":
        values = {
            "fade_shift": cfg.fade_shift, "fade_slope_max": cfg.fade_slope_max,
            "prof": _pack_profiles(cfg, FADE_PROF_FIELDS),
        }
        return _pack(FADE_CFG_FIELDS, values)
    mf_coef = 0
    for k, c in enumerate(cfg.mf_coef):
        mf_coef |= (c & 0xFFF) << (12 * k)
    values = {
        "mf_coef": mf_coef, "snr_shift": cfg.snr_shift, "llr_scale_max": cfg.llr_scale_max,
        "prof": _pack_profiles(cfg, MF_PROF_FIELDS),
    }
    return _pack(MF_CFG_FIELDS, values)


def make_config(profile, **changes):
    """Model configuration with profile in index 0, copy 1, and every other slot."""
    cfg = fe.Config(prof=[[profile, profile] for _ in range(8)])
    cfg.prof_cur = [1] * 8
    for name, value in changes.items():
        setattr(cfg, name, value)
    return cfg


def detection_record(prof_idx=0, prof_copy=1, seq=0, mode=fe.MODE_VERIFY, **fields):
    """Record at the start of verification, or in lead mode as fol_acq leaves it: hold, track view."""
    common = fe.COMMON.unpack(0)
    common.update(mode=mode, hold=1, prof_idx=prof_idx, prof_copy=prof_copy, seq=seq, **fields)
    return fe.make_rec(common, SYNC_MARKER)


class SlotDriver:
    """Drives one token per 20-cycle slot into a stage and reads its output token."""

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.false_alarms = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_slot.value = 0
        dut.i_tok.value = 0
        dut.i_cfg.value = pack_cfg(dut, self.cfg)
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(SLOT_CYCLES):
            await RisingEdge(dut.i_clk)
        if hasattr(dut, "o_evt_false_alarm"):
            cocotb.start_soon(self._count_false_alarms())

    async def _count_false_alarms(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            if int(self.dut.o_evt_false_alarm.value):
                self.false_alarms += 1

    async def reset_in_slot(self, tok, cycles_in=7, length=3):
        """Start a slot with tok, pulse i_rst_n in the middle of it and return the output after reset."""
        dut = self.dut
        dut.i_tok.value = fe.pack_token(tok)
        dut.i_slot.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_slot.value = 0
        await ClockCycles(dut.i_clk, cycles_in)
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, length)
        dut.i_rst_n.value = 1
        return fe.unpack_token(int(dut.o_tok.value))

    def set_cfg(self, cfg):
        self.cfg = cfg
        self.dut.i_cfg.value = pack_cfg(self.dut, cfg)

    async def slot(self, tok):
        """Run one slot with tok and return the output token."""
        dut = self.dut
        dut.i_tok.value = fe.pack_token(tok)
        dut.i_slot.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_slot.value = 0
        await ClockCycles(dut.i_clk, SLOT_CYCLES - 1)
        return fe.unpack_token(int(dut.o_tok.value))


def token_diff(got, want):
    """Names of the fe_tok_t fields where two tokens differ."""
    got_v = fe.TOKEN.unpack(fe.pack_token(got))
    want_v = fe.TOKEN.unpack(fe.pack_token(want))
    return [m[0] for m in fe.TOKEN_MEMBERS if got_v[m[0]] != want_v[m[0]]]


def track_diff(got, want):
    """Fields of the common part and the fade and matched-filter slices that differ."""
    out = []
    gc, wc = fe.rec_common(got), fe.rec_common(want)
    out += [f"common.{k}" for k in gc if gc[k] != wc[k]]
    for name, base, layout in (("fade", fe.FADE_BASE, fe.FADE_SLICE), ("mf", 0, fe.MF_SLICE)):
        gs = layout.unpack((fe.rec_view(got) >> base) & ((1 << layout.width) - 1))
        ws = layout.unpack((fe.rec_view(want) >> base) & ((1 << layout.width) - 1))
        out += [f"{name}.{k}" for k in gs if gs[k] != ws[k]]
    return out


def interpolant_times(profile, num_syms_after, lead=False):
    """Times t of the interpolants from the half symbol before the first strobe on.

    The first strobe is that of verification, or with lead the first one of lead mode.
    """
    first_strobe = LEAD_FIRST_TIME if lead else 24 + profile.lead_len
    count = 2 * (num_syms_after + 24 + profile.lead_len - first_strobe) + 1
    return first_strobe - 0.5 + 0.5 * np.arange(count)


def burst_interpolants(burst, rng, esn0_db=None, phase=0.0, freq=0.0, level=LEVEL,
                       extra_syms=6, gain=None, lead=False):
    """Interpolants of fol_sync's output for one burst: list of (t, strobe, re, im).

    freq is in cycles per symbol, gain an optional complex function of t.
    """
    profile = burst.profile
    t = interpolant_times(profile, 14 + burst.num_syms + extra_syms, lead=lead)
    x = tx.waveform(burst, t) * np.exp(1j * (phase + 2 * np.pi * freq * t))
    if gain is not None:
        x = x * gain(t)
    if esn0_db is not None:
        x = channel.awgn(x, esn0_db, rng)
    x = x * level
    re = np.clip(np.round(x.real), -32768, 32767).astype(int)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(int)
    strobe = (np.round(2 * t).astype(int) % 2) == 0
    return [(float(a), bool(s), int(b), int(c)) for a, s, b, c in zip(t, strobe, re, im)]


def noise_interpolants(rng, count, level=LEVEL):
    """Complex Gaussian interpolants at unit power times level, strobes on every other one."""
    x = level * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)
    re = np.clip(np.round(x.real), -32768, 32767).astype(int)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(int)
    return [(0.0, n % 2 == 1, int(a), int(b)) for n, (a, b) in enumerate(zip(re, im))]


def slot_groups(interps, rng, wrap_rate=0.05):
    """Pack interpolants into slots of 1, with an occasional 0 and 2 as fol_sync's wrap gives."""
    slots = []
    n = 0
    while n < len(interps):
        draw = rng.random()
        if draw < wrap_rate and n + 1 < len(interps):
            slots.append([])
            slots.append(interps[n:n + 2])
            n += 2
        else:
            slots.append(interps[n:n + 1])
            n += 1
    return slots


def interp_token(group, rec, ch=3):
    """Slot token carrying one group of interpolants and the channel record."""
    common = fe.rec_common(rec)
    interp = [(0, 0), (0, 0)]
    strobe = 0
    for k, (_, is_strobe, re, im) in enumerate(group):
        interp[k] = (re, im)
        strobe |= int(is_strobe) << k
    return fe.Token(valid=1, ch=ch, interp_cnt=len(group), interp_strobe=strobe, interp=interp,
                    rec=rec, hold_in=common["hold"], hold_in_prof=common["prof_idx"],
                    hold_in_copy=common["prof_copy"])
