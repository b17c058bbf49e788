"""fol_ingress unit tests against a cycle model of the intake and slot rules."""

import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import runner
from tests.ingress.fol_types import COMMON, NUM_CH, REC, TOK, ingress_cfg_word

FIFO_DEPTH = 16
SLOT = 20
SWEEP = 128
# Idle again after 128 reset requests under quiesce with the intake empty, least
# and most cycles from the request, by front-end stages (intake specification, Idle)
QUIESCE_IDLE = {5: (2_661, 2_681), 4: (2_641, 2_661)}


class IngressModel:
    """Intake FIFO, slot schedule, reset requests and write-back, per cycle."""

    def __init__(self):
        self.cycle = 0
        self.init_done = False
        self.phase = 0
        self.fifo = deque()
        self.pending = 0
        # Channels with a sample token or a reset token in flight
        self.inflight = 0
        self.reset_inflight = 0
        self.snap = 0
        self.cand = 0
        self.rr = NUM_CH - 1
        self.tok = None
        self.records = [0] * NUM_CH
        self.overflow = None
        self.hold_rel = None

    def outputs(self, quiesce, ch_reset):
        slot = self.init_done and self.phase == SLOT - 1
        return {
            "tready": int(self.init_done and not quiesce),
            "init_done": int(self.init_done),
            "slot": int(slot),
            "tok": self.token() if slot else None,
            "overflow": self.overflow,
            "hold_rel": self.hold_rel,
            "idle": int(self.idle(ch_reset)),
        }

    def idle(self, ch_reset):
        """No request pending or raised now, no token in flight, no sample queued and no release due."""
        return (not (self.pending | self.inflight | self.reset_inflight | ch_reset) and not self.fifo
                and self.hold_rel is None)

    def token(self):
        if self.tok is None:
            return {"valid": 0}
        kind, ch, re, im, fresh, behind = self.tok
        stored = self.records[ch]
        common = COMMON.unpack(REC.get(stored, "common"))
        # A sample behind a reset token in flight holds no copy
        if behind:
            common = {"hold": 0, "prof_idx": 0, "prof_copy": 0}
        return {
            "valid": 1,
            "is_reset": int(kind == "reset"),
            "reset_ahead": int(kind == "ahead"),
            "ch": ch,
            "re": re,
            "im": im,
            "rec": 0 if fresh else stored,
            "hold_in": common["hold"],
            "hold_in_prof": common["prof_idx"],
            "hold_in_copy": common["prof_copy"],
        }

    def rr_pick(self):
        order = list(range(self.rr + 1, NUM_CH)) + list(range(0, self.rr + 1))
        for ch in order:
            if (self.cand >> ch) & 1:
                return ch
        return None

    def step(self, cfg, transfer, ch_reset, wb):
        """Advance one clock edge. transfer is (ch, re, im) or None."""
        slot = self.init_done and self.phase == SLOT - 1
        full = len(self.fifo) >= FIFO_DEPTH
        self.overflow = None
        accept = None
        if transfer is not None and cfg["enable"] and (cfg["ch_enable"] >> transfer[0]) & 1:
            if full:
                self.overflow = transfer[0]
            else:
                accept = transfer
        served = 0
        if self.init_done and self.phase == 1:
            head = self.fifo[0] if self.fifo else None
            if head is not None and not (self.inflight >> head[0]) & 1:
                self.fifo.popleft()
                ch = head[0]
                ahead = (self.snap >> ch) & 1
                behind = (self.reset_inflight >> ch) & 1
                self.tok = ("ahead" if ahead else "sample",) + tuple(head) + (ahead or behind, behind)
                self.inflight |= 1 << ch
                served = ahead << ch
            else:
                ch = self.rr_pick()
                if ch is not None:
                    self.tok = ("reset", ch, 0, 0, 1, 0)
                    self.reset_inflight |= 1 << ch
                    served = 1 << ch
                    self.rr = ch
                else:
                    self.tok = None
        if accept is not None:
            self.fifo.append(accept)
        if self.init_done and self.phase == 0:
            self.snap = self.pending
            self.cand = self.pending & ~self.inflight & ~self.reset_inflight
        self.hold_rel = None
        if slot and wb["valid"]:
            rec = 0 if wb["is_reset"] else wb["rec"]
            self.records[wb["ch"]] = rec
            if wb["is_reset"]:
                self.reset_inflight &= ~(1 << wb["ch"])
            else:
                self.inflight &= ~(1 << wb["ch"])
            if wb["hold_in"] and not COMMON.get(REC.get(rec, "common"), "hold"):
                self.hold_rel = (wb["hold_in_prof"], wb["hold_in_copy"])
        self.pending = (self.pending & ~served) | ch_reset
        if not self.init_done:
            self.cycle += 1
            if self.cycle == SWEEP:
                self.init_done = True
        else:
            self.phase = 0 if self.phase == SLOT - 1 else self.phase + 1


def downstream(tok, rng_seed):
    """What the rest of the pipeline hands back for a token: a new record."""
    if not tok["valid"] or tok["is_reset"]:
        return dict(tok)
    rng = random.Random(rng_seed)
    common = COMMON.unpack(REC.get(tok["rec"], "common"))
    common["seq"] = (common["seq"] + 1) & 0xFFFF
    # Take a profile copy now and then and give it back later, never from the idle record
    if not common["hold"] and tok["rec"] and not tok.get("reset_ahead") and rng.random() < 0.3:
        common["hold"] = 1
        common["prof_idx"] = rng.randrange(8)
        common["prof_copy"] = rng.randrange(2)
    elif common["hold"] and rng.random() < 0.4:
        common["hold"] = 0
    view = rng.getrandbits(REC.offsets["view"][1])
    back = dict(tok)
    back["rec"] = REC.pack(common=COMMON.pack(**common), view=view)
    return back


class Bench:
    def __init__(self, dut, fe_stages, seed):
        self.dut = dut
        self.fe_stages = fe_stages
        self.rng = random.Random(seed)
        profiles = random.Random(seed + 1)
        self.cfg = {"enable": 1, "quiesce": 0, "ch_enable": (1 << NUM_CH) - 1,
                    "ch_profile": [profiles.randrange(8) for _ in range(NUM_CH)]}
        self.model = IngressModel()
        self.issued = deque([{"valid": 0}] * (fe_stages - 1))
        self.wb = {"valid": 0}
        self.stats = {"tokens": 0, "samples": 0, "resets": 0, "resets_ahead": 0, "overflows": 0, "hold_rel": 0,
                      "drops_disabled": 0}
        self.reset_edges = {}
        self.slot_count = 0
        self.idle_cycles = 0
        self.idle_rises = []
        self.was_idle = 0

    def drive_cfg(self):
        self.dut.i_cfg.value = ingress_cfg_word(enable=self.cfg["enable"], quiesce=self.cfg["quiesce"],
                                                ch_enable=self.cfg["ch_enable"],
                                                ch_profile=self.cfg["ch_profile"])

    def drive_wb(self):
        tok = self.wb
        if tok["valid"]:
            word = TOK.pack(valid=1, is_reset=tok["is_reset"], reset_ahead=tok["reset_ahead"], ch=tok["ch"],
                            rec=tok["rec"],
                            hold_in=tok["hold_in"], hold_in_prof=tok["hold_in_prof"],
                            hold_in_copy=tok["hold_in_copy"],
                            # Fields the unit must ignore
                            snr_est=0x1234, llr=5)
        else:
            word = 0
        self.dut.i_wb_tok.value = word

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_s_axis_tvalid.value = 0
        dut.i_s_axis_tdata.value = 0
        dut.i_s_axis_tuser.value = 0
        dut.i_ch_reset.value = 0
        self.drive_cfg()
        self.wb = {"valid": 0}
        self.drive_wb()
        for _ in range(3):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            assert int(dut.o_s_axis_tready.value) == 0, "TREADY high in reset"
            assert int(dut.o_slot.value) == 0, "o_slot high in reset"
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.model = IngressModel()
        self.issued = deque([{"valid": 0}] * (self.fe_stages - 1))

    async def run(self, cycles, traffic):
        """Run cycles; traffic(cycle) returns (transfer, ch_reset) for that cycle."""
        dut = self.dut
        for cycle in range(cycles):
            transfer, ch_reset = traffic(cycle)
            if transfer is not None:
                ch, re, im = transfer
                dut.i_s_axis_tvalid.value = 1
                junk = self.rng.getrandbits(4)
                dut.i_s_axis_tdata.value = (junk << 28) | ((im & 0xFFF) << 16) | (junk << 12) | (re & 0xFFF)
                dut.i_s_axis_tuser.value = ch
            else:
                dut.i_s_axis_tvalid.value = 0
            dut.i_ch_reset.value = ch_reset
            self.drive_cfg()
            await ReadOnly()
            want = self.model.outputs(self.cfg["quiesce"], ch_reset)
            got_tready = int(dut.o_s_axis_tready.value)
            assert got_tready == want["tready"], f"cycle {cycle}: TREADY {got_tready}, expected {want['tready']}"
            assert int(dut.o_init_done.value) == want["init_done"], f"cycle {cycle}: o_init_done"
            assert int(dut.o_slot.value) == want["slot"], f"cycle {cycle}: o_slot {int(dut.o_slot.value)}"
            got_idle = int(dut.o_idle.value)
            assert got_idle == want["idle"], f"cycle {cycle}: o_idle {got_idle}, expected {want['idle']}"
            self.idle_cycles += got_idle
            if got_idle and not self.was_idle:
                self.idle_rises.append(cycle)
            self.was_idle = got_idle
            self.check_events(cycle, want)
            if want["slot"]:
                self.check_token(cycle, want["tok"])
            accepted = transfer if (transfer is not None and got_tready) else None
            if accepted is not None and not (self.cfg["enable"] and (self.cfg["ch_enable"] >> accepted[0]) & 1):
                self.stats["drops_disabled"] += 1
            wb = self.wb
            self.model.step(self.cfg, accepted, ch_reset, wb)
            await RisingEdge(dut.i_clk)
            if want["slot"]:
                self.slot_count += 1
                self.issued.append(want["tok"])
                back = self.issued.popleft()
                self.wb = downstream(back, (self.slot_count << 8) ^ 0x5A5A) if back["valid"] else {"valid": 0}
                self.drive_wb()

    def check_events(self, cycle, want):
        dut = self.dut
        got = int(dut.o_evt_overflow.value)
        if want["overflow"] is None:
            assert got == 0, f"cycle {cycle}: unexpected overflow"
        else:
            assert got == 1, f"cycle {cycle}: missing overflow for channel {want['overflow']}"
            assert int(dut.o_evt_overflow_ch.value) == want["overflow"], f"cycle {cycle}: overflow channel"
            self.stats["overflows"] += 1
        got = int(dut.o_hold_rel_valid.value)
        if want["hold_rel"] is None:
            assert got == 0, f"cycle {cycle}: unexpected hold release"
        else:
            assert got == 1, f"cycle {cycle}: missing hold release"
            assert (int(dut.o_hold_rel_prof.value), int(dut.o_hold_rel_copy.value)) == want["hold_rel"], \
                f"cycle {cycle}: hold release profile and copy"
            self.stats["hold_rel"] += 1

    def check_token(self, cycle, want):
        got = TOK.unpack(self.dut.o_tok.value)
        if not want["valid"]:
            assert got["valid"] == 0, f"cycle {cycle}: token in a slot that should be empty: ch {got['ch']}"
            for name, value in got.items():
                assert value == 0, f"cycle {cycle}: empty token field {name} = {value:#x}"
            return
        # Every token carries its channel's profile select
        want = dict(want, prof_sel=self.cfg["ch_profile"][want["ch"]])
        for name, value in got.items():
            expected = want.get(name, 0)
            assert value == (expected & ((1 << TOK.offsets[name][1]) - 1)), \
                f"cycle {cycle}: token field {name} = {value:#x}, expected {expected:#x} (ch {want['ch']})"
        self.stats["tokens"] += 1
        self.stats["resets" if want["is_reset"] else "samples"] += 1
        self.stats["resets_ahead"] += want["reset_ahead"]
        if want["is_reset"] or want["reset_ahead"]:
            self.reset_edges.setdefault(want["ch"], []).append(cycle)


async def start(dut, seed, max_cycles):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    cocotb.start_soon(watchdog(dut, max_cycles))
    fe_stages = int(dut.FE_STAGES.value)
    bench = Bench(dut, fe_stages, seed)
    await bench.reset()
    return bench


async def watchdog(dut, max_cycles):
    for _ in range(max_cycles):
        await RisingEdge(dut.i_clk)
    raise AssertionError(f"watchdog: test still running after {max_cycles} cycles")


def sample_of(rng, ch):
    return (ch, rng.randrange(-2048, 2048), rng.randrange(-2048, 2048))


@cocotb.test()
async def init_sweep_and_cadence(dut):
    """TREADY, o_init_done and o_slot timing after reset, and after a reset in mid-traffic."""
    bench = await start(dut, 11, 20000)
    rng = random.Random(3)

    def traffic(cycle):
        # A sample on the first cycle TREADY can be high
        if cycle == SWEEP or (cycle > SWEEP and rng.random() < 0.04):
            return sample_of(rng, rng.randrange(NUM_CH)), 0
        return None, 0

    await bench.run(SWEEP + 40 * SLOT, traffic)
    dut._log.info("first run: %s", bench.stats)
    assert bench.stats["samples"] > 20
    # Reset in mid-traffic: every record must come back idle
    await bench.reset()

    def traffic2(cycle):
        if cycle >= SWEEP and rng.random() < 0.05:
            return sample_of(rng, rng.randrange(NUM_CH)), 0
        return None, 0

    await bench.run(SWEEP + 60 * SLOT, traffic2)
    dut._log.info("after reset: %s", bench.stats)


@cocotb.test()
async def traffic_overflow_and_disable(dut):
    """Random load with overflow, disabled channels, quiesce and hold-back."""
    bench = await start(dut, 12, 40000)
    rng = random.Random(5)
    hot = [3, 4, 77]

    def traffic(cycle):
        if cycle == SWEEP + 2000:
            bench.cfg["ch_enable"] &= ~(1 << 4)
        if cycle == SWEEP + 3000:
            bench.cfg["enable"] = 0
        if cycle == SWEEP + 3300:
            bench.cfg["enable"] = 1
        if cycle == SWEEP + 4000:
            bench.cfg["quiesce"] = 1
        if cycle == SWEEP + 4400:
            bench.cfg["quiesce"] = 0
        if cycle < SWEEP:
            return None, 0
        # Bursts well above the slot rate on a few channels
        if (cycle // 500) % 2 == 0:
            if rng.random() < 0.3:
                return sample_of(rng, rng.choice(hot)), 0
        elif rng.random() < 0.04:
            return sample_of(rng, rng.randrange(NUM_CH)), 0
        return None, 0

    await bench.run(SWEEP + 6000, traffic)
    dut._log.info("stats: %s", bench.stats)
    assert bench.stats["overflows"] > 10, "no overflow reached"
    assert bench.stats["drops_disabled"] > 5, "no disabled-channel drop reached"
    assert bench.stats["hold_rel"] > 0, "no hold release seen"


@cocotb.test()
async def reset_tokens(dut):
    """Resets of silent channels in empty slots, and resets that go ahead of waiting samples."""
    bench = await start(dut, 13, 40000)
    rng = random.Random(9)
    requested = {}

    def traffic(cycle):
        ch_reset = 0
        transfer = None
        # Drain at the end so that every request must have been served
        if cycle < SWEEP or cycle >= SWEEP + 8000:
            return None, 0
        # Silent channels, several at once, on every cycle of the slot
        if cycle % 97 == 0:
            for _ in range(rng.randrange(1, 5)):
                ch_reset |= 1 << rng.randrange(NUM_CH)
        # Resets of a busy channel while its samples wait
        if rng.random() < 0.015:
            transfer = sample_of(rng, rng.choice([10, 11]))
        elif rng.random() < 0.02:
            transfer = sample_of(rng, rng.randrange(NUM_CH))
        if rng.random() < 0.003:
            ch_reset |= 1 << rng.choice([10, 11])
        for ch in range(NUM_CH):
            if (ch_reset >> ch) & 1:
                requested[ch] = cycle
        return transfer, ch_reset

    await bench.run(SWEEP + 8000 + 40 * SLOT, traffic)
    dut._log.info("stats: %s", bench.stats)
    assert bench.stats["resets"] > 50, "too few reset tokens"
    assert bench.stats["samples"] > 100, "too few sample tokens"
    # The pick of a token is made 18 cycles before its edge. A request merged into a set bit in cycle 0 is
    # served by the pick of cycle 1, so any later pick that carries a reset serves it.
    for ch, cycle in requested.items():
        served = [edge for edge in bench.reset_edges.get(ch, []) if edge - (SLOT - 2) > cycle]
        assert served, f"channel {ch}: request of cycle {cycle} never served"


@cocotb.test()
async def idle_under_resets_and_traffic(dut):
    """o_idle under traffic and resets, then under quiesce with samples queued and after 128 resets."""
    bench = await start(dut, 14, 80000)
    rng = random.Random(15)
    hot = [20, 21, 90]
    # Quiesce halfway through a stretch of bursts
    quiesce = SWEEP + 10200
    group = quiesce + 5
    single = quiesce + 1500
    full = single + 5000
    end = full + SLOT + QUIESCE_IDLE[bench.fe_stages][1] + 20 * SLOT
    marks = {}
    phases = []

    def traffic(cycle):
        ch_reset = 0
        transfer = None
        model = bench.model
        if cycle < SWEEP:
            return None, 0
        if cycle < quiesce:
            # Bursts on a few channels, light traffic on all, then silence, with resets throughout
            stretch = (cycle // 400) % 5
            if stretch == 0 and rng.random() < 0.2:
                transfer = sample_of(rng, rng.choice(hot))
            elif stretch == 1 and rng.random() < 0.03:
                transfer = sample_of(rng, rng.randrange(NUM_CH))
            if rng.random() < 0.005:
                ch_reset = 1 << rng.choice(hot + [rng.randrange(NUM_CH)])
            return transfer, ch_reset
        if cycle == quiesce:
            bench.cfg["quiesce"] = 1
            marks["queued"] = len(model.fifo)
            marks["in flight"] = bin(model.inflight | model.reset_inflight).count("1")
            # Offer a sample that quiesce refuses
            return sample_of(rng, hot[0]), 0
        if cycle == group:
            # Every channel of a group while samples still wait in the intake
            return None, sum(1 << ch for ch in range(0, NUM_CH, 3))
        if single <= cycle < full - 10 * SLOT and bench.was_idle and model.phase == len(phases) % SLOT:
            # One request at a time after an idle cycle, in each slot cycle in turn
            phases.append(model.phase)
            return None, 1 << rng.randrange(NUM_CH)
        if cycle >= full and "full" not in marks and model.phase == 0:
            # Every channel in cycle 0, the latest that misses the next pick
            marks["full"] = cycle
            marks["full idle before"] = int(model.idle(0))
            return None, (1 << NUM_CH) - 1
        return None, 0

    await bench.run(end, traffic)
    dut._log.info("stats: %s, idle in %d cycles, %d rises", bench.stats, bench.idle_cycles, len(bench.idle_rises))
    dut._log.info("at quiesce: %d samples queued, %d channels with a token in flight", marks["queued"],
                  marks["in flight"])
    assert marks["queued"] > 0 and marks["in flight"] > 0, "quiesce found the intake empty"
    before = [cycle for cycle in bench.idle_rises if SWEEP < cycle < quiesce]
    dut._log.info("before quiesce: o_idle rose %d times", len(before))
    assert len(before) >= 3, f"o_idle rose only {len(before)} times under traffic"
    group_rise = min(cycle for cycle in bench.idle_rises if cycle > group)
    dut._log.info("group of %d resets under quiesce: idle %d cycles after the request",
                  len(range(0, NUM_CH, 3)), group_rise - group)
    singles = [cycle for cycle in bench.idle_rises if single < cycle <= full]
    dut._log.info("%d single resets, requested in slot cycles %s", len(singles), phases)
    assert len(singles) >= SLOT, f"only {len(singles)} single resets rose idle again"
    assert marks["full idle before"], "not idle before the reset of every channel"
    rise = [cycle for cycle in bench.idle_rises if cycle > marks["full"]]
    assert rise, "o_idle did not rise after the reset of every channel"
    latency = rise[0] - marks["full"]
    least, most = QUIESCE_IDLE[bench.fe_stages]
    dut._log.info("128 resets under quiesce: idle %d cycles after the request, bounds %d to %d", latency, least,
                  most)
    assert least <= latency <= most, f"o_idle rose {latency} cycles after 128 reset requests, not {least} to {most}"


@pytest.mark.parametrize("fe_stages", [5, 4])
def test_ingress(fe_stages):
    root = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_ingress",
        sources=[root / "fol_pkg.sv", root / "fol_ingress_pkg.sv", root / "fol_ram_sp.sv", root / "fol_fifo.sv",
                 root / "fol_ingress.sv"],
        test_module="test_ingress",
        test_dir=Path(__file__).parent,
        build_name=f"ingress/fe{fe_stages}",
        parameters={"FE_STAGES": fe_stages},
    )
