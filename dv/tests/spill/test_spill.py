"""fol_spill unit tests."""

import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge

from common import runner
from spill_model import NUM_CH, SpillModel, burst_symbols, llr_byte
from tests.ingress.fol_types import COMMON, REC, TOK, spill_cfg_word

SLOT = 20
SWEEP = 128
RING_BASE = 0x12_3400_0000
QUEUE_DEPTH = 64

PROFILES = {
    # Small bursts so that a 4 KB ring wraps quickly
    (0, 0): dict(k=8, d=200, p=0, lead_len=16, lead_pat=0x0000_A5C3, pilot_pat=0x1234, gen0=0o23,
                 gen1=0o35, f1=5, f2=14, iter_limit=6, verify_thr=0),
    # Pilot groups: N = 168, 4 groups of 4, 184 symbols
    (1, 1): dict(k=64, d=40, p=4, lead_len=32, lead_pat=0x8000_0001, pilot_pat=0xBEEF, gen0=0o31,
                 gen1=0o27, f1=11, f2=42, iter_limit=9, verify_thr=0),
    (2, 0): dict(k=16, d=20, p=3, lead_len=9, lead_pat=0x0000_0100, pilot_pat=0x0007, gen0=0o23,
                 gen1=0o35, f1=3, f2=10, iter_limit=1, verify_thr=0),
    # The reset profile: N = 168, 5 groups of 4, 188 symbols
    (3, 0): dict(k=64, d=32, p=4, lead_len=24, lead_pat=0x00B5_A6C3, pilot_pat=0x0006, gen0=0o23,
                 gen1=0o35, f1=101, f2=42, iter_limit=6, verify_thr=0),
}


def split(value, fields):
    """Unpack a packed struct given as (name, width) pairs, most significant first."""
    out = {}
    for name, width in reversed(fields):
        out[name] = value & ((1 << width) - 1)
        value >>= width
    return out


AW_FIELDS = [("addr", 40), ("len", 8)]
W_FIELDS = [("data", 64), ("strb", 8), ("last", 1)]
JOB_FIELDS = [("ch", 7), ("seq", 16), ("hdr_off", 16), ("size", 7), ("err", 1), ("aborted", 1)]


class Memory:
    """AXI write subordinate with random stalls, delayed in-order responses and SLVERR.

    b_delay is the range of cycles from a write's last data beat to its
    response. With late_accept set, nothing of a write is accepted in the
    first late_accept cycles after its address is first offered, and every
    beat is accepted after that.
    """

    def __init__(self, rng, ring_size, stall=0.3, b_delay=(1, 12), late_accept=None):
        self.rng = rng
        self.ring_bytes = ring_size * 4096
        self.stall = stall
        self.b_delay = b_delay
        self.late_accept = late_accept
        self.offered = None
        self.aw_open = False
        self.w_open = False
        self.bytes = {}
        self.aw = deque()
        self.w = deque()
        self.beats = []
        self.b = deque()
        self.hold_b = set()
        self.inject = set()
        self.writes = 0
        self.log = []

    def channel(self, addr):
        return (addr - RING_BASE) // self.ring_bytes

    def ready(self, cycle):
        if self.late_accept is not None:
            ready = int(self.offered is not None and cycle >= self.offered + self.late_accept)
            return ready, ready
        return int(self.rng.random() >= self.stall), int(self.rng.random() >= self.stall)

    def offer(self, cycle, aw_valid):
        """Note the first cycle in which a write's address is offered."""
        if aw_valid and self.offered is None:
            self.offered = cycle
            self.aw_open = True
            self.w_open = True

    def close(self):
        """Forget the offer once the address and the last beat are both taken."""
        if not self.aw_open and not self.w_open:
            self.offered = None

    def take_aw(self, aw, cycle):
        addr, length = aw["addr"], aw["len"]
        assert length in (1, 3), f"AWLEN {length}"
        assert addr % 16 == 0 and (length == 1 or addr % 32 == 0), f"misaligned write {addr:#x}"
        assert (addr % 4096) + 8 * (length + 1) <= 4096, f"write crosses 4 KB at {addr:#x}"
        ch = self.channel(addr)
        assert 0 <= ch < NUM_CH, f"write outside every ring: {addr:#x}"
        end = RING_BASE + (ch + 1) * self.ring_bytes
        assert addr + 8 * (length + 1) <= end, f"write crosses the end of ring {ch}"
        self.aw.append((addr, length))
        self.aw_open = False
        self.close()
        self.match(cycle)

    def take_w(self, w, cycle):
        assert w["strb"] == 0xFF, "partial strobes"
        self.beats.append(w["data"])
        if w["last"]:
            self.w.append(self.beats)
            self.beats = []
            self.w_open = False
            self.close()
        self.match(cycle)

    def match(self, cycle):
        while self.aw and self.w:
            addr, length = self.aw.popleft()
            beats = self.w.popleft()
            assert len(beats) == length + 1, f"{len(beats)} beats for AWLEN {length}"
            for index, beat in enumerate(beats):
                for byte in range(8):
                    self.bytes[addr + 8 * index + byte] = (beat >> (8 * byte)) & 0xFF
            error = addr in self.inject
            self.writes += 1
            self.log.append((cycle, addr, length, error))
            self.b.append({"addr": addr, "len": length, "error": error,
                           "due": cycle + self.rng.randrange(*self.b_delay)})

    def b_head(self, cycle):
        if not self.b:
            return None
        head = self.b[0]
        if head["due"] > cycle or self.channel(head["addr"]) in self.hold_b:
            return None
        return head

    def read(self, addr, count):
        return bytes(self.bytes.get(addr + i, 0xAA) for i in range(count))


class Bench:
    def __init__(self, dut, seed, ring_size=1, stall=0.3, b_delay=(1, 12), late_accept=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ring_size = ring_size
        self.model = SpillModel(ring_size)
        self.mem = Memory(random.Random(seed + 1), ring_size, stall, b_delay, late_accept)
        self.watch = None
        self.cycle = 0
        self.slots = deque()
        self.queue_ready = True
        self.queue = deque()
        self.return_delay = (20, 200)
        self.quiesce = 0
        self.accepted = []
        self.events = {"ring_full": 0, "pend_drop": 0, "spill_err": 0, "job_created": 0}
        self.aborts = []
        self.checked_bursts = 0
        self.seq = {}

    # Token schedule
    def add_slot(self, tok=None):
        self.slots.append(tok)

    def burst(self, ch, prof_key, first_with_verify=True, llr=None, reset_after=None):
        """Tokens of one verified burst on channel ch, in slot order."""
        prof = PROFILES[prof_key]
        syms = burst_symbols(prof)
        seq = self.seq.get(ch, self.rng.randrange(1 << 16))
        self.seq[ch] = (seq + 1) & 0xFFFF
        toks = []
        base = {"ch": ch, "prof": prof_key, "seq": seq}
        if not first_with_verify:
            toks.append(dict(base, verify_pass=1))
        for index in range(syms):
            tok = dict(base, sym_valid=1, sym_idx=index,
                       llr=(llr(index) if llr else self.rng.randrange(-32, 32)))
            if index == 0 and first_with_verify:
                tok["verify_pass"] = 1
            if index == syms - 1:
                tok.update(sym_last=1, snr_est=self.rng.randrange(1 << 16),
                           isi_w=self.rng.randrange(256), llr_scale=self.rng.randrange(256),
                           freq_est=self.rng.randrange(1 << 16),
                           timing_est=self.rng.randrange(1 << 16))
            toks.append(tok)
        return toks

    def tok_word(self, tok):
        prof_idx, prof_copy = tok.get("prof", (0, 0))
        rec = REC.pack(common=COMMON.pack(prof_idx=prof_idx, prof_copy=prof_copy, seq=tok.get("seq", 0),
                                          hold=1, mode=2), view=0x5A5A5A)
        # A sample that carries its reset starts from the idle record
        if tok.get("reset_ahead"):
            rec = 0
        return TOK.pack(valid=1, is_reset=tok.get("is_reset", 0), reset_ahead=tok.get("reset_ahead", 0),
                        ch=tok["ch"], rec=rec,
                        sym_valid=tok.get("sym_valid", 0), llr=tok.get("llr", 0),
                        sym_idx=tok.get("sym_idx", 0), sym_last=tok.get("sym_last", 0),
                        verify_pass=tok.get("verify_pass", 0), verify_fail=tok.get("verify_fail", 0),
                        snr_est=tok.get("snr_est", 0), isi_w=tok.get("isi_w", 0),
                        llr_scale=tok.get("llr_scale", 0), freq_est=tok.get("freq_est", 0),
                        timing_est=tok.get("timing_est", 0), re=0x123, im=0x456)

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_cfg.value = spill_cfg_word(ring_base=RING_BASE, ring_size=self.ring_size, profiles=PROFILES)
        dut.i_slot.value = 0
        dut.i_tok.value = 0
        dut.i_aw_ready.value = 0
        dut.i_w_ready.value = 0
        dut.i_b_valid.value = 0
        dut.i_b_resp.value = 0
        dut.i_job_ready.value = 0
        dut.i_free_valid.value = 0
        dut.i_free.value = 0
        dut.i_quiesce.value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(SWEEP + 2):
            await RisingEdge(dut.i_clk)

    async def run(self, max_cycles, actions=None, drain=True, cycle_actions=None):
        """Play the slot schedule, then drain.

        actions maps a slot number to a callable run at the start of that slot,
        cycle_actions maps (slot number, slot cycle) to one run in that cycle.
        """
        dut = self.dut
        actions = actions or {}
        cycle_actions = cycle_actions or {}
        slot_no = 0
        cur_tok = None
        idle_slots = 0
        for _ in range(max_cycles):
            phase = self.cycle % SLOT
            # Drive this cycle
            if phase == 0:
                if slot_no in actions:
                    actions[slot_no](self)
                cur_tok = self.slots.popleft() if self.slots else None
                dut.i_tok.value = self.tok_word(cur_tok) if cur_tok else 0
                slot_no += 1
            if (slot_no - 1, phase) in cycle_actions:
                cycle_actions[(slot_no - 1, phase)](self)
            dut.i_slot.value = int(phase == SLOT - 1)
            dut.i_quiesce.value = self.quiesce
            aw_ready, w_ready = self.mem.ready(self.cycle)
            dut.i_aw_ready.value = aw_ready
            dut.i_w_ready.value = w_ready
            b_head = self.mem.b_head(self.cycle)
            dut.i_b_valid.value = int(b_head is not None)
            dut.i_b_resp.value = (2 if b_head["error"] else 0) if b_head else 0
            job_ready = int(self.queue_ready and len(self.queue) < QUEUE_DEPTH)
            dut.i_job_ready.value = job_ready
            ret = None
            # Returns only early in a slot, so that they never race a reservation
            if self.queue and phase <= 5 and self.queue[0][0] <= self.cycle:
                ret = self.queue[0][1]
            dut.i_free_valid.value = int(ret is not None)
            dut.i_free.value = ((ret.ch << 7) | ret.size) if ret is not None else 0

            await ReadOnly()
            self.sample(cur_tok, phase, aw_ready, w_ready, b_head, job_ready, ret)
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            # Hand the token to the model once the slot edge has taken it
            if phase == SLOT - 1 and cur_tok is not None:
                prof = PROFILES[cur_tok.get("prof", (0, 0))] if not cur_tok.get("is_reset") else None
                self.model.token(cur_tok, prof)
            if phase == SLOT - 1 and not self.slots and slot_no > max(actions, default=0):
                idle_slots += 1
                if not drain or (idle_slots > 4 and self.quiet()):
                    break
        else:
            raise AssertionError(f"watchdog: not drained after {max_cycles} cycles")

    def quiet(self):
        return (not self.queue and not self.mem.b and not self.mem.aw and not self.model.pending
                and int(self.dut.o_idle.value) == 1 and all(b is None for b in self.model.waiting))

    def sample(self, cur_tok, phase, aw_ready, w_ready, b_head, job_ready, ret):
        dut = self.dut
        cycle = self.cycle
        self.mem.offer(cycle, int(dut.o_aw_valid.value))
        if self.watch is not None:
            self.watch.sample()
        if int(dut.o_aw_valid.value):
            assert not (self.quiesce and self.quiesce_since_idle), f"cycle {cycle}: AW while quiesced"
            if aw_ready:
                self.mem.take_aw(split(int(dut.o_aw.value), AW_FIELDS), cycle)
        if int(dut.o_w_valid.value) and w_ready:
            self.mem.take_w(split(int(dut.o_w.value), W_FIELDS), cycle)
        if b_head is not None and int(dut.o_b_ready.value):
            self.mem.b.popleft()
            ch = self.mem.channel(b_head["addr"])
            if b_head["len"] == 3:
                self.model.job_made(ch, self.queue_ready)
        if int(dut.o_job_valid.value) and job_ready:
            self.job_accepted(split(int(dut.o_job.value), JOB_FIELDS))
        if ret is not None and int(dut.o_free_ready.value):
            self.queue.popleft()
            self.model.free(ret.ch, ret.size)
        if int(dut.o_abort_valid.value):
            assert phase == 18, f"cycle {cycle}: abort in slot cycle {phase}"
            self.aborts.append(int(dut.o_abort_ch.value))
        for name in self.events:
            if int(getattr(dut, f"o_evt_{name}").value):
                self.events[name] += 1
        if self.quiesce and int(dut.o_idle.value):
            self.quiesce_since_idle = True
            self.idle_in_quiesce = True
        if not self.quiesce:
            self.quiesce_since_idle = False

    quiesce_since_idle = False
    idle_in_quiesce = False

    def job_accepted(self, got):
        assert self.model.expected, f"cycle {self.cycle}: unexpected job entry {got}"
        burst = self.model.expected.pop(0)
        want = {"ch": burst.ch, "seq": burst.seq, "hdr_off": burst.hdr_off, "size": burst.size, "err": int(burst.err),
                "aborted": int(burst.aborted)}
        assert got == want, f"cycle {self.cycle}: job entry {got}, expected {want}"
        self.accepted.append(burst)
        # Check the ring content of every burst stored without error
        if not burst.err:
            self.check_burst(burst)
        delay = self.rng.randrange(*self.return_delay)
        self.queue.append((self.cycle + delay, Return(burst.ch, burst.size)))

    def check_burst(self, burst):
        ring = RING_BASE + burst.ch * self.ring_size * 4096
        units = self.ring_size * 128

        def unit_addr(index):
            return ring + 32 * ((burst.hdr_off + index) % units)

        header = self.mem.read(unit_addr(0), 32)
        assert header == burst.header, (
            f"ch {burst.ch} header at unit {burst.hdr_off}:\n got {header.hex()}\nwant {burst.header.hex()}")
        count = len(burst.llrs)
        padded = -(-count // 16) * 16
        for index in range(padded):
            addr = unit_addr(1 + index // 32) + index % 32
            got = self.mem.bytes.get(addr)
            want = llr_byte(burst.llrs[index]) if index < count else 0
            assert got == want, f"ch {burst.ch} symbol {index}: byte {got}, expected {want:#x}"
        self.checked_bursts += 1

    def check_end(self):
        dut = self.dut
        assert not self.model.expected, f"jobs never offered: {[(b.ch, b.hdr_off) for b in self.model.expected]}"
        for name, count in self.model.events.items():
            assert self.events[name] == count, f"o_evt_{name}: {self.events[name]} pulses, expected {count}"
        assert self.aborts == self.model.aborts, f"aborts {self.aborts}, expected {self.model.aborts}"
        assert int(dut.o_idle.value) == 1, "not idle at the end"
        assert all(u == 0 for u in self.model.used), "model rings not empty"
        # Ring state in the RAM: every ring empty, write positions as modelled
        ram = dut.u_ring.u_ring_ram
        mem = ram.g_flops.mem if hasattr(ram, "g_flops") else ram.mem
        for ch in range(NUM_CH):
            word = int(mem[ch].value)
            used = (word >> 48) & 0xFFFF
            wr = (word >> 64) & 0xFFFF
            cur = (word >> 41) & 0x7F
            assert used == 0 and cur == 0, f"ring {ch}: {used} units in use, burst size {cur}"
            assert wr == self.model.wr[ch], f"ring {ch}: write position {wr}, expected {self.model.wr[ch]}"


class Return:
    def __init__(self, ch, size):
        self.ch = ch
        self.size = size


class EngineWatch:
    """Occupancy of the write path and the engine cycles of each write, read inside fol_spill_wr.

    A cycle counts toward the next write to finish while the engine works or
    a request waits, so a write's cycles include any wait for the staging port
    or a response slot.
    """

    PEAKS = ("req_count_r", "hdr_count_r", "trk_count_r", "hdr_trk_count_r")

    def __init__(self, dut):
        self.wr = dut.u_wr
        self.peak = dict.fromkeys(self.PEAKS, 0)
        self.charge = 0
        self.writes = []

    def sample(self):
        wr = self.wr
        for name in self.PEAKS:
            self.peak[name] = max(self.peak[name], int(getattr(wr, name).value))
        if int(wr.state_r.value) != 0 or int(wr.req_count_r.value) != 0:
            self.charge += 1
        if int(wr.send_done.value):
            # wr_req_t: ch, is_hdr, aborted, pos (16 bits), sub
            cur = int(wr.cur_r.value)
            self.writes.append((cur >> 19, (cur >> 18) & 1, self.charge))
            self.charge = 0

    def burst_end_cycles(self):
        """Engine cycles of each last half together with the header that follows it."""
        cycles = []
        for (ch, is_hdr, half), (next_ch, next_hdr, header) in zip(self.writes, self.writes[1:]):
            if ch == next_ch and not is_hdr and next_hdr:
                cycles.append(half + header)
        return cycles


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = Bench(dut, seed, **kwargs)
    await bench.reset()
    return bench


def block_queue(bench):
    """Refuse job entries at the queue."""
    bench.queue_ready = False


def unblock_queue(bench):
    """Take job entries again and admit the pending ones in the model."""
    bench.queue_ready = True
    bench.model.admit_all()


def interleave(bench, streams, gap=0):
    """Merge per-channel token lists round-robin into the slot schedule."""
    streams = [deque(s) for s in streams]
    while any(streams):
        for stream in streams:
            if stream:
                bench.add_slot(stream.popleft())
        for _ in range(gap):
            bench.add_slot(None)


@cocotb.test()
async def ring_wrap_and_returns(dut):
    """A 4 KB ring wrapping several times, pilot-profile sizing and ring returns."""
    bench = await start(dut, 21, ring_size=1, stall=0.4)
    wraps = deque()
    for _ in range(130):
        wraps.extend(bench.burst(0, (0, 0)))
        wraps.extend([None] * 4)
    other = deque()
    for _ in range(6):
        other.extend(bench.burst(77, (1, 1)))
        other.extend([None] * 4)
        other.extend(bench.burst(77, (2, 0), first_with_verify=False))
        other.extend([None] * 4)
    interleave(bench, [wraps, other])
    await bench.run(200000)
    bench.check_end()
    positions = [b.hdr_off for b in bench.accepted if b.ch == 0]
    passes = sum(1 for a, b in zip(positions, positions[1:]) if b < a)
    dut._log.info("ring 0 wrapped %d times; %d bursts checked; %d writes", passes,
                  bench.checked_bursts, bench.mem.writes)
    assert passes >= 3, f"ring 0 wrapped only {passes} times"


@cocotb.test()
async def slverr_mid_burst(dut):
    """SLVERR on one half in mid-burst: that job has err, the others are clean."""
    bench = await start(dut, 22, ring_size=2, stall=0.2)
    streams = []
    for ch in (3, 64, 127):
        toks = []
        for _ in range(3):
            toks.extend(bench.burst(ch, (1, 1)))
        streams.append(toks)
    interleave(bench, streams)
    # Burst 1 of channel 64 starts at unit 7, and its third half is at unit 9, byte 0
    ring = RING_BASE + 64 * 2 * 4096
    bench.mem.inject.add(ring + 32 * (7 + 1 + 1))
    real_take = bench.mem.take_aw

    def take_aw(aw, cycle):
        if aw["addr"] in bench.mem.inject:
            bench.model.write_error(64)
        real_take(aw, cycle)

    bench.mem.take_aw = take_aw
    await bench.run(60000)
    bench.check_end()
    errs = [(b.ch, b.hdr_off) for b in bench.accepted if b.err]
    dut._log.info("jobs with err: %s", errs)
    assert errs == [(64, 7)], f"jobs with err {errs}"


@cocotb.test()
async def pending_slots_and_drop(dut):
    """Queue blocked: pending slots fill, a second burst is dropped and rewound, admission order."""
    bench = await start(dut, 23, ring_size=1, stall=0.1)
    interleave(bench, [bench.burst(ch, (0, 0)) for ch in (9, 2, 40)], gap=1)
    for _ in range(30):
        bench.add_slot(None)
    # Channel 2's pending slot is busy, so this burst is dropped
    for tok in bench.burst(2, (0, 0)):
        bench.add_slot(tok)
    for _ in range(30):
        bench.add_slot(None)
    first_part = len(bench.slots)
    # One more burst on channel 2 must reuse the rewound space
    for _ in range(30):
        bench.add_slot(None)
    tail = bench.burst(2, (0, 0)) + bench.burst(5, (0, 0))
    for tok in tail:
        bench.add_slot(tok)

    await bench.run(80000, actions={0: block_queue, first_part: unblock_queue})
    bench.check_end()
    order = [(b.ch, b.hdr_off) for b in bench.accepted]
    dut._log.info("queue order: %s; drops %d", order, bench.events["pend_drop"])
    assert bench.events["pend_drop"] == 1
    # Channel 9 was pending first and is held on o_job, then round-robin goes on after 9
    assert [c for c, _ in order[:3]] == [9, 40, 2], f"admission order {order[:3]}"
    assert order[3] == (2, 3), f"burst after the drop at {order[3]}, expected unit 3"


@cocotb.test()
async def admissions_among_returns(dut):
    """Pending slots admitted while fast ring returns take the ring-state port."""
    bench = await start(dut, 31, ring_size=1, stall=0.1)
    bench.return_delay = (1, 4)
    channels = list(range(60, 84))
    interleave(bench, [bench.burst(ch, (0, 0)) for ch in channels], gap=1)
    for _ in range(30):
        bench.add_slot(None)
    first_part = len(bench.slots)
    for _ in range(60):
        bench.add_slot(None)

    await bench.run(80000, actions={0: block_queue, first_part: unblock_queue})
    bench.check_end()
    got = sorted(b.ch for b in bench.accepted)
    dut._log.info("%d entries admitted among returns", len(got))
    assert got == channels, f"entries {got}"


@cocotb.test()
async def resets_with_samples(dut):
    """Sample tokens that carry their channel's reset abort like reset tokens."""
    bench = await start(dut, 25, ring_size=1, stall=0.2)
    # Channel 20: reset with a sample in mid-burst, then a clean burst from the same position
    for tok in bench.burst(20, (0, 0))[:30]:
        bench.add_slot(tok)
    bench.add_slot({"ch": 20, "reset_ahead": 1})
    for tok in bench.burst(20, (0, 0)):
        bench.add_slot(tok)
    # Channel 21: responses held, reset with a sample right after the last symbol
    mark = len(bench.slots)
    for tok in bench.burst(21, (2, 0)):
        bench.add_slot(tok)
    bench.add_slot({"ch": 21, "reset_ahead": 1})
    release = len(bench.slots) + 3
    for _ in range(10):
        bench.add_slot(None)
    # Channel 22: an idle channel, so only the abort pulse shows
    bench.add_slot({"ch": 22, "reset_ahead": 1})
    for _ in range(10):
        bench.add_slot(None)

    def hold(b):
        b.mem.hold_b.add(21)

    def free_b(b):
        b.mem.hold_b.discard(21)

    await bench.run(80000, actions={mark: hold, release: free_b})
    bench.check_end()
    got = [(b.ch, b.hdr_off, b.aborted) for b in bench.accepted]
    dut._log.info("jobs: %s", got)
    assert (20, 0, False) in got, "channel 20 burst after the reset is not at the rewound position"
    assert (21, 0, True) in got, "channel 21 job awaiting responses was not aborted"
    assert bench.aborts == [20, 21, 22]


@cocotb.test()
async def channel_resets(dut):
    """Reset in mid-burst, right after the last symbol with responses held, and with a pending job."""
    bench = await start(dut, 24, ring_size=1, stall=0.2)
    # Channel 10: reset in mid-burst, then a clean burst from the same position
    toks = bench.burst(10, (0, 0))
    for tok in toks[:30]:
        bench.add_slot(tok)
    bench.add_slot({"ch": 10, "is_reset": 1})
    bench.add_slot({"ch": 10, "verify_fail": 1})
    for tok in bench.burst(10, (0, 0)):
        bench.add_slot(tok)
    # Channel 11: responses held, reset in the slot after the last symbol
    mark = len(bench.slots)
    for tok in bench.burst(11, (2, 0)):
        bench.add_slot(tok)
    bench.add_slot({"ch": 11, "is_reset": 1})
    release = len(bench.slots) + 3
    for _ in range(10):
        bench.add_slot(None)
    # Channel 12: job waits in its pending slot when the reset comes
    block_at = len(bench.slots)
    for tok in bench.burst(12, (0, 0)):
        bench.add_slot(tok)
    for _ in range(20):
        bench.add_slot(None)
    bench.add_slot({"ch": 12, "is_reset": 1})
    unblock_at = len(bench.slots) + 5
    for _ in range(10):
        bench.add_slot(None)
    for tok in bench.burst(12, (0, 0)):
        bench.add_slot(tok)

    def hold(b):
        b.mem.hold_b.add(11)

    def free_b(b):
        b.mem.hold_b.discard(11)

    await bench.run(80000, actions={mark: hold, release: free_b, block_at: block_queue, unblock_at: unblock_queue})
    bench.check_end()
    got = [(b.ch, b.hdr_off, b.aborted) for b in bench.accepted]
    dut._log.info("jobs: %s", got)
    assert (10, 0, False) in got, "channel 10 burst after the reset is not at the rewound position"
    assert (11, 0, True) in got, "channel 11 job awaiting responses was not aborted"
    assert (12, 0, True) in got and (12, 3, False) in got, "channel 12 pending job not aborted"
    assert bench.aborts == [10, 11, 12]


@cocotb.test()
async def resets_of_pending_entries(dut):
    """Reset of a pending entry held on o_job, taken in the abort cycle, and of one in the RAM."""
    bench = await start(dut, 26, ring_size=1, stall=0.2)
    interleave(bench, [bench.burst(13, (0, 0)), bench.burst(14, (0, 0))])
    for _ in range(20):
        bench.add_slot(None)
    bench.add_slot({"ch": 14, "is_reset": 1})
    for _ in range(5):
        bench.add_slot(None)
    reset_13 = len(bench.slots)
    bench.add_slot({"ch": 13, "is_reset": 1})
    for _ in range(5):
        bench.add_slot(None)

    # Channel 13 is held on o_job, and the queue takes it in the cycle of its abort
    await bench.run(40000, actions={0: block_queue}, cycle_actions={(reset_13 + 1, 18): unblock_queue})
    bench.check_end()
    got = [(b.ch, b.hdr_off, b.aborted) for b in bench.accepted]
    dut._log.info("jobs: %s", got)
    assert got == [(13, 0, True), (14, 0, True)], f"jobs {got}"
    assert bench.aborts == [14, 13]


@cocotb.test()
async def reset_entry_dropped_at_full_queue(dut):
    """A reset job that waits for responses, with an error, is dropped behind its pending slot."""
    bench = await start(dut, 27, ring_size=1, stall=0.2)

    # Fill channel 20's pending slot while the queue is blocked
    for tok in bench.burst(20, (0, 0)):
        bench.add_slot(tok)
    for _ in range(20):
        bench.add_slot(None)

    # Store a second burst with its responses held and an error on its first data unit
    mark = len(bench.slots)
    for tok in bench.burst(20, (0, 0)):
        bench.add_slot(tok)
    bench.add_slot({"ch": 20, "is_reset": 1})
    release = len(bench.slots) + 3
    for _ in range(20):
        bench.add_slot(None)
    unblock_at = len(bench.slots)
    for _ in range(10):
        bench.add_slot(None)
    bench.mem.inject.add(RING_BASE + 20 * 4096 + 32 * (3 + 1))
    real_take = bench.mem.take_aw

    def take_aw(aw, cycle):
        if aw["addr"] in bench.mem.inject:
            bench.model.write_error(20)
        real_take(aw, cycle)

    bench.mem.take_aw = take_aw

    def hold(b):
        b.mem.hold_b.add(20)

    def free_b(b):
        b.mem.hold_b.discard(20)

    await bench.run(60000, actions={0: block_queue, mark: hold, release: free_b, unblock_at: unblock_queue})
    bench.check_end()
    got = [(b.ch, b.hdr_off, b.aborted, b.err) for b in bench.accepted]
    dut._log.info("jobs: %s; events %s", got, bench.events)
    assert got == [(20, 0, True, False)], f"jobs {got}"
    assert bench.events["pend_drop"] == 1 and bench.events["spill_err"] == 1, f"events {bench.events}"
    assert bench.events["job_created"] == 1, f"events {bench.events}"
    assert bench.aborts == [20]


@cocotb.test()
async def write_queue_full(dut):
    """Quiesced writes fill the queue: halves are lost and every last half and header too."""
    bench = await start(dut, 27, ring_size=1, stall=0.0)
    channels = list(range(100, 118))
    interleave(bench, [bench.burst(ch, (2, 0)) for ch in channels])
    for _ in range(10):
        bench.add_slot(None)
    bench.quiesce = 1
    bench.model.lose_finals = True

    def release(b):
        b.quiesce = 0
        b.model.lose_finals = False

    await bench.run(80000, actions={len(bench.slots) - 2: release})
    bench.check_end()
    got = sorted((b.ch, b.err) for b in bench.accepted)
    dut._log.info("%d jobs, %d writes after release", len(got), bench.mem.writes)
    assert got == [(ch, True) for ch in channels], f"jobs {got}"
    assert bench.mem.writes == 16, f"{bench.mem.writes} writes, expected the 16 queued halves"


@cocotb.test()
async def lost_finals_pending(dut):
    """Entries made at once for lost last halves wait in pending slots with their own numbers."""
    bench = await start(dut, 29, ring_size=1, stall=0.0)
    channels = list(range(40, 58))
    interleave(bench, [bench.burst(ch, (2, 0)) for ch in channels])
    for _ in range(10):
        bench.add_slot(None)
    bench.quiesce = 1
    bench.queue_ready = False
    bench.model.lose_finals = True

    def release(b):
        b.quiesce = 0
        b.queue_ready = True
        b.model.lose_finals = False

    await bench.run(80000, actions={len(bench.slots) - 2: release})
    bench.check_end()
    got = sorted((b.ch, b.err) for b in bench.accepted)
    dut._log.info("%d jobs admitted from pending slots, sequence numbers %s", len(got),
                  [b.seq for b in bench.accepted])
    assert got == [(ch, True) for ch in channels], f"jobs {got}"


@cocotb.test()
async def quiesce_stops_writes(dut):
    """No write while quiesced; a short quiesce is harmless, a long one overruns staging."""
    bench = await start(dut, 25, ring_size=1, stall=0.3)
    streams = [bench.burst(ch, (1, 1)) + [None] * 20 + bench.burst(ch, (1, 1)) for ch in (20, 21)]
    interleave(bench, streams)

    def on(b):
        b.quiesce = 1

    def off(b):
        b.quiesce = 0

    def long_on(b):
        # 40 symbols per channel arrive before writes resume: two halves complete
        b.quiesce = 1
        b.model.mark_err(20)
        b.model.mark_err(21)

    await bench.run(80000, actions={100: on, 110: off, 500: long_on, 580: off})
    bench.check_end()
    assert bench.idle_in_quiesce, "o_idle never rose while quiesced"
    errs = [(b.ch, b.hdr_off) for b in bench.accepted if b.err]
    dut._log.info("%d writes in all; jobs with err %s", bench.mem.writes, errs)
    assert errs == [(20, 7), (21, 7)], f"jobs with err {errs}"


@cocotb.test()
async def one_edge_reset_at_final_commit(dut):
    """A reset of one clock edge in the cycle that commits a burst's last symbol leaves no header write behind."""
    bench = await start(dut, 27, ring_size=1, stall=0.0)
    for tok in bench.burst(30, (1, 1)) + [None] * 10:
        bench.add_slot(tok)
    taken = []

    # Pull i_rst_n low for exactly one rising edge once the final commit is seen
    async def reset_at_final():
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.push_final.value):
                dut.i_rst_n.value = 0
                taken.append(bench.cycle)
                await RisingEdge(dut.i_clk)
                dut.i_rst_n.value = 1
                return

    watcher = cocotb.start_soon(reset_at_final())
    play = cocotb.start_soon(bench.run(20000, drain=False))
    await First(watcher, play)
    play.cancel()
    assert taken, "the burst never reached its final commit"

    # Keep the bus ready and the slots running, and watch for any write
    dut.i_tok.value = 0
    dut.i_aw_ready.value = 1
    dut.i_w_ready.value = 1
    dut.i_b_valid.value = 0
    dut.i_free_valid.value = 0
    writes = 0
    for cycle in range(2 * SWEEP + 400):
        dut.i_slot.value = int(cycle % SLOT == SLOT - 1)
        await ReadOnly()
        writes += int(dut.o_aw_valid.value)
        await RisingEdge(dut.i_clk)
    dut._log.info("reset at cycle %d, %d AW cycles after it", taken[0], writes)
    assert writes == 0, f"{writes} AW cycles after a reset that fell on the final commit"


async def eight_burst_ends(dut, seed, channels, stall, b_delay):
    """End a burst on each of eight channels in consecutive slots and require every job without error."""
    bench = await start(dut, seed, ring_size=1, stall=stall, b_delay=b_delay)
    interleave(bench, [bench.burst(ch, (3, 0)) for ch in channels])
    await bench.run(80000)
    bench.check_end()
    got = sorted((b.ch, b.err) for b in bench.accepted)
    dut._log.info("jobs: %s", got)
    assert got == [(ch, False) for ch in channels], f"jobs {got}"


@cocotb.test()
async def burst_ends_with_late_responses(dut):
    """Eight burst ends in consecutive slots, every response 100 cycles after its last beat: no job loses its burst."""
    await eight_burst_ends(dut, 41, [2, 19, 33, 50, 64, 81, 99, 127], stall=0.0, b_delay=(100, 101))


@cocotb.test()
async def burst_ends_with_slow_writes(dut):
    """Eight burst ends in consecutive slots, AW and W each ready in 30% of cycles: no job loses its burst."""
    await eight_burst_ends(dut, 42, [5, 6, 40, 41, 88, 89, 120, 121], stall=0.7, b_delay=(20, 21))


@cocotb.test()
async def burst_end_budget(dut):
    """A burst end in every slot at the slowest memory of the write budget.

    Every write is taken in full n + 3 cycles after its address is first
    offered, and its response comes 160 cycles after its last beat. Each burst
    end must then cost the engine at most 20 cycles, one slot, and at most 20
    writes and 10 headers may await their responses.
    """
    bench = await start(dut, 43, ring_size=1, b_delay=(160, 161), late_accept=3)
    channels = list(range(1, NUM_CH, 4))
    interleave(bench, [bench.burst(ch, (0, 0)) for ch in channels])
    bench.watch = EngineWatch(dut)
    await bench.run(120000)
    bench.check_end()
    got = sorted((b.ch, b.err) for b in bench.accepted)
    assert got == [(ch, False) for ch in channels], f"jobs {got}"
    cycles = bench.watch.burst_end_cycles()
    peak = bench.watch.peak
    dut._log.info("%d burst ends, engine cycles each %d to %d; peaks: %s", len(cycles), min(cycles), max(cycles),
                  peak)
    assert len(cycles) == len(channels), f"{len(cycles)} burst ends seen, expected {len(channels)}"
    assert max(cycles) <= SLOT, f"a burst end took {max(cycles)} engine cycles, more than one slot"
    assert peak["trk_count_r"] <= 20, f"{peak['trk_count_r']} writes awaited their responses at once"
    assert peak["hdr_trk_count_r"] <= 10, f"{peak['hdr_trk_count_r']} headers awaited their responses at once"


def test_spill():
    root = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_spill",
        sources=[root / "fol_pkg.sv", root / "fol_spill_pkg.sv", root / "fol_ram_sp.sv", root / "fol_ram_1r1w.sv",
                 root / "fol_spill_wr.sv", root / "fol_spill_ring.sv", root / "fol_spill.sv"],
        test_module="test_spill",
        test_dir=Path(__file__).parent,
        build_name="spill",
    )
