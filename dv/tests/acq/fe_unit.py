"""Slot driver and configuration packing for front-end unit tests."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from model import burst as tx
from model import channel
from model import frontend as fe

SLOT_CYCLES = 20
# acq_cfg_t members, first member first, as declared in fol_acq_pkg
ACQ_CFG_FIELDS = [("acq_ref", 64 * 8), ("acq_thr", 16), ("noise_shift", 4), ("prof_cur", 8)]

# sync_cfg_t members, as declared in fol_sync_pkg
SYNC_CFG_FIELDS = [
    ("carrier_kp", 4), ("carrier_ki", 4), ("carrier_kr", 4), ("timing_kp", 4), ("timing_ki", 4),
    ("doppler_rate_max", 16),
]


def _pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def pack_acq_cfg(cfg):
    """acq_cfg_t word of a model Config."""
    acq_ref = 0
    for k, (re, im) in enumerate(cfg.acq_ref):
        acq_ref |= (((im & 0xF) << 4) | (re & 0xF)) << (8 * k)
    prof_cur = 0
    for index, copy in enumerate(cfg.prof_cur):
        prof_cur |= (copy & 1) << index
    values = {
        "acq_ref": acq_ref, "acq_thr": cfg.acq_thr, "noise_shift": cfg.noise_shift, "prof_cur": prof_cur,
    }
    return _pack(ACQ_CFG_FIELDS, values)


def pack_sync_cfg(cfg):
    """sync_cfg_t word of a model Config."""
    return _pack(SYNC_CFG_FIELDS, {name: getattr(cfg, name) for name, _ in SYNC_CFG_FIELDS})


def drive_cfg(dut, cfg):
    """Drive the configuration ports of fol_acq, fol_sync or the chain of both."""
    if hasattr(dut, "i_acq_cfg"):
        dut.i_acq_cfg.value = pack_acq_cfg(cfg)
        dut.i_sync_cfg.value = pack_sync_cfg(cfg)
    elif dut._name == "fol_acq":
        dut.i_cfg.value = pack_acq_cfg(cfg)
    else:
        dut.i_cfg.value = pack_sync_cfg(cfg)


def unit_config(lead_len=24, **changes):
    """Model configuration with every profile at the given lead length."""
    profile = tx.with_profile(tx.DEFAULT_PROFILE, lead_len=lead_len)
    cfg = fe.Config(prof=[[profile, profile] for _ in range(8)])
    for name, value in changes.items():
        setattr(cfg, name, value)
    return cfg


class SlotDriver:
    """Drives one token per 20-cycle slot into a stage and reads its output token."""

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.detects = 0
        self.holds = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_slot.value = 0
        dut.i_tok.value = 0
        drive_cfg(dut, self.cfg)
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(SLOT_CYCLES):
            await RisingEdge(dut.i_clk)

    def set_cfg(self, cfg):
        self.cfg = cfg
        drive_cfg(self.dut, cfg)

    async def slot(self, tok):
        """Run one slot with tok and return the output token."""
        dut = self.dut
        dut.i_tok.value = fe.pack_token(tok)
        dut.i_slot.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_slot.value = 0
        holds = []
        detects = 0
        for _ in range(SLOT_CYCLES - 1):
            if hasattr(dut, "o_evt_detect"):
                await ReadOnly()
                detects += int(dut.o_evt_detect.value)
                if int(dut.o_hold_acq_valid.value):
                    holds.append((1, int(dut.o_hold_acq_prof.value),
                                  int(dut.o_hold_acq_copy.value)))
            await RisingEdge(dut.i_clk)
        if hasattr(dut, "o_evt_detect"):
            assert detects == len(holds) <= 1, f"{detects} detect pulses, holds {holds}"
            self.detects += detects
            self.holds.extend(holds)
        # Read the token as the next stage captures it, after the last cycle's updates
        await ReadOnly()
        word = int(dut.o_tok.value)
        await Timer(1, unit="ps")
        return fe.unpack_token(word)


def token_diff(got, want):
    """Names of the fe_tok_t fields where two tokens differ."""
    names = [m[0] for m in fe.TOKEN_MEMBERS]
    got_v = fe.TOKEN.unpack(fe.pack_token(got))
    want_v = fe.TOKEN.unpack(fe.pack_token(want))
    return [n for n in names if got_v[n] != want_v[n]]


def rec_diff(got, want):
    """Fields of the common part and search view where two records differ."""
    out = []
    gc, wc = fe.rec_common(got), fe.rec_common(want)
    out += [f"common.{k}" for k in gc if gc[k] != wc[k]]
    gv, wv = fe.SEARCH_VIEW.unpack(fe.rec_view(got)), fe.SEARCH_VIEW.unpack(fe.rec_view(want))
    out += [f"view.{k}" for k in gv if gv[k] != wv[k]]
    return out


def burst_samples(rng, cfg, num_samples, delay, freq, phase, esn0_db, level=512.0, lead_pat=None,
                  amplitude=1.0):
    """12-bit I and Q of one received burst (freq in cycles per symbol)."""
    profile = cfg.prof[0][0]
    if lead_pat is not None:
        profile = tx.with_profile(profile, lead_pat=lead_pat)
    burst = tx.random_burst(rng, profile, preamble=tx.DEFAULT_PREAMBLE)
    imp = channel.Impairments(delay=delay, phase=phase, freq=freq, amplitude=amplitude,
                              esn0_db=esn0_db)
    signal, _ = channel.receive(burst, num_samples, imp, rng)
    return signal, burst


def quantize(signal, level=512.0):
    re, im = tx.quantize_iq(np.asarray(signal), level)
    return [(int(a), int(b)) for a, b in zip(re, im)]
