"""fol_jobq unit tests."""

import random
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import runner
from model import records

RING_BASE = 0x12_3450_0000
PAGE = 4096
UNIT = 32
BEAT = 8
BANK_SYMS = 2352

OK, CRC_FAIL, SPILL_ERROR, ABORTED, FETCH_ERROR = 0, 1, 2, 3, 4
STATUS_NAME = {OK: "OK", CRC_FAIL: "CRC_FAIL", SPILL_ERROR: "SPILL_ERROR", ABORTED: "ABORTED",
               FETCH_ERROR: "FETCH_ERROR"}


# ---------------------------------------------------------------------------
# Jobs and the expected behaviour, from the interface specification
# ---------------------------------------------------------------------------


@dataclass
class Job:
    """One burst in a ring and what the engine stand-in reports for it."""

    ch: int
    hdr_off: int
    num_syms: int
    tag: int
    script: list
    iter_limit: int = 4
    err: bool = False
    spill_aborted: bool = False
    slverr_beat: int | None = None
    entry_seq: int | None = None
    start_cycle: int = 0
    header: dict = field(default_factory=dict)
    llrs: list = field(default_factory=list)
    accept_cycle: int | None = None
    offer_cycle: int | None = None
    result: dict | None = None

    @property
    def size(self):
        return records.ring_bytes(self.num_syms) // UNIT

    @property
    def seq(self):
        return self.header["seq"] if self.entry_seq is None else self.entry_seq


def make_job(rng, ch, hdr_off, num_syms, tag, script, **kwargs):
    job = Job(ch=ch, hdr_off=hdr_off, num_syms=num_syms, tag=tag, script=script, **kwargs)
    k = 8 * rng.randrange(8, 129)
    job.header = {
        "flags": int(job.err),
        "ch": ch,
        "seq": rng.randrange(1 << 16),
        "num_syms": num_syms,
        "k": k,
        "d": rng.randrange(8, 256),
        "p": rng.randrange(0, 17),
        "lead_len": 16,
        "iter_state": (rng.randrange(4) << 4) | job.iter_limit,
        "gen0": 0o23,
        "gen1": 0o35,
        "f1": tag,
        "f2": rng.randrange(2 * k + 40),
        "pilot_pat": rng.randrange(1 << 16),
        "snr": rng.randrange(1 << 16),
        "isi_w": rng.randrange(256),
        "llr_scale": rng.randrange(256),
        "freq": rng.randrange(1 << 16),
        "timing": rng.randrange(1 << 16),
    }
    job.llrs = [rng.randrange(-32, 32) for _ in range(num_syms)]
    return job


def expected_bursts(ring_size, job):
    """Read bursts of a job's fetch: split at 16 beats, 4 KB and the ring's end."""
    ring_addr = RING_BASE + job.ch * ring_size * PAGE
    ring_bytes = ring_size * PAGE
    offset = job.hdr_off * UNIT
    left = job.size * UNIT // BEAT
    bursts = []
    while left:
        addr = ring_addr + offset
        beats = min(16, left, (PAGE - addr % PAGE) // BEAT, (ring_bytes - offset) // BEAT)
        bursts.append((addr, beats))
        left -= beats
        offset = (offset + beats * BEAT) % ring_bytes
    return bursts


def decode_outcome(job):
    """Iterations, CRC flag and early-stop flag of a decoded job."""
    limit = max(1, job.iter_limit)
    for i in range(limit):
        crc_ok, same = job.script[i]
        if i >= 1 and crc_ok and same:
            return i + 1, crc_ok, 1
        if i + 1 == limit:
            return i + 1, crc_ok, 0
    raise AssertionError("unreachable")


# Header bits that the decoder uses. Every bit above them is ignored.
USED_BITS = {"k": 0x7FF, "num_syms": 0xFFF, "f1": 0xFFF, "f2": 0xFFF}


def used(hdr, name):
    return hdr[name] & USED_BITS.get(name, 0xFFFF)


def header_fits(hdr):
    """The header rule of the jobs section: sizes the decoder can hold."""
    k = used(hdr, "k")
    n = 2 * (k + 20)
    return (64 <= k <= 1024 and k % 8 == 0 and used(hdr, "num_syms") <= BANK_SYMS
            and used(hdr, "f1") < n and used(hdr, "f2") < n)


def expected_result(job, aborts):
    """Result fields of a job given the abort cycles seen at the ports."""
    aborted = job.spill_aborted or any(
        ch == job.ch and job.accept_cycle <= cycle < job.offer_cycle for cycle, ch in aborts
    )
    zero = {"seq": job.seq, "iterations": 0, "crc_ok": 0, "early_stop": 0, "decoded": 0, "k": 0,
            "num_syms": 0, "snr": 0, "freq": 0, "timing": 0}
    if aborted:
        return dict(zero, ch=job.ch, status=ABORTED)
    if job.err:
        return dict(zero, ch=job.ch, status=SPILL_ERROR)
    if job.slverr_beat is not None or not header_fits(job.header):
        return dict(zero, ch=job.ch, status=FETCH_ERROR)
    iterations, crc_ok, early = decode_outcome(job)
    hdr = job.header
    return {
        "ch": job.ch, "status": OK if crc_ok else CRC_FAIL, "seq": job.seq,
        "iterations": iterations, "crc_ok": crc_ok, "early_stop": early, "decoded": 1,
        "k": used(hdr, "k"), "num_syms": used(hdr, "num_syms"), "snr": hdr["snr"], "freq": hdr["freq"],
        "timing": hdr["timing"],
    }


# ---------------------------------------------------------------------------
# Cycle-stepped environment
# ---------------------------------------------------------------------------


def drive_idle(dut, ring_size):
    for name in ("i_job_valid", "i_job_ch", "i_job_seq", "i_job_hdr_off", "i_job_size", "i_job_err",
                 "i_job_aborted", "i_abort_valid", "i_abort_ch", "i_free_ready", "i_ar_ready",
                 "i_r_valid", "i_r_data", "i_r_resp", "i_r_last", "i_half_done", "i_outer_done",
                 "i_crc_ok", "i_dec_same", "i_llr_rd_en", "i_llr_rd_addr", "i_res_ready",
                 "i_bank_released", "i_quiesce"):
        getattr(dut, name).value = 0
    dut.i_ring_base.value = RING_BASE
    dut.i_ring_size.value = ring_size


class Env:
    """Drives every port of fol_jobq once per cycle and records what it sees.

    Each cycle the environment samples the outputs before the clock edge,
    decides which handshakes took place, and then drives the inputs of the
    next cycle.
    """

    def __init__(self, dut, rng, ring_size, jobs, max_cycles, ar_ready_p=0.7, r_valid_p=0.8,
                 free_ready_p=0.4, res_ready_p=0.5, half_cycles=(4, 20), release_delay=(5, 40), outer_lead=None):
        self.dut = dut
        self.rng = rng
        self.ring_size = ring_size
        self.jobs = jobs
        self.by_tag = {job.tag: job for job in jobs}
        self.max_cycles = max_cycles
        self.ar_ready_p = ar_ready_p
        self.r_valid_p = r_valid_p
        self.free_ready_p = free_ready_p
        self.res_ready_p = res_ready_p
        self.half_cycles = half_cycles
        self.release_delay = release_delay
        self.outer_lead = outer_lead
        self.cycle = 0
        self.mem = bytearray(ring_size * PAGE * 128)
        self.slverr = set()
        for job in jobs:
            self.place(job)

        # Port activity
        self.accepted = []
        self.returns = []
        self.results = []
        self.aborts = []
        self.ars = []
        self.ar_rise = []
        self.pending_aborts = []
        self.triggers = []
        self.quiesce_windows = []
        self.quiesced = False

        # Drive state
        self.send_queue = list(jobs)
        self.offer = None
        self.ar_inflight = []
        self.beat = 0
        self.r_drive = None
        self.res_prev_valid = False
        self.res_prev_fire = False
        self.ar_prev_valid = False

        # Engine stand-in
        self.eng_job = None
        self.eng_outer = False
        self.eng_iter = 0
        self.eng_reads = []
        self.eng_read_prev = None
        self.eng_count = 0
        self.eng_phase = "idle"
        self.eng_lead = None
        self.outer_early = 0
        self.bank_llr_checked = 0

        # Result writer stand-in
        self.bank_held = False
        self.release_at = None

    # Memory image ------------------------------------------------------------

    def ring_addr(self, ch):
        return RING_BASE + ch * self.ring_size * PAGE

    def place(self, job):
        """Write the header and symbols of a job into its ring."""
        data = records.pack_header(**job.header) + records.llr_bytes(job.llrs)
        data += bytes(job.size * UNIT - len(data))
        ring_bytes = self.ring_size * PAGE
        base = job.ch * ring_bytes
        for i, byte in enumerate(data):
            self.mem[base + (job.hdr_off * UNIT + i) % ring_bytes] = byte
        if job.slverr_beat is not None:
            offset = (job.hdr_off * UNIT + job.slverr_beat * BEAT) % ring_bytes
            self.slverr.add(self.ring_addr(job.ch) + offset)

    def read_beat(self, addr):
        index = addr - RING_BASE
        return int.from_bytes(self.mem[index:index + BEAT], "little")

    # Main loop ---------------------------------------------------------------

    def drive_idle(self):
        drive_idle(self.dut, self.ring_size)

    def done(self):
        return len(self.results) == len(self.jobs) and not self.send_queue and self.offer is None

    async def run(self):
        dut = self.dut
        self.drive_idle()
        self.inputs = {"job_valid": 0, "abort": None, "free_ready": 0, "ar_ready": 0, "r": None,
                       "res_ready": 0, "llr_rd": None}
        while not self.done():
            await ReadOnly()
            self.sample()
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            assert self.cycle < self.max_cycles, f"watchdog: {len(self.results)} of {len(self.jobs)} results after {self.cycle} cycles"
            self.drive()
        # Let the returns drain
        for _ in range(50):
            await ReadOnly()
            self.sample()
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            self.drive()

    def sample(self):
        dut = self.dut
        cyc = self.cycle
        inp = self.inputs

        # Idle once quiesced and drained
        if (self.quiesced and not self.ar_inflight and not int(dut.o_ar_valid.value)
                and cyc > self.quiesced_at + 2):
            assert int(dut.o_idle.value) == 1, f"cycle {cyc}: not idle while quiesced and drained"

        # Job entries
        if inp["job_valid"] and int(dut.o_job_ready.value):
            job = self.offer
            job.accept_cycle = cyc
            self.accepted.append(job)
            self.offer = None
        if inp["abort"] is not None:
            self.aborts.append((cyc, inp["abort"]))

        # Ring-space returns
        if int(dut.o_free_valid.value) and inp["free_ready"]:
            self.returns.append((int(dut.o_free_ch.value), int(dut.o_free_size.value)))

        # Read addresses
        ar_valid = int(dut.o_ar_valid.value)
        if ar_valid and not self.ar_prev_valid:
            self.ar_rise.append(cyc)
            assert not self.quiesced or cyc <= self.quiesced_at + 1, f"cycle {cyc}: new read address while quiesced"
        if ar_valid and inp["ar_ready"]:
            addr = int(dut.o_ar_addr.value)
            beats = int(dut.o_ar_len.value) + 1
            assert beats <= 16, f"cycle {cyc}: burst of {beats} beats"
            assert addr % PAGE + beats * BEAT <= PAGE, f"cycle {cyc}: burst at {addr:#x} of {beats} beats crosses 4 KB"
            assert addr % BEAT == 0
            self.ars.append((addr, beats))
            self.ar_inflight.append([addr, beats, 0])
            assert len(self.ar_inflight) <= 4, f"cycle {cyc}: {len(self.ar_inflight)} reads outstanding"
        self.ar_prev_valid = ar_valid and not inp["ar_ready"]

        # Read data
        if inp["r"] is not None:
            assert int(dut.o_r_ready.value) == 1, "read data refused"
            head = self.ar_inflight[0]
            head[2] += 1
            if head[2] == head[1]:
                self.ar_inflight.pop(0)

        # Results, and the cycle each one was first offered
        res_valid = int(dut.o_res_valid.value)
        if res_valid and (not self.res_prev_valid or self.res_prev_fire):
            self.offered_cycle = cyc
            if int(dut.o_res_decoded.value):
                assert not self.bank_held, f"cycle {cyc}: decoded result while the bank is held"
                self.bank_held = True
        if res_valid and inp["res_ready"]:
            fields = {name: int(getattr(dut, f"o_res_{name}").value) for name in (
                "ch", "seq", "status", "iterations", "crc_ok", "early_stop", "decoded", "k",
                "num_syms", "snr", "freq", "timing")}
            index = len(self.results)
            assert index < len(self.accepted), f"cycle {cyc}: result with no job outstanding"
            job = self.accepted[index]
            job.offer_cycle = self.offered_cycle
            job.result = fields
            self.results.append(fields)
            if fields["decoded"]:
                self.release_at = cyc + self.rng.randint(*self.release_delay)
            dut._log.info("cycle %d: result %d, channel %d, %s, %d iterations", cyc, index,
                          fields["ch"], STATUS_NAME.get(fields["status"], "?"), fields["iterations"])
        self.res_prev_valid = res_valid
        self.res_prev_fire = res_valid and inp["res_ready"]

        # Working bank reads, one cycle latency
        if self.eng_read_prev is not None:
            index = self.eng_read_prev
            want = self.eng_job.llrs[index] & 0x3F
            got = int(dut.o_llr_rd_data.value)
            assert got == want, f"cycle {cyc}: bank symbol {index} is {got}, expected {want}"
            self.bank_llr_checked += 1
        self.eng_read_prev = inp["llr_rd"]

        # Half starts
        if int(dut.o_half_start.value):
            assert self.eng_phase == "idle", f"cycle {cyc}: half start while the engine is busy"
            self.start_half(int(dut.o_half_outer.value), int(dut.o_iter.value))

        for trigger in list(self.triggers):
            if trigger(self):
                self.triggers.remove(trigger)

    def start_half(self, outer, iteration):
        dut = self.dut
        tag = int(dut.o_dec_f1.value)
        job = self.by_tag[tag]
        hdr = job.header
        if not outer and iteration == 0:
            assert not (self.quiesced and self.cycle > self.quiesced_at + 2), (
                f"job {tag} started while quiesced")
            checks = {
                "k": used(hdr, "k"), "num_syms": used(hdr, "num_syms"), "d": hdr["d"], "p": hdr["p"],
                "pilot_pat": hdr["pilot_pat"], "start_state": (hdr["iter_state"] >> 4) & 3,
                "gen0": hdr["gen0"], "gen1": hdr["gen1"], "f2": used(hdr, "f2"),
                "iter_limit": hdr["iter_state"] & 15, "isi_w": hdr["isi_w"],
            }
            for name, want in checks.items():
                got = int(getattr(dut, f"o_dec_{name}").value)
                assert got == want, f"job {tag}: decoder field {name} is {got}, expected {want}"
            self.eng_reads = list(range(min(job.num_syms, BANK_SYMS)))
            self.rng.shuffle(self.eng_reads)
            self.eng_iter = 0
        else:
            assert job is self.eng_job, f"job {tag} started a half in the middle of job {self.eng_job.tag}"
            expected_iter = self.eng_iter + (1 if not outer else 0)
            assert iteration == expected_iter, f"job {tag}: half of iteration {iteration}, expected {expected_iter}"
            self.eng_iter = iteration
            self.eng_reads = []
        if outer:
            assert not self.bank_held, f"job {tag}: outer half started while the decision bank is held"
        self.eng_job = job
        self.eng_outer = outer
        self.eng_count = self.rng.randint(*self.half_cycles)
        self.eng_lead = None
        if outer and self.outer_lead is not None:
            self.eng_lead = self.rng.randint(*self.outer_lead)
            self.eng_count = max(self.eng_count, self.eng_lead + 1)
        self.eng_phase = "half"

    def drive(self):
        dut = self.dut
        rng = self.rng
        cyc = self.cycle
        inp = {"job_valid": 0, "abort": None, "free_ready": 0, "ar_ready": 0, "r": None,
               "res_ready": 0, "llr_rd": None}

        # Spill side: offer the next entry, hold it until taken
        if self.offer is None and self.send_queue and self.send_queue[0].start_cycle <= cyc:
            self.offer = self.send_queue.pop(0)
        if self.offer is not None:
            job = self.offer
            inp["job_valid"] = 1
            dut.i_job_ch.value = job.ch
            dut.i_job_seq.value = job.seq
            dut.i_job_hdr_off.value = job.hdr_off
            dut.i_job_size.value = job.size
            dut.i_job_err.value = int(job.err)
            dut.i_job_aborted.value = int(job.spill_aborted)
        dut.i_job_valid.value = inp["job_valid"]
        inp["free_ready"] = int(rng.random() < self.free_ready_p)
        dut.i_free_ready.value = inp["free_ready"]

        # Aborts
        due = [entry for entry in self.pending_aborts if entry[0] <= cyc]
        if due:
            entry = due[0]
            self.pending_aborts.remove(entry)
            inp["abort"] = entry[1]
        dut.i_abort_valid.value = int(inp["abort"] is not None)
        dut.i_abort_ch.value = inp["abort"] or 0

        # Quiesce windows
        quiesce = any(lo <= cyc < hi for lo, hi in self.quiesce_windows)
        if quiesce and not self.quiesced:
            self.quiesced_at = cyc
        self.quiesced = quiesce
        dut.i_quiesce.value = int(quiesce)

        # Read responder
        inp["ar_ready"] = int(rng.random() < self.ar_ready_p)
        dut.i_ar_ready.value = inp["ar_ready"]
        if self.ar_inflight and rng.random() < self.r_valid_p:
            addr, beats, sent = self.ar_inflight[0]
            beat_addr = addr + sent * BEAT
            inp["r"] = beat_addr
            dut.i_r_data.value = self.read_beat(beat_addr)
            dut.i_r_resp.value = 2 if beat_addr in self.slverr else 0
            dut.i_r_last.value = int(sent + 1 == beats)
        dut.i_r_valid.value = int(inp["r"] is not None)

        # Engine stand-in
        dut.i_half_done.value = 0
        dut.i_outer_done.value = 0
        if self.eng_phase == "half":
            if self.eng_reads and rng.random() < 0.9:
                inp["llr_rd"] = self.eng_reads.pop()
            elif not self.eng_reads:
                self.eng_count -= 1

                # Report the outer results ahead of the end of the half
                if self.eng_lead is not None and self.eng_count == self.eng_lead:
                    crc_ok, same = self.eng_job.script[self.eng_iter]
                    dut.i_outer_done.value = 1
                    dut.i_crc_ok.value = crc_ok
                    dut.i_dec_same.value = same
                    self.outer_early += 1
                if self.eng_count <= 0:
                    dut.i_half_done.value = 1
                    if self.eng_outer and self.eng_lead is not None:
                        self.eng_phase = "idle"
                    elif self.eng_outer:
                        self.eng_phase = "outer_wait"
                        self.eng_count = rng.randint(1, 5)
                    else:
                        self.eng_phase = "idle"
        elif self.eng_phase == "outer_wait":
            self.eng_count -= 1
            if self.eng_count <= 0:
                crc_ok, same = self.eng_job.script[self.eng_iter]
                dut.i_outer_done.value = 1
                dut.i_crc_ok.value = crc_ok
                dut.i_dec_same.value = same
                self.eng_phase = "idle"
        dut.i_llr_rd_en.value = int(inp["llr_rd"] is not None)
        dut.i_llr_rd_addr.value = inp["llr_rd"] or 0

        # Result writer stand-in
        inp["res_ready"] = int(rng.random() < self.res_ready_p)
        dut.i_res_ready.value = inp["res_ready"]
        release = self.release_at is not None and cyc >= self.release_at
        dut.i_bank_released.value = int(release)
        if release:
            self.release_at = None
            self.bank_held = False
        self.inputs = inp

    # Checks ------------------------------------------------------------------

    def check(self):
        dut = self.dut
        assert len(self.accepted) == len(self.jobs), "not every job was accepted"
        assert [job.tag for job in self.accepted] == [job.tag for job in self.jobs]

        # One result per job, in arrival order, with the expected fields
        counts = {}
        for job in self.accepted:
            want = expected_result(job, self.aborts)
            got = job.result
            assert got is not None, f"job {job.tag} has no result"
            for name, value in want.items():
                assert got[name] == value, (
                    f"job {job.tag} (channel {job.ch}): result {name} is {got[name]}, "
                    f"expected {value}; result {got}"
                )
            counts[want["status"]] = counts.get(want["status"], 0) + 1

        # Ring returns: each job once, in arrival order
        want_returns = [(job.ch, job.size) for job in self.accepted]
        assert self.returns == want_returns, f"ring returns {self.returns}, expected {want_returns}"
        summary = ", ".join(f"{STATUS_NAME[s]} {n}" for s, n in sorted(counts.items()))
        dut._log.info("%d jobs checked in %d cycles: %s; %d bank symbols checked",
                      len(self.jobs), self.cycle, summary, self.bank_llr_checked)
        return counts

    def check_bursts(self, fetched):
        want = []
        for job in fetched:
            want.extend(expected_bursts(self.ring_size, job))
        assert self.ars == want, f"read bursts {[(hex(a), n) for a, n in self.ars]}, expected {[(hex(a), n) for a, n in want]}"
        self.dut._log.info("%d read bursts match the split rule", len(self.ars))


async def reset(dut, ring_size):
    dut.i_rst_n.value = 0
    drive_idle(dut, ring_size)
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start(start_high=False))
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)


def ring_jobs(rng, ring_size, plan, first_tag=1):
    """Jobs placed back to back in each channel's ring.

    plan is a list of (channel, num_syms, options) and positions follow the
    previous job of the channel, starting at a chosen unit per channel.
    """
    ring_units = ring_size * PAGE // UNIT
    position = {}
    jobs = []
    for tag, (ch, num_syms, options) in enumerate(plan, start=first_tag):
        options = dict(options)
        start = options.pop("at", None)
        if start is not None:
            position[ch] = start
        hdr_off = position.get(ch, 0)
        script = options.pop("script", [(0, 0)] * 16)
        job = make_job(rng, ch, hdr_off, num_syms, tag, script, **options)
        position[ch] = (hdr_off + job.size) % ring_units
        jobs.append(job)
    return jobs


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------


@cocotb.test()
async def fetch_split_and_iterations(dut):
    """Bank contents, the read split rule, iteration control and result order."""
    ring_size = 2
    await reset(dut, ring_size)
    rng = random.Random(101)
    early_at_1 = [(0, 0), (1, 1)] + [(0, 0)] * 14
    late_early = [(1, 1), (1, 0), (0, 1), (1, 1)] + [(0, 0)] * 12
    crc_at_limit = [(0, 0), (0, 1), (1, 0)] + [(0, 0)] * 13
    plan = [
        (0, 400, {"at": 121, "script": early_at_1}),           # crosses 4 KB mid-ring
        (1, 2352, {"at": 201, "script": late_early, "iter_limit": 6}),  # wraps at the ring's end
        (2, 64, {"at": 255, "iter_limit": 0}),                 # header in the last unit
        (0, 1000, {"script": crc_at_limit, "iter_limit": 3}),
        (1, 17, {"iter_limit": 1, "script": [(1, 1)] * 16}),
        (3, 2300, {"at": 3, "iter_limit": 2, "script": [(1, 1)] * 16}),
        (2, 333, {"iter_limit": 15}),
    ]
    jobs = ring_jobs(rng, ring_size, plan)
    env = Env(dut, rng, ring_size, jobs, max_cycles=60_000)
    await env.run()
    env.check()
    env.check_bursts(jobs)
    page_splits = sum(1 for addr, beats in env.ars if (addr + beats * BEAT) % PAGE == 0 and beats < 16)
    assert page_splits >= 3, f"only {page_splits} bursts were cut at a 4 KB boundary"
    assert env.bank_llr_checked == sum(min(j.num_syms, BANK_SYMS) for j in jobs)


@cocotb.test()
async def errors_and_flags(dut):
    """Spill errors, aborted entries and read errors complete without decoding.

    Every result carries the sequence number of its entry, and a decoded job
    whose header disagrees still reports the entry's number.
    """
    ring_size = 1
    await reset(dut, ring_size)
    rng = random.Random(202)
    plan = [
        (0, 100, {"at": 0}),
        (1, 100, {"at": 10, "err": True}),
        (2, 500, {"at": 100, "slverr_beat": 40}),        # symbol beat, mid-fetch
        (0, 60, {"spill_aborted": True}),
        (3, 200, {"at": 0, "slverr_beat": 0}),           # header beat
        (1, 300, {}),                                    # last beat fails, set below
        (4, 400, {"at": 64}),
        (2, 50, {"err": True, "spill_aborted": True}),
        (5, 80, {"at": 7, "script": [(1, 1)] * 16}),
    ]
    jobs = ring_jobs(rng, ring_size, plan)
    jobs[5].slverr_beat = jobs[5].size * 4 - 1
    jobs[6].header["k"] = 1032  # a header the decoder cannot hold
    jobs[0].entry_seq = jobs[0].header["seq"] ^ 0xA5A5
    env = Env(dut, rng, ring_size, jobs, max_cycles=60_000)
    await env.run()
    counts = env.check()
    assert counts.get(SPILL_ERROR) == 1 and counts.get(ABORTED) == 2 and counts.get(FETCH_ERROR) == 4


@cocotb.test()
async def header_high_bits(dut):
    """Header bits above the used widths of K, spilled symbols, f1 and f2 are ignored (M6)."""
    ring_size = 1
    await reset(dut, ring_size)
    rng = random.Random(303)
    plan = [(ch, 120 + 40 * ch, {"at": 8 * ch}) for ch in range(6)]
    jobs = ring_jobs(rng, ring_size, plan)

    # Set high bits over valid low bits, and once over a K that stays out of range
    jobs[0].header["k"] |= 0xF800
    jobs[1].header["num_syms"] |= 0xF000
    jobs[2].header["f1"] |= 0xF000
    jobs[3].header["f2"] |= 0x8000
    jobs[4].header["k"] |= 0x0800
    jobs[4].header["f2"] |= 0x1000
    jobs[5].header["k"] = 0x8000 | 1032
    for job in jobs:
        dut._log.info("job %d: K %#06x, symbols %#06x, f1 %#06x, f2 %#06x, fits %s", job.tag, job.header["k"],
                      job.header["num_syms"], job.header["f1"], job.header["f2"], header_fits(job.header))

    env = Env(dut, rng, ring_size, jobs, max_cycles=60_000)
    await env.run()
    counts = env.check()
    dut._log.info("header_high_bits: results %s", {STATUS_NAME[k]: v for k, v in counts.items()})
    assert counts.get(FETCH_ERROR) == 1, f"expected one FETCH_ERROR, got {counts}"
    for job in jobs[:5]:
        assert job.result["decoded"] == 1, f"job {job.tag} with high header bits was not decoded"


@cocotb.test()
async def aborts_everywhere(dut):
    """Channel aborts of queued, fetching, waiting and decoding jobs."""
    ring_size = 2
    await reset(dut, ring_size)
    rng = random.Random(303)
    plan = [
        (0, 300, {"at": 0}),      # 1: decoding, aborted in an outer half
        (1, 200, {"at": 0}),      # 2: waits in a working bank
        (2, 900, {"at": 0}),      # 3: being fetched
        (3, 200, {"at": 0}),      # 4: queued
        (3, 200, {}),             # 5: queued
        (4, 100, {"at": 0}),      # 6: handed over in the abort cycle
        (5, 100, {"at": 0}),      # 7: decoded
        (7, 120, {"at": 0}),      # 8: waits for the decision bank
        (6, 500, {"at": 0}),      # 9: decoding, aborted in an inner half
        (5, 100, {}),             # 10: decoded
    ]
    jobs = ring_jobs(rng, ring_size, plan)
    env = Env(dut, rng, ring_size, jobs, max_cycles=150_000, half_cycles=(60, 120),
              r_valid_p=0.15, release_delay=(400, 500))
    targets = {}

    def abort_later(ch, delay):
        env.pending_aborts.append((env.cycle + delay, ch))

    def decoding(tag, outer, iteration, label):
        def trigger(env):
            job = env.eng_job
            if (job is not None and job.tag == tag and env.eng_outer == outer
                    and env.eng_iter == iteration and env.eng_phase == "half"):
                abort_later(job.ch, 5)
                targets[tag] = label
                return True
            return False
        return trigger

    def fetched(tag):
        job = env.by_tag[tag]

        def trigger(env):
            if (job.ch, job.size) in env.returns:
                abort_later(job.ch, 5)
                targets[tag] = "waiting in a working bank"
                return True
            return False
        return trigger

    def fetching(tag):
        job = env.by_tag[tag]
        first = expected_bursts(ring_size, job)[0][0]

        def trigger(env):
            if env.ars and env.ars[-1][0] == first:
                abort_later(job.ch, 2)
                targets[tag] = "being fetched"
                return True
            return False
        return trigger

    def queued(tag):
        job = env.by_tag[tag]

        def trigger(env):
            if job.accept_cycle is not None:
                abort_later(job.ch, 10)
                targets[tag] = "queued"
                return True
            return False
        return trigger

    def handed_over(tag):
        job = env.by_tag[tag]

        def trigger(env):
            if env.offer is None and env.send_queue and env.send_queue[0] is job:
                abort_later(job.ch, 1)
                targets[tag] = "handed over in the abort cycle"
                return True
            return False
        return trigger

    def bank_wait(tag):
        job = env.by_tag[tag]

        def trigger(env):
            if (env.eng_job is job and env.eng_phase == "idle" and not env.eng_outer
                    and env.bank_held):
                abort_later(job.ch, 4)
                targets[tag] = "waiting for the decision bank"
                return True
            return False
        return trigger

    env.triggers = [
        decoding(1, True, 1, "decoding, outer half"),
        fetched(2),
        fetching(3),
        queued(4),
        handed_over(6),
        bank_wait(8),
        decoding(9, False, 1, "decoding, inner half"),
    ]
    await env.run()
    counts = env.check()
    for tag, label in sorted(targets.items()):
        dut._log.info("job %d (%s): %s", tag, label, STATUS_NAME[env.by_tag[tag].result["status"]])
    for tag in (1, 2, 3, 4, 5, 6, 8, 9):
        status = env.by_tag[tag].result["status"]
        assert status == ABORTED, f"job {tag} ({targets.get(tag)}) completed as {STATUS_NAME[status]}"
    for tag in (7, 10):
        assert env.by_tag[tag].result["decoded"] == 1, f"job {tag} was not decoded"
    assert len(targets) == 7, f"only these cases were reached: {targets}"
    assert counts[ABORTED] == 8


@cocotb.test()
async def decode_ends_behind_held_result(dut):
    """A decode that finishes while the previous result waits on the port keeps its turn."""
    ring_size = 1
    await reset(dut, ring_size)
    rng = random.Random(505)

    # Finish job 1 at once, so it holds the result port but not the decision bank
    plan = [
        (0, 80, {"at": 0, "err": True}),
        (1, 120, {"at": 16, "iter_limit": 1}),
        (2, 60, {"at": 32, "iter_limit": 1}),
    ]
    jobs = ring_jobs(rng, ring_size, plan)
    env = Env(dut, rng, ring_size, jobs, max_cycles=40_000, half_cycles=(3, 6),
              release_delay=(2, 6))
    env.res_ready_p = 0.0
    release = []

    # Stall the result port until job 2 has ended its outer half, then 20 cycles more
    def hold_port(env):
        job = env.eng_job
        if not release and job is not None and job.tag == 2 and env.eng_outer and env.eng_phase == "idle":
            assert int(env.dut.o_res_valid.value), "job 1 result no longer waits on the port"
            release.append(env.cycle + 20)
            dut._log.info("job 2 decoded at cycle %d with job 1 still on the port", env.cycle)
        if release and env.cycle >= release[0]:
            env.res_ready_p = 0.5
            return True
        return False

    env.triggers = [hold_port]
    await env.run()
    counts = env.check()
    assert release, "job 2 never finished its decode during the stall"
    assert counts.get(SPILL_ERROR) == 1 and env.by_tag[2].result["decoded"] == 1


async def stalled_full_queue(dut, seed):
    """Offer 80 jobs on eight channels with the result port stalled."""
    ring_size = 4
    await reset(dut, ring_size)
    rng = random.Random(seed)
    plan = [(ch % 8, 20, {"at": 0} if ch < 8 else {}) for ch in range(80)]
    jobs = ring_jobs(rng, ring_size, plan)
    env = Env(dut, rng, ring_size, jobs, max_cycles=150_000, half_cycles=(3, 6),
              release_delay=(2, 6))
    env.res_ready_p = 0.0
    return env, jobs


@cocotb.test()
async def queue_full_and_quiesce(dut):
    """The queue takes 64 entries beyond the later stages, and quiesce holds reads."""
    env, jobs = await stalled_full_queue(dut, 404)
    plateau = []

    def watch_plateau(env):
        if env.cycle == 3000:
            plateau.append(len(env.accepted))
            assert int(env.dut.o_job_ready.value) == 0, "queue still ready with the result port stalled"
            env.res_ready_p = 0.5
            env.quiesce_windows.append((env.cycle + 200, env.cycle + 1200))
            return True
        return False

    env.triggers = [watch_plateau]
    await env.run()
    env.check()
    env.check_bursts(jobs)
    # One result waiting, two jobs in the working banks, one in the fetch stage, 64 queued
    assert plateau == [68], f"{plateau} entries accepted with the result port stalled, expected 68"
    dut._log.info("queue held %d entries with the result port stalled", plateau[0])


@cocotb.test()
async def abort_full_queue(dut):
    """One abort marks every entry of its channel in a full queue, and no other entry."""
    env, _ = await stalled_full_queue(dut, 606)
    abort_cycle = []

    # Abort channel 3 once the queue is full, then let the results go
    def abort_when_full(env):
        if env.cycle == 3000:
            assert int(env.dut.o_job_ready.value) == 0, "queue not full with the result port stalled"
            env.pending_aborts.append((env.cycle + 1, 3))
            abort_cycle.append(env.cycle + 1)
        if abort_cycle and env.cycle == abort_cycle[0] + 20:
            env.res_ready_p = 0.5
            return True
        return False

    env.triggers = [abort_when_full]
    await env.run()
    counts = env.check()
    hit = [job for job in env.accepted if job.ch == 3 and job.accept_cycle <= abort_cycle[0]]
    dut._log.info("abort of channel 3 at cycle %d hit %d entries", abort_cycle[0], len(hit))
    assert all(job.result["status"] == ABORTED for job in hit)
    assert counts[ABORTED] == len(hit), f"{counts[ABORTED]} results aborted, expected {len(hit)}"
    assert len(hit) >= 8, f"the abort hit only {len(hit)} entries of channel 3"


@cocotb.test()
async def abort_mark_survives_later_entry(dut):
    """A job aborted while it waits in the order list stays aborted when a later entry joins the list."""
    ring_size = 2
    await reset(dut, ring_size)
    rng = random.Random(606)
    plan = [
        (0, 600, {"at": 0}),                    # 1: decodes for a long time
        (1, 100, {"at": 0}),                    # 2: waits in the other bank, then aborted
        (2, 100, {"at": 0, "err": True}),       # 3: joins the order list after the abort
    ]
    jobs = ring_jobs(rng, ring_size, plan)
    jobs[2].start_cycle = 1 << 30
    env = Env(dut, rng, ring_size, jobs, max_cycles=150_000, half_cycles=(200, 300),
              release_delay=(400, 500))
    seen = {}

    # Abort job 2 once it has been fetched, and only then offer job 3
    def abort_waiting(env):
        job = env.by_tag[2]
        if (job.ch, job.size) in env.returns and env.eng_job is env.by_tag[1]:
            env.pending_aborts.append((env.cycle + 5, job.ch))
            env.by_tag[3].start_cycle = env.cycle + 40
            seen["abort"] = env.cycle + 5
            return True
        return False

    # Note whether job 1 was still decoding when job 3 was accepted
    def late_entry(env):
        job = env.by_tag[3]
        if job.accept_cycle is not None:
            seen["entry"] = job.accept_cycle
            seen["decoding"] = env.eng_job is env.by_tag[1]
            return True
        return False

    env.triggers = [abort_waiting, late_entry]
    await env.run()
    env.check()
    dut._log.info("job 2 aborted at cycle %s, job 3 accepted at cycle %s", seen.get("abort"), seen.get("entry"))
    assert seen.get("decoding"), f"job 3 did not join while job 1 was decoding: {seen}"
    status = env.by_tag[2].result["status"]
    assert status == ABORTED, f"job 2 completed as {STATUS_NAME[status]}, expected ABORTED"
    assert env.by_tag[3].result["status"] == SPILL_ERROR
    assert env.by_tag[1].result["decoded"] == 1, "job 1 was not decoded"


@cocotb.test()
async def outer_done_before_half_done(dut):
    """The engine reports each outer half's CRC and comparison results one to three cycles before the half
    ends, and iteration control still counts them."""
    ring_size = 1
    await reset(dut, ring_size)
    rng = random.Random(707)
    plan = [
        (0, 200, {"at": 0, "script": [(0, 0), (1, 1)] + [(0, 0)] * 14}),
        (1, 150, {"at": 10, "iter_limit": 3, "script": [(1, 1)] * 16}),
        (2, 120, {"at": 20, "iter_limit": 6, "script": [(1, 1), (1, 0), (0, 1), (1, 1)] + [(0, 0)] * 12}),
        (0, 80, {"iter_limit": 2, "script": [(0, 0)] * 16}),
        (3, 60, {"at": 40, "iter_limit": 1, "script": [(1, 1)] * 16}),
    ]
    jobs = ring_jobs(rng, ring_size, plan)
    env = Env(dut, rng, ring_size, jobs, max_cycles=60_000, outer_lead=(1, 3))
    await env.run()
    counts = env.check()
    dut._log.info("%d outer results came ahead of their half's end", env.outer_early)
    assert env.outer_early >= 10, f"only {env.outer_early} outer results came early"
    assert counts.get(OK, 0) + counts.get(CRC_FAIL, 0) == len(jobs)


def test_jobq():
    rtl = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_jobq_tb",
        sources=[
            rtl / "fol_pkg.sv",
            rtl / "fol_jobq_pkg.sv",
            rtl / "fol_ram_sp.sv",
            rtl / "fol_ram_1r1w.sv",
            rtl / "fol_jobq_fetch.sv",
            rtl / "fol_jobq_head.sv",
            rtl / "fol_jobq_decode.sv",
            rtl / "fol_jobq.sv",
            Path(__file__).parent / "fol_jobq_tb.sv",
        ],
        test_module="test_jobq",
        test_dir=Path(__file__).parent,
        build_name="jobq",
    )
