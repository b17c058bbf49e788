"""fol_out unit tests."""

import random
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import runner

FILL = 0xA5
PAYLOAD_BASE = 0x12_3450_0000
STATUS_BASE = 0x12_3460_0000
COMP_BASE = 0x12_3470_0000
STATUS_CODES = {"OK": 0, "CRC_FAIL": 1, "SPILL_ERROR": 2, "ABORTED": 3, "FETCH_ERROR": 4}
RESP_OKAY = 0
RESP_SLVERR = 2


@dataclass
class Job:
    ch: int
    seq: int
    status: int
    iterations: int
    crc_ok: int
    early_stop: int
    decoded: int
    k: int
    num_syms: int
    snr: int
    freq: int
    timing: int
    payload: bytes = b""
    # Filled in as the job runs
    slot: int = -1
    phase: int = -1
    head: int = -1
    data_err: bool = False
    payload_err: bool = False
    status_err: bool = False
    comp_err: bool = False
    data_b_cycles: list = field(default_factory=list)
    comp_aw_cycle: int = -1
    comp_b_cycle: int = -1
    done_cycle: int = -1
    released_cycle: int = -1
    last_read_cycle: int = -1


def random_job(rng, seq, decoded=None):
    if decoded is None:
        decoded = rng.random() < 0.7
    k = rng.choice([64, 72, 128, 520, 1000, 1024, 8 * rng.randrange(8, 129)])
    if decoded:
        status = rng.choice([STATUS_CODES["OK"], STATUS_CODES["CRC_FAIL"]])
    else:
        status = rng.choice(
            [STATUS_CODES["SPILL_ERROR"], STATUS_CODES["ABORTED"], STATUS_CODES["FETCH_ERROR"]]
        )
    return Job(
        ch=rng.randrange(128),
        seq=seq & 0xFFFF,
        status=status,
        iterations=rng.randrange(16) if decoded else 0,
        crc_ok=int(status == STATUS_CODES["OK"]) if decoded else 0,
        early_stop=rng.randrange(2) if decoded else 0,
        decoded=int(decoded),
        k=k,
        num_syms=rng.randrange(4096),
        snr=rng.randrange(1 << 16),
        freq=rng.randrange(1 << 16),
        timing=rng.randrange(1 << 16),
        payload=bytes(rng.randrange(256) for _ in range(k // 8)),
    )


def status_record(job):
    """Status record bytes, little-endian, from the field offsets of the interface specification."""
    rec = bytearray(32)
    rec[0] = job.status
    rec[1] = job.ch
    rec[2:4] = job.seq.to_bytes(2, "little")
    rec[4] = job.iterations
    rec[5] = job.crc_ok | (job.early_stop << 1)
    rec[6:8] = job.k.to_bytes(2, "little")
    rec[8:10] = job.snr.to_bytes(2, "little")
    rec[10:12] = job.freq.to_bytes(2, "little")
    rec[12:14] = job.timing.to_bytes(2, "little")
    rec[14:16] = job.num_syms.to_bytes(2, "little")
    return bytes(rec)


def comp_entry(job):
    ent = bytearray(8)
    ent[0] = job.status | (int(job.data_err) << 4) | (job.phase << 7)
    ent[1] = job.ch
    ent[2:4] = job.seq.to_bytes(2, "little")
    ent[4:6] = job.slot.to_bytes(2, "little")
    return bytes(ent)


class Bench:
    """Cycle loop driving fol_out_tb and modelling memory and the decision bank."""

    def __init__(self, dut, seed, comp_log2=3, stall=0.3, err_rate=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.comp_log2 = comp_log2
        self.stall = stall
        self.err_rate = err_rate
        self.err_kinds = set()
        self.cycle = 0
        self.mem = {}
        self.expected = {}
        self.jobs_in = deque()
        self.offered = None
        self.current = None
        self.finished = []
        self.aw_queue = deque()
        self.w_beats = deque()
        self.b_queue = deque()
        self.b_active = None
        self.rd_queue = deque()
        self.tail = 0
        self.head_seen = 0
        self.events = {"job_done": 0, "out_err": 0, "early_stop": 0, "crc_fail": 0}
        self.released = 0
        self.auto_tail = 0.0
        self.quiesce = 0
        self.idle_violations = 0
        self.touched_slots = set()

    async def reset(self):
        d = self.dut
        await RisingEdge(d.clk)
        d.rst_n.value = 0
        d.payload_base.value = PAYLOAD_BASE
        d.status_base.value = STATUS_BASE
        d.comp_base.value = COMP_BASE
        d.comp_log2.value = self.comp_log2
        d.comp_tail.value = 0
        d.quiesce.value = 0
        d.res_valid.value = 0
        d.dec_rd_valid.value = 0
        d.dec_rd_data.value = 0
        d.awready.value = 0
        d.wready.value = 0
        d.bvalid.value = 0
        d.bresp.value = 0
        for _ in range(4):
            await RisingEdge(d.clk)
        d.rst_n.value = 1

    def region(self, addr):
        if COMP_BASE <= addr < COMP_BASE + (8 << 15):
            return "comp"
        if STATUS_BASE <= addr < STATUS_BASE + (32 << 15):
            return "status"
        return "payload"

    def expect_job(self, job):
        """Apply a finished job's successful writes to the expected memory."""
        if job.decoded and not job.payload_err:
            base = PAYLOAD_BASE + job.slot * 128
            for i, b in enumerate(job.payload):
                self.expected[base + i] = b
        if not job.status_err:
            base = STATUS_BASE + job.slot * 32
            for i, b in enumerate(status_record(job)):
                self.expected[base + i] = b
        if not job.comp_err:
            base = COMP_BASE + job.slot * 8
            for i, b in enumerate(comp_entry(job)):
                self.expected[base + i] = b

    async def step(self):
        d = self.dut
        rng = self.rng
        await RisingEdge(d.clk)
        self.cycle += 1

        # Drive the result port
        if self.offered is None and self.jobs_in:
            self.offered = self.jobs_in.popleft()
        if self.offered is not None:
            j = self.offered
            d.res_valid.value = 1
            d.res_ch.value = j.ch
            d.res_seq.value = j.seq
            d.res_status.value = j.status
            d.res_iterations.value = j.iterations
            d.res_crc_ok.value = j.crc_ok
            d.res_early_stop.value = j.early_stop
            d.res_decoded.value = j.decoded
            d.res_k.value = j.k
            d.res_num_syms.value = j.num_syms
            d.res_snr.value = j.snr
            d.res_freq.value = j.freq
            d.res_timing.value = j.timing
        else:
            d.res_valid.value = 0

        # Advance the tail as software would
        if self.auto_tail and rng.random() < self.auto_tail:
            self.tail = self.head_seen
        d.comp_tail.value = self.tail & 0xFFFF
        d.quiesce.value = self.quiesce

        # Return decision bytes in order after a random latency
        if self.rd_queue and self.rd_queue[0][0] <= self.cycle:
            _, addr = self.rd_queue.popleft()
            d.dec_rd_valid.value = 1
            d.dec_rd_data.value = self.current.payload[addr]
            if not self.rd_queue:
                self.current.last_read_cycle = self.cycle
        else:
            d.dec_rd_valid.value = 0

        # Random ready stalls and the B channel
        d.awready.value = int(rng.random() >= self.stall)
        d.wready.value = int(rng.random() >= self.stall)
        if self.b_active is None and self.b_queue and self.b_queue[0][0] <= self.cycle:
            self.b_active = self.b_queue.popleft()
        if self.b_active is not None and rng.random() >= self.stall:
            d.bvalid.value = 1
            d.bresp.value = self.b_active[1]
        else:
            d.bvalid.value = 0

        await ReadOnly()
        self.sample()

    def sample(self):
        d = self.dut
        rng = self.rng
        cyc = self.cycle

        head = int(d.comp_head.value)
        if head != (self.head_seen & 0xFFFF):
            job = self.current
            assert head == (self.head_seen + 1) & 0xFFFF, f"cycle {cyc}: head jumped"
            assert job is not None and job.comp_b_cycle >= 0, (
                f"cycle {cyc}: head advanced before the completion response"
            )
            job.done_cycle = cyc
            self.head_seen += 1
            self.finished.append(job)
            self.touched_slots.add(job.slot)
            self.expect_job(job)
            self.current = None

        room = ((self.head_seen - self.tail) & 0xFFFF) < (1 << self.comp_log2)
        if self.offered is not None and int(d.idle.value) and not self.quiesce and room:
            assert int(d.res_ready.value), f"cycle {cyc}: result refused with room in the ring"

        if int(d.res_valid.value) and int(d.res_ready.value):
            job = self.offered
            self.offered = None
            assert self.current is None, "result accepted while another is in progress"
            job.head = self.head_seen
            job.slot = job.head % (1 << self.comp_log2)
            job.phase = 1 - ((job.head >> self.comp_log2) & 1)
            used = (self.head_seen - self.tail) & 0xFFFF
            assert used < (1 << self.comp_log2), f"cycle {cyc}: accepted into a full ring"
            assert not self.quiesce, f"cycle {cyc}: accepted while quiesced"
            self.current = job
        if int(d.res_ready.value):
            assert not self.quiesce, f"cycle {cyc}: ready while quiesced"
            assert int(d.idle.value), f"cycle {cyc}: ready while busy"

        if int(d.dec_rd_en.value):
            addr = int(d.dec_rd_addr.value)
            job = self.current
            assert job is not None and job.decoded, f"cycle {cyc}: decision read without payload"
            assert addr < job.k // 8, f"cycle {cyc}: decision read {addr} beyond K/8"
            expect_addr = getattr(job, "next_rd", 0)
            assert addr == expect_addr, f"cycle {cyc}: read byte {addr}, expected {expect_addr}"
            job.next_rd = addr + 1
            self.rd_queue.append((cyc + 1 + rng.randrange(4), addr))

        if int(d.bank_released.value):
            job = self.current
            assert job is not None and job.decoded, f"cycle {cyc}: bank released without payload"
            assert job.released_cycle < 0, f"cycle {cyc}: bank released twice"
            assert getattr(job, "next_rd", 0) == job.k // 8 and not self.rd_queue, (
                f"cycle {cyc}: bank released before every byte was read"
            )
            job.released_cycle = cyc
            self.released += 1

        if int(d.awvalid.value) and int(d.awready.value):
            addr = int(d.awaddr.value)
            length = int(d.awlen.value) + 1
            assert (addr & 0xFFF) + 8 * length <= 4096, f"cycle {cyc}: burst crosses 4 KB"
            assert addr % 8 == 0, f"cycle {cyc}: unaligned burst"
            kind = self.region(addr)
            job = self.current
            if kind == "comp":
                assert len(job.data_b_cycles) == (2 if job.decoded else 1), (
                    f"cycle {cyc}: completion entry before both data responses"
                )
                job.comp_aw_cycle = cyc
            self.aw_queue.append({"addr": addr, "len": length, "kind": kind, "beats": []})

        if int(d.wvalid.value) and int(d.wready.value):
            self.w_beats.append(
                (int(d.wdata.value), int(d.wstrb.value), int(d.wlast.value))
            )
        self.match_bursts()

        if int(d.bvalid.value) and int(d.bready.value):
            kind, job = self.b_active[2], self.b_active[3]
            if kind == "comp":
                job.comp_b_cycle = cyc
            else:
                job.data_b_cycles.append(cyc)
            self.b_active = None

        for name in self.events:
            if int(getattr(d, "evt_" + name).value):
                self.events[name] += 1


    def match_bursts(self):
        """Pair AW with its W beats and commit the burst once complete."""
        while self.aw_queue and self.w_beats:
            burst = self.aw_queue[0]
            beat = self.w_beats.popleft()
            burst["beats"].append(beat)
            index = len(burst["beats"]) - 1
            last_expected = index == burst["len"] - 1
            assert bool(beat[2]) == last_expected, (
                f"cycle {self.cycle}: WLAST {beat[2]} on beat {index} of {burst['len']}"
            )
            if last_expected:
                self.aw_queue.popleft()
                self.commit_burst(burst)

    def commit_burst(self, burst):
        job = self.current
        err = self.rng.random() < self.err_rate or burst["kind"] in self.err_kinds
        if burst["kind"] == "comp":
            job.comp_err = err
        elif err:
            job.data_err = True
            if burst["kind"] == "payload":
                job.payload_err = True
            else:
                job.status_err = True
        if not err:
            for i, (data, strb, _) in enumerate(burst["beats"]):
                for lane in range(8):
                    if strb >> lane & 1:
                        self.mem[burst["addr"] + 8 * i + lane] = (data >> (8 * lane)) & 0xFF
        delay = self.cycle + 1 + self.rng.randrange(6)
        self.b_queue.append((delay, RESP_SLVERR if err else RESP_OKAY, burst["kind"], job))

    async def run_until(self, count, limit):
        """Step until count jobs finished; fail on the cycle watchdog."""
        start = self.cycle
        while len(self.finished) < count:
            assert self.cycle - start < limit, (
                f"watchdog: {len(self.finished)} of {count} jobs after {limit} cycles"
            )
            await self.step()

    def check_memory(self):
        checked = 0
        for slot in sorted(self.touched_slots):
            regions = [
                (PAYLOAD_BASE + slot * 128, 128),
                (STATUS_BASE + slot * 32, 32),
                (COMP_BASE + slot * 8, 8),
            ]
            for base, size in regions:
                for addr in range(base, base + size):
                    got = self.mem.get(addr, FILL)
                    want = self.expected.get(addr, FILL)
                    assert got == want, (
                        f"slot {slot} byte {addr - base} at {addr:#x}: {got:#04x}, expected {want:#04x}"
                    )
                    checked += 1
        return checked

    def check_jobs(self):
        for job in self.finished:
            if job.decoded:
                assert job.released_cycle >= 0, f"job seq {job.seq}: bank never released"
                assert job.released_cycle > job.last_read_cycle, (
                    f"job seq {job.seq}: bank released before the last byte returned"
                )
            else:
                assert job.released_cycle < 0, f"job seq {job.seq}: bank released without payload"
            assert job.comp_aw_cycle > max(job.data_b_cycles), (
                f"job seq {job.seq}: completion entry before the data responses"
            )
            assert job.done_cycle > job.comp_b_cycle, f"job seq {job.seq}: head before response"
        n = len(self.finished)
        assert self.events["job_done"] == n, f"{self.events['job_done']} job_done pulses for {n} jobs"
        want_err = sum(1 for j in self.finished if j.data_err or j.comp_err)
        assert self.events["out_err"] == want_err, f"out_err {self.events['out_err']}, expected {want_err}"
        want_es = sum(j.early_stop for j in self.finished)
        assert self.events["early_stop"] == want_es, "early_stop count"
        want_crc = sum(1 for j in self.finished if j.status == STATUS_CODES["CRC_FAIL"])
        assert self.events["crc_fail"] == want_crc, "crc_fail count"
        assert self.released == sum(j.decoded for j in self.finished), "bank release count"


async def start(dut, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut, **kwargs)
    await bench.reset()
    return bench


@cocotb.test()
async def out_mixed_jobs(dut):
    """Random jobs with and without payload, random stalls, ring kept drained."""
    bench = await start(dut, seed=11, comp_log2=3, stall=0.3)
    bench.auto_tail = 0.05
    rng = random.Random(5)
    jobs = [random_job(rng, seq) for seq in range(40)]
    bench.jobs_in.extend(jobs)
    await bench.run_until(len(jobs), 40000)
    bench.check_jobs()
    checked = bench.check_memory()
    dut._log.info("out_mixed_jobs: %d jobs, %d bytes compared", len(jobs), checked)


@cocotb.test()
async def out_partial_beats(dut):
    """Every payload length from 8 to 128 bytes, no stalls."""
    bench = await start(dut, seed=12, comp_log2=4, stall=0.0)
    bench.auto_tail = 0.2
    rng = random.Random(6)
    jobs = []
    for seq, k in enumerate(range(64, 1025, 64 + 8)):
        job = random_job(rng, seq, decoded=True)
        job.k = k
        job.payload = bytes(rng.randrange(256) for _ in range(k // 8))
        jobs.append(job)
    bench.jobs_in.extend(jobs)
    await bench.run_until(len(jobs), 20000)
    bench.check_jobs()
    checked = bench.check_memory()
    dut._log.info("out_partial_beats: %d jobs, %d bytes compared", len(jobs), checked)


@cocotb.test()
async def out_slverr(dut):
    """SLVERR on random bursts: flags, counts and progress."""
    bench = await start(dut, seed=13, comp_log2=3, stall=0.2, err_rate=0.25)
    bench.auto_tail = 0.05
    rng = random.Random(7)
    jobs = [random_job(rng, seq) for seq in range(40)]
    bench.jobs_in.extend(jobs)
    await bench.run_until(len(jobs), 40000)
    bench.check_jobs()
    errors = sum(1 for j in bench.finished if j.data_err or j.comp_err)
    comp_errors = sum(1 for j in bench.finished if j.comp_err)
    assert errors >= 5 and comp_errors >= 2, "too few injected errors to mean anything"
    checked = bench.check_memory()
    dut._log.info("out_slverr: %d jobs with errors (%d on the entry), %d bytes compared",
                  errors, comp_errors, checked)


@cocotb.test()
async def out_status_errors(dut):
    """SLVERR on every status record, with and without payload: WRITE_ERROR in each entry."""
    bench = await start(dut, seed=17, comp_log2=3, stall=0.2)
    bench.auto_tail = 0.05
    bench.err_kinds = {"status"}
    rng = random.Random(9)
    jobs = [random_job(rng, seq) for seq in range(16)]
    bench.jobs_in.extend(jobs)
    await bench.run_until(len(jobs), 20000)
    bench.check_jobs()
    checked = bench.check_memory()
    dut._log.info("out_status_errors: %d jobs, %d bytes compared", len(jobs), checked)


@cocotb.test()
async def out_full_ring(dut):
    """A four-entry ring fills, fol_out waits, then resumes when the tail moves."""
    bench = await start(dut, seed=14, comp_log2=2, stall=0.2)
    rng = random.Random(8)
    jobs = [random_job(rng, seq) for seq in range(7)]
    bench.jobs_in.extend(jobs)
    await bench.run_until(4, 10000)
    dut._log.info("out_full_ring: ring full at head %d", bench.head_seen)
    for _ in range(300):
        await bench.step()
        assert bench.current is None, "fol_out took a result into a full ring"
        assert int(dut.awvalid.value) == 0, "write issued while the ring is full"
    assert len(bench.finished) == 4 and bench.head_seen == 4
    bench.tail = 3
    await bench.run_until(7, 10000)
    for _ in range(100):
        await bench.step()
    assert bench.head_seen == 7, "head went past the ring size"
    bench.tail = 7
    bench.jobs_in.append(random_job(rng, 7))
    await bench.run_until(8, 10000)
    phases = [j.phase for j in bench.finished]
    assert phases == [1, 1, 1, 1, 0, 0, 0, 0], f"phase bits {phases}"
    bench.check_jobs()
    checked = bench.check_memory()
    dut._log.info("out_full_ring: resumed, phases %s, %d bytes compared", phases, checked)


@cocotb.test()
async def out_quiesce_and_reset(dut):
    """Quiesce holds off new results; a reset mid-job restarts cleanly."""
    bench = await start(dut, seed=15, comp_log2=3, stall=0.2)
    bench.auto_tail = 0.1
    rng = random.Random(9)
    bench.quiesce = 1
    bench.jobs_in.append(random_job(rng, 0, decoded=True))
    for _ in range(200):
        await bench.step()
        assert int(dut.idle.value) == 1, "not idle while quiesced"
    assert bench.current is None and not bench.finished, "result taken while quiesced"
    bench.quiesce = 0
    await bench.run_until(1, 5000)

    # Reset in the middle of a payload burst
    bench.jobs_in.append(random_job(rng, 1, decoded=True))
    while not int(dut.wvalid.value):
        await bench.step()
        assert bench.cycle < 20000, "watchdog: no payload beat"
    await bench.reset()
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.comp_head.value) == 0 and int(dut.idle.value) == 1, "state after reset"
    assert int(dut.awvalid.value) == 0 and int(dut.wvalid.value) == 0, "AXI valid after reset"

    # Start again from an empty ring with a fresh memory
    fresh = Bench(dut, seed=16, comp_log2=3, stall=0.2)
    fresh.auto_tail = 0.1
    fresh.cycle = bench.cycle
    jobs = [random_job(rng, seq) for seq in range(2, 8)]
    fresh.jobs_in.extend(jobs)
    await fresh.run_until(len(jobs), 20000)
    fresh.check_jobs()
    checked = fresh.check_memory()
    dut._log.info("out_quiesce_and_reset: %d jobs after reset, %d bytes compared", len(jobs), checked)


@cocotb.test()
async def out_head_wrap(dut):
    """COMP_HEAD and COMP_TAIL wrap at 2^16 without a false full ring."""
    bench = await start(dut, seed=17, comp_log2=2, stall=0.1)
    # Preset the head near the wrap, as after 65,534 completions
    dut.u_dut.head_r.value = 0xFFFE
    bench.head_seen = bench.tail = 0xFFFE
    await RisingEdge(dut.clk)
    rng = random.Random(10)
    jobs = [random_job(rng, seq) for seq in range(10)]
    bench.jobs_in.extend(jobs)
    bench.auto_tail = 0.05
    await bench.run_until(len(jobs), 20000)
    assert int(dut.comp_head.value) == (0xFFFE + len(jobs)) & 0xFFFF, "head after the wrap"
    bench.check_jobs()
    checked = bench.check_memory()
    dut._log.info("out_head_wrap: %d jobs across the wrap, %d bytes compared", len(jobs), checked)


def test_out():
    here = Path(__file__).parent
    runner.run(
        toplevel="fol_out_tb",
        sources=[
            runner.ROOT / "rtl" / "fol_pkg.sv",
            runner.ROOT / "rtl" / "fol_regs_pkg.sv",
            runner.ROOT / "rtl" / "fol_out_pkg.sv",
            runner.ROOT / "rtl" / "fol_out.sv",
            here / "fol_out_tb.sv",
        ],
        test_module="test_out",
        test_dir=here,
        build_name="out",
    )
