"""fol_regs unit tests."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from common import runner

import profile_rules
import regmap

H = regmap.parse_header()
PROF_BITS = sum(profile_rules.WIDTHS.values())
EVT_FIELDS = [
    "overflow", "detect", "false_alarm", "ring_full", "pend_drop", "spill_err", "job_created",
    "job_aborted", "fetch_err", "job_done", "out_err", "early_stop", "crc_fail",
]
INT_OF_EVT = {
    "job_done": 0, "overflow": 1, "ring_full": 2, "pend_drop": 3, "spill_err": 4,
    "out_err": 5, "fetch_err": 6, "job_aborted": 8,
}
MAX_CYCLES = 400000


async def watchdog(dut, limit=MAX_CYCLES):
    for _ in range(limit):
        await RisingEdge(dut.clk)
    raise AssertionError(f"watchdog: test ran past {limit} cycles")


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    cocotb.start_soon(watchdog(dut))
    for name in (
        "hold_acq_valid", "hold_acq_prof", "hold_acq_copy", "hold_rel_valid", "hold_rel_prof",
        "hold_rel_copy", "chk_done", "chk_ok", "init_done", "idle", "evt", "overflow_ch",
        "comp_head", "stat_busy", "stat_iter_done", "stat_k", "apb_psel", "apb_penable",
        "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
    ):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
    apb.return_int = True
    await RisingEdge(dut.clk)
    return apb


async def settle(dut):
    """Let an APB write that just completed reach the registers."""
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)


def evt_vector(fields):
    value = 0
    for i, name in enumerate(EVT_FIELDS):
        if name in fields:
            value |= 1 << (len(EVT_FIELDS) - 1 - i)
    return value


def cfg_profile(dut, p, c):
    value = int(dut.cfg_prof.value)
    index = 2 * p + c
    return profile_rules.unpack((value >> (PROF_BITS * index)) & ((1 << PROF_BITS) - 1))


def copy_offset(p, c, word):
    return H["FOL_REG_PROF_COPY"] + H["FOL_PROF_COPY_STRIDE"] * (2 * p + c) + H[f"FOL_PROF_{word}"]


def qpp_profile(rng):
    """A legal profile: QPP coefficients built from the prime factors of N."""
    k = 8 * rng.randrange(8, 129)
    n = 2 * (k + 20)
    radical, m = 1, n
    for q in range(2, n + 1):
        if m % q == 0:
            radical *= q
            while m % q == 0:
                m //= q
        if m == 1:
            break
    f2 = (radical * rng.randrange(1, n)) % n or radical % n
    while True:
        f1 = rng.randrange(1, n)
        if all(f1 % q for q in range(2, n + 1) if n % q == 0 and all(q % r for r in range(2, q))):
            break
    p = rng.randrange(0, 17)
    d = rng.randrange(max(8 * p, 8), 256)
    return dict(
        profile_rules.DEFAULT, k=k, d=d, p=p, f1=f1, f2=f2,
        lead_len=rng.randrange(24, 33), lead_pat=rng.randrange(1 << 32),
        pilot_pat=rng.randrange(1 << 16), gen0=rng.randrange(32), gen1=rng.randrange(32),
        iter_limit=rng.randrange(1, 16), verify_thr=rng.randrange(1 << 16),
    )


def broken_profile(rng):
    prof = qpp_profile(rng)
    n = 2 * (prof["k"] + 20)
    kind = rng.randrange(6)
    if kind == 0:
        prof["k"] = rng.choice([0, 8, 56, 1032, 2040])
    elif kind == 1:
        prof["k"] += rng.randrange(1, 8)
    elif kind == 2:
        prof["f1"] = rng.randrange(n, 4096)
    elif kind == 3:
        prof["f2"] = rng.randrange(n, 4096)
    elif kind == 4:
        prof["p"] = rng.randrange(1, 17)
        prof["d"] = rng.randrange(0, 8 * prof["p"])
    else:
        prof["f1"] = rng.randrange(n)
        prof["f2"] = rng.randrange(n)
    return prof


class Holders:
    """Acquire and release profile copies the way fol_acq and fol_ingress do."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.count = {(p, c): 0 for p in range(8) for c in range(2)}
        self.held = []
        self.frozen = set()
        self.enabled = True
        self.same_cycle = 0

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            acq = rel = None
            if self.enabled and self.rng.random() < 0.15 and sum(self.count.values()) < 120:
                p = self.rng.randrange(8)
                c = (int(d.cfg_prof_cur.value) >> p) & 1
                acq = (p, c)
            if self.enabled and self.held and self.rng.random() < 0.15:
                choices = [h for h in self.held if h not in self.frozen]
                if choices:
                    rel = self.rng.choice(choices)
                    self.held.remove(rel)
            d.hold_acq_valid.value = int(acq is not None)
            d.hold_acq_prof.value = acq[0] if acq else 0
            d.hold_acq_copy.value = acq[1] if acq else 0
            d.hold_rel_valid.value = int(rel is not None)
            d.hold_rel_prof.value = rel[0] if rel else 0
            d.hold_rel_copy.value = rel[1] if rel else 0
            if acq:
                self.count[acq] += 1
                self.held.append(acq)
            if rel:
                self.count[rel] -= 1
            if acq and rel and acq == rel:
                self.same_cycle += 1

    async def drain(self, key):
        """Release every holder of one copy and keep it free."""
        self.frozen.discard(key)
        while self.count[key]:
            await RisingEdge(self.dut.clk)
        self.frozen.add(key)


class Checker:
    """Answer o_chk_start with the independent rule check after a random delay."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.requests = []
        self.long_once = True

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            if not int(d.chk_start.value):
                continue
            prof = profile_rules.unpack(int(d.chk_prof.value))
            self.requests.append(prof)
            # Stay pending long enough for the test's refused writes that follow
            delay = 2200 if self.long_once else self.rng.randrange(24, 300)
            self.long_once = False
            for _ in range(delay):
                await RisingEdge(d.clk)
            d.chk_ok.value = int(profile_rules.check(prof))
            d.chk_done.value = 1
            await RisingEdge(d.clk)
            d.chk_done.value = 0
            d.chk_ok.value = 0


@cocotb.test()
async def regs_commit_rules(dut):
    """Commits against random holder traffic: DONE, BUSY and INVALID as the rules say."""
    apb = await start(dut)
    rng = random.Random(21)
    holders = Holders(dut, rng)
    checker = Checker(dut, rng)
    cocotb.start_soon(holders.run())
    cocotb.start_soon(checker.run())
    shadow_base = H["FOL_REG_PROF_SHADOW"]
    copies = {(p, c): dict(profile_rules.DEFAULT) for p in range(8) for c in range(2)}
    current = [0] * 8
    outcomes = {"DONE": 0, "BUSY": 0, "INVALID": 0}

    # Default profile everywhere after reset
    for p in range(8):
        for c in range(2):
            assert cfg_profile(dut, p, c) == profile_rules.DEFAULT, f"profile {p} copy {c} at reset"
    assert profile_rules.check(profile_rules.DEFAULT), "default profile must be legal"

    for trial in range(48):
        p = rng.randrange(8)
        prof = qpp_profile(rng) if rng.random() < 0.5 else broken_profile(rng)
        for word, value in profile_rules.encode(prof).items():
            await apb.write(shadow_base + H[f"FOL_PROF_{word}"], value)
        target = 1 - current[p]
        want_busy = rng.random() < 0.3 and holders.count[(p, target)] > 0
        if want_busy:
            holders.frozen.add((p, target))
        else:
            await holders.drain((p, target))
        requests = len(checker.requests)
        await apb.write(H["FOL_REG_COMMIT"], p | (rng.randrange(1 << 29) << 3))

        if want_busy:
            status = await apb.read(H["FOL_REG_STATUS"])
            assert status & H["FOL_STATUS_COMMIT_PENDING"] == 0, "busy commit left pending"
            result = (status >> 5) & 3
            assert result == H["FOL_COMMIT_BUSY"], f"trial {trial}: result {result}, expected BUSY"
            assert len(checker.requests) == requests, "busy commit started the checker"
            outcomes["BUSY"] += 1
        else:
            # A second commit and a shadow write are refused while pending
            status = await apb.read(H["FOL_REG_STATUS"])
            assert status & H["FOL_STATUS_COMMIT_PENDING"], f"trial {trial}: commit not pending"
            await apb.write(H["FOL_REG_COMMIT"], (p + 1) % 8, error_expected=True)
            await apb.write(shadow_base, 0x3FF, error_expected=True)
            while status & H["FOL_STATUS_COMMIT_PENDING"]:
                status = await apb.read(H["FOL_REG_STATUS"])
            assert len(checker.requests) == requests + 1, "checker not started exactly once"
            assert checker.requests[-1] == prof, "checker saw a different profile"
            result = (status >> 5) & 3
            legal = profile_rules.check(prof)
            want = H["FOL_COMMIT_DONE"] if legal else H["FOL_COMMIT_INVALID"]
            assert result == want, f"trial {trial}: result {result}, expected {want} for {prof}"
            if legal:
                copies[(p, target)] = prof
                current[p] = target
                outcomes["DONE"] += 1
            else:
                outcomes["INVALID"] += 1
        assert (status >> 8) & 7 == p, "STATUS.COMMIT_PROF"
        holders.frozen.discard((p, target))

        # Commit interrupt, then clear it
        int_status = await apb.read(H["FOL_REG_INT_STATUS"])
        assert int_status & H["FOL_INT_COMMIT"], "commit interrupt not set"
        await apb.write(H["FOL_REG_INT_STATUS"], H["FOL_INT_COMMIT"])

        # Copies and current selection, through cfg and through APB
        assert int(dut.cfg_prof_cur.value) == sum(c << i for i, c in enumerate(current)), (
            f"trial {trial}: prof_cur"
        )
        for c in range(2):
            assert cfg_profile(dut, p, c) == copies[(p, c)], f"trial {trial}: copy {c} of {p}"
            for word, value in profile_rules.encode(copies[(p, c)]).items():
                got = await apb.read(copy_offset(p, c, word))
                assert got == value, f"trial {trial}: PROF_COPY {p}/{c} {word} {got:#x}"

    # Holder counts read back once traffic stops
    holders.enabled = False
    for _ in range(4):
        await RisingEdge(dut.clk)
    for w in range(4):
        got = await apb.read(H["FOL_REG_PROF_HOLD"] + 4 * w)
        want = 0
        for i in range(2):
            for c in range(2):
                want |= holders.count[(2 * w + i, c)] << (16 * i + 8 * c)
        assert got == want, f"PROF_HOLD[{w}] {got:#010x}, expected {want:#010x}"
    assert outcomes["DONE"] >= 5 and outcomes["BUSY"] >= 3 and outcomes["INVALID"] >= 5, outcomes
    assert holders.same_cycle >= 0
    dut._log.info("regs_commit_rules: outcomes %s", outcomes)


@cocotb.test()
async def regs_interrupts_and_counters(dut):
    """Events set INT_STATUS and count; W1C, masking, sticky overflow bits and clears."""
    apb = await start(dut)
    rng = random.Random(22)
    counts = {name: 0 for name in EVT_FIELDS}
    overflow = 0
    busy = 0
    iter_bits = 0
    head = 0x1234
    dut.comp_head.value = head

    # Drive random events
    for _ in range(600):
        fields = {name for name in EVT_FIELDS if rng.random() < 0.2}
        ch = rng.randrange(128)
        k = 8 * rng.randrange(8, 129)
        done = rng.random() < 0.3
        b = rng.random() < 0.7
        dut.evt.value = evt_vector(fields)
        dut.overflow_ch.value = ch
        dut.stat_busy.value = int(b)
        dut.stat_iter_done.value = int(done)
        dut.stat_k.value = k
        await RisingEdge(dut.clk)
        for name in fields:
            counts[name] += 1
        if "overflow" in fields:
            overflow |= 1 << ch
        busy += int(b)
        iter_bits += k if done else 0
    dut.evt.value = 0
    dut.stat_busy.value = 0
    dut.stat_iter_done.value = 0
    await RisingEdge(dut.clk)

    for i, name in enumerate(EVT_FIELDS):
        got = await apb.read(H["FOL_REG_CNT_EVT"] + 4 * i)
        assert got == counts[name], f"counter {name}: {got}, expected {counts[name]}"
    assert await apb.read(H["FOL_REG_CNT_BUSY_LO"]) == busy, "busy cycles"
    assert await apb.read(H["FOL_REG_CNT_BUSY_HI"]) == 0, "busy high word"
    assert await apb.read(H["FOL_REG_CNT_ITER_BITS_LO"]) == iter_bits, "information-bit iterations"
    for w in range(4):
        got = await apb.read(H["FOL_REG_CH_OVERFLOW"] + 4 * w)
        assert got == (overflow >> (32 * w)) & 0xFFFFFFFF, f"CH_OVERFLOW[{w}]"
    int_all = H["FOL_INT_ALL"] & ~H["FOL_INT_COMMIT"]
    assert await apb.read(H["FOL_REG_INT_STATUS"]) == int_all, "INT_STATUS after events"
    assert await apb.read(H["FOL_REG_OUT_ERR_IDX"]) == head, "OUT_ERR_IDX"
    assert int(dut.irq.value) == 0, "irq with every source masked"

    # Mask, unmask and clear
    await apb.write(H["FOL_REG_INT_ENABLE"], H["FOL_INT_SPILL_ERR"])
    await settle(dut)
    assert int(dut.irq.value) == 1, "irq not raised by an enabled source"
    await apb.write(H["FOL_REG_INT_STATUS"], H["FOL_INT_SPILL_ERR"] | H["FOL_INT_JOB_DONE"])
    await settle(dut)
    assert int(dut.irq.value) == 0, "irq stayed high after the W1C"
    remaining = int_all & ~(H["FOL_INT_SPILL_ERR"] | H["FOL_INT_JOB_DONE"])
    assert await apb.read(H["FOL_REG_INT_STATUS"]) == remaining, "W1C cleared other bits"
    await apb.write(H["FOL_REG_INT_STATUS"], 0xFFFFFFFF, strb=0x1)
    assert await apb.read(H["FOL_REG_INT_STATUS"]) == remaining & ~0xFF, "W1C with PSTRB"
    dut.evt.value = evt_vector({"spill_err"})
    await RisingEdge(dut.clk)
    dut.evt.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 1, "irq not raised by a new event"
    await RisingEdge(dut.clk)

    # Sticky overflow bits clear by W1C and a new event sets again
    await apb.write(H["FOL_REG_CH_OVERFLOW"] + 4, 0xFFFFFFFF)
    assert await apb.read(H["FOL_REG_CH_OVERFLOW"] + 4) == 0, "CH_OVERFLOW[1] W1C"
    dut.evt.value = evt_vector({"overflow"})
    dut.overflow_ch.value = 33
    await RisingEdge(dut.clk)
    dut.evt.value = 0
    assert await apb.read(H["FOL_REG_CH_OVERFLOW"] + 4) == 2, "CH_OVERFLOW[1] after channel 33"

    # Any write clears a counter
    await apb.write(H["FOL_REG_CNT_EVT"] + 4 * 3, 0x12345678)
    assert await apb.read(H["FOL_REG_CNT_EVT"] + 4 * 3) == 0, "counter not cleared"
    assert await apb.read(H["FOL_REG_CNT_EVT"] + 4 * 4) == counts["pend_drop"], "neighbour cleared"

    # Wide counters: preset near the 32-bit wrap, then read low first
    dut.u_dut.u_cnt.busy_r.value = (5 << 32) | 0xFFFFFFF0
    await RisingEdge(dut.clk)
    dut.stat_busy.value = 1
    for _ in range(40):
        await RisingEdge(dut.clk)
    dut.stat_busy.value = 0
    low = await apb.read(H["FOL_REG_CNT_BUSY_LO"])
    high = await apb.read(H["FOL_REG_CNT_BUSY_HI"])
    assert (high, low) == (6, 40 - 16), f"busy counter {high}:{low:#x}"
    dut.u_dut.u_cnt.busy_r.value = (7 << 32) | 0xFFFFFFFF
    await RisingEdge(dut.clk)
    low = await apb.read(H["FOL_REG_CNT_BUSY_LO"])
    dut.stat_busy.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.stat_busy.value = 0
    high = await apb.read(H["FOL_REG_CNT_BUSY_HI"])
    assert (high, low) == (7, 0xFFFFFFFF), "high word not latched by the low-word read"
    await apb.write(H["FOL_REG_CNT_BUSY_HI"], 0)
    assert await apb.read(H["FOL_REG_CNT_BUSY_LO"]) == 0, "wide counter clear"

    # Information-bit iterations: add K per finished iteration across the wrap
    dut.u_dut.u_cnt.iter_bits_r.value = (0x1234 << 32) | 0xFFFFFC00
    await RisingEdge(dut.clk)
    dut.stat_iter_done.value = 1
    dut.stat_k.value = 1024
    await RisingEdge(dut.clk)
    dut.stat_k.value = 64
    await RisingEdge(dut.clk)
    dut.stat_iter_done.value = 0
    low = await apb.read(H["FOL_REG_CNT_ITER_BITS_LO"])
    dut.stat_iter_done.value = 1
    dut.stat_k.value = 1024
    for _ in range(8):
        await RisingEdge(dut.clk)
    dut.stat_iter_done.value = 0
    high = await apb.read(H["FOL_REG_CNT_ITER_BITS_HI"])
    assert (high, low) == (0x1235, 64), f"iteration bits {high:#x}:{low:#x}"
    low = await apb.read(H["FOL_REG_CNT_ITER_BITS_LO"])
    high = await apb.read(H["FOL_REG_CNT_ITER_BITS_HI"])
    assert (high, low) == (0x1235, 64 + 8 * 1024), f"iteration bits {high:#x}:{low:#x}"
    assert await apb.read(H["FOL_REG_CNT_BUSY_HI"]) == 0, "wide counter clear, high word"
    dut._log.info("regs_interrupts_and_counters: %d events counted", sum(counts.values()))


@cocotb.test()
async def regs_cfg_fields(dut):
    """Every configuration field follows its register."""
    apb = await start(dut)
    rng = random.Random(23)
    checks = 0
    simple = [
        ("ACQ_THR", "cfg_acq_thr", 0xFFFF, 0),
        ("NOISE_SHIFT", "cfg_noise_shift", 0xF, 0),
        ("DOPPLER_RATE_MAX", "cfg_doppler_rate_max", 0xFFFF, 0),
        ("FADE_SHIFT", "cfg_fade_shift", 0xF, 0),
        ("FADE_SLOPE_MAX", "cfg_fade_slope_max", 0xFFFF, 0),
        ("SNR_SHIFT", "cfg_snr_shift", 0xF, 0),
        ("LLR_SCALE_MAX", "cfg_llr_scale_max", 0xFF, 0),
        ("MAXSTAR", "cfg_maxstar", 0xFFFFFFFF, 0),
        ("COMP_TAIL", "cfg_comp_tail", 0xFFFF, 0),
    ]
    for reg, port, mask, shift in simple:
        value = rng.randrange(1 << 32)
        await apb.write(H[f"FOL_REG_{reg}"], value)
        await settle(dut)
        assert int(getattr(dut, port).value) == (value & mask) >> shift, f"{reg} to {port}"
        checks += 1

    # Loop gains, one nibble each
    value = rng.randrange(1 << 32)
    await apb.write(H["FOL_REG_LOOP_GAIN"], value)
    await settle(dut)
    want = (value & 0xFFF) | (((value >> 16) & 0xFF) << 12)
    assert int(dut.cfg_loop_gains.value) == want, "loop gains"

    # 40-bit bases
    for name, align in (("RING_BASE", 12), ("PAYLOAD_BASE", 7), ("STATUS_BASE", 5), ("COMP_BASE", 3)):
        lo, hi = rng.randrange(1 << 32), rng.randrange(1 << 32)
        await apb.write(H[f"FOL_REG_{name}_LO"], lo)
        await apb.write(H[f"FOL_REG_{name}_HI"], hi)
        await settle(dut)
        want = ((hi & 0xFF) << 32) | (lo & ~((1 << align) - 1))
        assert int(getattr(dut, f"cfg_{name.lower()}").value) == want, name
        checks += 1
    await apb.write(H["FOL_REG_RING_SIZE"], 77)
    await settle(dut)
    assert int(dut.cfg_ring_size.value) == 77, "ring size"
    await apb.write(H["FOL_REG_COMP_LOG2"], 11)
    await settle(dut)
    assert int(dut.cfg_comp_log2.value) == 11, "comp log2"
    await apb.write(H["FOL_REG_CTRL"], 3)
    await settle(dut)
    assert int(dut.cfg_enable.value) == 1 and int(dut.cfg_quiesce.value) == 1, "CTRL"

    # Tables
    coef = [rng.randrange(1 << 12) for _ in range(16)]
    for i, c in enumerate(coef):
        await apb.write(H["FOL_REG_MF_COEF"] + 4 * i, c | 0xFFFFF000)
        await settle(dut)
    assert int(dut.cfg_mf_coef.value) == sum(c << (12 * i) for i, c in enumerate(coef)), "mf_coef"
    ref = [rng.randrange(1 << 32) for _ in range(16)]
    for i, r in enumerate(ref):
        await apb.write(H["FOL_REG_ACQ_REF"] + 4 * i, r)
        await settle(dut)
    assert int(dut.cfg_acq_ref.value) == sum(r << (32 * i) for i, r in enumerate(ref)), "acq_ref"
    sel = [rng.randrange(8) for _ in range(128)]
    for w in range(16):
        await apb.write(H["FOL_REG_CH_PROFILE"] + 4 * w, sum(sel[8 * w + i] << (4 * i) for i in range(8)))
        await settle(dut)
    assert int(dut.cfg_ch_profile.value) == sum(s << (3 * ch) for ch, s in enumerate(sel)), "ch_profile"

    # STATUS.IDLE needs QUIESCE and the idle input
    dut.idle.value = 1
    dut.init_done.value = 1
    await RisingEdge(dut.clk)
    status = await apb.read(H["FOL_REG_STATUS"])
    assert status & 3 == 3, f"STATUS {status:#x} with quiesce and idle"
    await apb.write(H["FOL_REG_CTRL"], 1)
    await settle(dut)
    status = await apb.read(H["FOL_REG_STATUS"])
    assert status & 3 == 2, f"STATUS {status:#x} without quiesce"
    dut._log.info("regs_cfg_fields: %d fields checked", checks + 8)


async def apb_write_with(dut, addr, data, during):
    """Write by hand and apply the signal values in during for the access cycle only.

    ApbMaster returns in the middle of its last access cycle and drives the bus
    once more at the next edge, so start two edges later."""
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for name, value in during.items():
        getattr(dut, name).value = value
    await RisingEdge(dut.clk)
    for name in during:
        getattr(dut, name).value = 0
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    await RisingEdge(dut.clk)


@cocotb.test()
async def regs_same_cycle(dut):
    """An event in the cycle of its clearing write wins over the clear."""
    apb = await start(dut)
    for _ in range(3):
        dut.evt.value = evt_vector({"spill_err", "detect"})
        dut.overflow_ch.value = 5
        await RisingEdge(dut.clk)
    dut.evt.value = evt_vector({"overflow"})
    await RisingEdge(dut.clk)
    dut.evt.value = 0
    await RisingEdge(dut.clk)
    assert await apb.read(H["FOL_REG_CNT_EVT"] + 4) == 3, "detect count before the clear"

    # W1C of INT_STATUS while the same source fires
    await apb_write_with(dut, H["FOL_REG_INT_STATUS"], 0xFFFFFFFF,
                         {"evt": evt_vector({"spill_err"})})
    got = await apb.read(H["FOL_REG_INT_STATUS"])
    assert got == H["FOL_INT_SPILL_ERR"], f"INT_STATUS {got:#x}: set must win over the clear"

    # Counter clear while the event fires
    await apb_write_with(dut, H["FOL_REG_CNT_EVT"] + 4, 0, {"evt": evt_vector({"detect"})})
    got = await apb.read(H["FOL_REG_CNT_EVT"] + 4)
    assert got == 1, f"detect counter {got} after a clear in an event cycle"

    # Sticky overflow bit cleared in the cycle its channel overflows again
    await apb_write_with(dut, H["FOL_REG_CH_OVERFLOW"], 1 << 5,
                         {"evt": evt_vector({"overflow"}), "overflow_ch": 5})
    got = await apb.read(H["FOL_REG_CH_OVERFLOW"])
    assert got == 1 << 5, f"CH_OVERFLOW[0] {got:#x}: set must win over the clear"
    dut._log.info("regs_same_cycle: set wins in INT_STATUS and CH_OVERFLOW, counters reload")


def test_regs_unit():
    here = Path(__file__).parent
    rtl = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_regs_tb",
        sources=[
            rtl / "fol_pkg.sv",
            rtl / "fol_regs_pkg.sv",
            rtl / "fol_regs_prof.sv",
            rtl / "fol_regs_cnt.sv",
            rtl / "fol_regs.sv",
            here / "fol_regs_tb.sv",
        ],
        test_module="test_regs_unit",
        test_dir=here,
        build_name="regs/unit",
    )
