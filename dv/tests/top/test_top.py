"""Top-level tests from the sample stream to the completion ring."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model import burst, channel, records
from top_env import (
    INIT_CYCLES,
    Env,
    Job,
    ModelUnavailable,
    cycles_ns,
    front_end_config,
    model_spills,
    spilled_symbols,
    macro_entries,
    top_entries,
)

ESN0_DB = 14.0
LEVEL = 512.0
MAX_FREQ = 0.005
ACQ_FREQ_RANGE = 0.019

# Noise ahead of a channel's first burst, so that acquisition has a full
# history and a settled noise estimate
LEAD_IN = 256

# Samples between the end of one burst's 8-symbol guard and the next burst.
# With less, the model's acquisition has not refilled its history in time and
# misses the next preamble.
SHORT_GAP = 64.0
ACQ_REFILL_GAP = 160.0

FADE_EN = os.environ.get("FOL_FADE_EN", "1") == "1"

# A channel's token spends six slots (120 cycles) in the front end, so one
# channel can take a sample every 120 cycles. Tests that are not about the
# sample rate run a lone channel at 128 cycles a sample and several channels
# at 200 (sixteen times the real rate), which keeps the intake FIFO nearly empty.
ONE_CHANNEL_FRAME = 128
FAST_FRAME = 200


class Traffic:
    """Bursts per channel, their samples, and the jobs the scoreboard waits for."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = np.random.default_rng(seed)
        self.streams = {}
        self.jobs = {}
        self.model_error = None

    def add(self, ch, profile, count=1, info=None, gap=(64.0, 96.0), blank_after_lead=False,
            status=None, require=records.STATUS_OK, max_freq=MAX_FREQ, level=LEVEL):
        """Append count bursts to channel ch's stream."""
        re_parts, im_parts = self.streams.setdefault(ch, ([], []))
        for _ in range(count):
            bits = self.rng.integers(0, 2, profile.k) if info is None else np.asarray(info)
            bst = burst.build_burst(bits, profile)
            delay = gap if re_parts else (gap[0] + LEAD_IN, gap[1] + LEAD_IN)
            impairments = channel.random_impairments(self.rng, max_freq=max_freq, delay_range=delay,
                                                     esn0_db=ESN0_DB)
            start = int(np.ceil(impairments.delay))
            length = start + 2 * len(bst.alpha) + 8
            re_samples, im_samples = channel.received_iq(bst, length, impairments, self.rng, level)
            if blank_after_lead:
                cut = start + 2 * (burst.PREAMBLE_LEN + profile.lead_len)
                re_samples[cut:] = 0
                im_samples[cut:] = 0
            re_parts.append(re_samples)
            im_parts.append(im_samples)
            self.jobs.setdefault(ch, []).append(Job(ch, profile, info=bits, status=status, require=require))

    def sample_count(self, ch):
        return sum(len(part) for part in self.streams[ch][0])

    def start(self, cfg):
        """Run the front-end model, queue the jobs and hand the samples to the source."""
        for ch, (re_parts, im_parts) in sorted(self.streams.items()):
            re_all = np.concatenate(re_parts)
            im_all = np.concatenate(im_parts)
            jobs = self.jobs[ch]
            try:
                spills = model_spills(cfg, ch, re_all, im_all)
                if len(spills) == len(jobs):
                    for job, spill in zip(jobs, spills):
                        job.spill = spill
                else:
                    # Follow the model's bursts, so the design is still compared with it
                    self.model_error = (f"ch {ch}: the front-end model spills {len(spills)} bursts "
                                        f"where {len(jobs)} were sent")
                    self.env.log.warning("%s", self.model_error)
                    jobs = [Job(ch, jobs[0].profile, spill=spill, require=None) for spill in spills]
                    self.jobs[ch] = jobs
            except ModelUnavailable as exc:
                self.model_error = str(exc)
                self.env.log.warning("%s; the decoder model runs on the ring content instead", exc)
            for job in jobs:
                self.env.scoreboard.expect(job)
            self.env.source.add(ch, re_all, im_all)
        self.env.source.start()
        self.env.watchdog.arm(run_cycles(self, self.env))

    def finish(self):
        """A spill comparison that could not run fails the test."""
        if self.model_error:
            self.env.error(f"spilled LLRs and headers were not compared: {self.model_error}", defer=True)


async def bring_up(dut, seed, profiles, channels, frame_cycles=FAST_FRAME, layout=None, ch_profile=None,
                   backpressure=False):
    env = Env(dut, seed, layout=layout, frame_cycles=frame_cycles)
    if backpressure:
        env.mem.set_backpressure(seed)
    await env.reset()
    await env.wait_ready()
    cfg = front_end_config(fade_en=FADE_EN)
    await env.configure(cfg, profiles, channels, ch_profile)
    dut._log.info("configured channels %s", channels)
    return env, cfg


def run_cycles(traffic, env, extra=200_000):
    """Watchdog budget: every sample at the source's cadence plus decoding."""
    longest = max(traffic.sample_count(ch) for ch in traffic.streams)
    return longest * env.source.frame_cycles + extra


async def finish(env, traffic, max_cycles):
    try:
        await env.wait_jobs(max_cycles)
    finally:
        traffic.finish()
        env.dut._log.info("%s; %d spills and %d results compared", env.summary(),
                          env.scoreboard.spill_checked, env.scoreboard.decode_checked)
    env.check(final=True)


# Test profile: the reset profile
BASE_PROFILE = burst.DEFAULT_PROFILE


def profile_with(**changes):
    return burst.with_profile(BASE_PROFILE, **changes)


@cocotb.test()
async def one_channel(dut):
    """One burst on one channel at the real sample rate."""
    profile = profile_with()
    env, cfg = await bring_up(dut, 11, {0: profile}, [5], frame_cycles=128 * 25)
    traffic = Traffic(env, 11)
    traffic.add(5, profile)
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))


@cocotb.test()
async def interleaved_channels(dut):
    """Four channels with random timing, phase and frequency offsets within the acquisition range."""
    profile = profile_with()
    channels = [3, 40, 77, 126]
    env, cfg = await bring_up(dut, 12, {0: profile}, channels)
    traffic = Traffic(env, 12)
    for ch in channels:
        traffic.add(ch, profile, gap=(64.0, 200.0), max_freq=ACQ_FREQ_RANGE)
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))


@cocotb.test()
async def back_to_back(dut):
    """Three bursts on one channel with a short gap between them."""
    profile = profile_with()
    env, cfg = await bring_up(dut, 13, {0: profile}, [9], frame_cycles=ONE_CHANNEL_FRAME)
    traffic = Traffic(env, 13)
    traffic.add(9, profile, count=3, gap=(SHORT_GAP, SHORT_GAP + 1.0))
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))


@cocotb.test()
async def other_outer_code(dut):
    """A profile with generators 25 and 37 (octal) and another interleaver."""
    profile = profile_with(gen0=0o25, gen1=0o37, f1=11, f2=84, iter_limit=8)
    env, cfg = await bring_up(dut, 14, {3: profile}, [17], frame_cycles=ONE_CHANNEL_FRAME, ch_profile={17: 3})
    traffic = Traffic(env, 14)
    traffic.add(17, profile, count=2)
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))


@cocotb.test()
async def zero_pilot_pattern(dut):
    """Random data with an all-zero pilot pattern."""
    profile = profile_with(pilot_pat=0, d=32, p=4)
    env, cfg = await bring_up(dut, 15, {0: profile}, [21, 22])
    traffic = Traffic(env, 15)
    for ch in (21, 22):
        traffic.add(ch, profile, count=2)
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))


@cocotb.test()
async def ring_wrap(dut):
    """A 4 KB ring that wraps more than twice."""
    profile = profile_with()
    layout = {"ring_size": 1, "comp_log2": 5}
    env, cfg = await bring_up(dut, 16, {0: profile}, [30], layout=layout, frame_cycles=ONE_CHANNEL_FRAME)
    traffic = Traffic(env, 16)
    units = 1 + -(-spilled_symbols(profile) // 32)
    ring_units = env.scoreboard.ring_units()
    count = 2 * (ring_units // units) + 4
    dut._log.info("%d bursts of %d ring units each into a %d-unit ring", count, units, ring_units)
    if count * units <= 2 * ring_units:
        env.error(f"{count} bursts of {units} units do not wrap the {ring_units}-unit ring twice")
    traffic.add(30, profile, count=count, gap=(SHORT_GAP, SHORT_GAP + 8.0))
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))

    # Check that no sample or burst was dropped on the way
    for name in ("OVERFLOW", "RING_FULL", "PEND_DROP"):
        value = await env.regs.counter(name)
        dut._log.info("CNT_%s = %d", name, value)
        if value:
            env.error(f"CNT_{name} is {value} after the ring test, expected 0")
    env.check(final=True)


@cocotb.test()
async def profile_commit(dut):
    """Commits while bursts of the profile are in flight and while its jobs are queued."""
    old = profile_with(pilot_pat=0x0009, f1=5, f2=42)
    new = profile_with(pilot_pat=0x0005, gen0=0o31, gen1=0o27, f1=13, f2=126, iter_limit=5)
    newer = profile_with(pilot_pat=0x000A, f1=25, f2=84, iter_limit=7)
    env, cfg = await bring_up(dut, 17, {1: old}, [2, 3, 4], ch_profile={2: 1, 3: 1, 4: 1})
    regs = env.regs

    # Bursts on the old copy, and a later one on the newest values
    early = Traffic(env, 17)
    for ch in (2, 3):
        early.add(ch, old)
    late_cfg = front_end_config(fade_en=FADE_EN)
    late_cfg.ch_profile = list(cfg.ch_profile)
    late_cfg.prof[1] = [newer, newer]
    late = Traffic(env, 18)
    early_samples = max(early.sample_count(ch) for ch in (2, 3))
    late.add(4, newer, gap=(float(early_samples + 2000), float(early_samples + 2100)))
    early.start(cfg)
    late.start(late_cfg)

    # Commit in the middle of the data of channels 2 and 3, once both have
    # detected their bursts and captured the old copy
    detect = regs.const("CNT_DETECT")
    for _ in range(2000):
        if await regs.read("CNT_EVT", detect) >= 2:
            break
        await Timer(cycles_ns(2000), "ns")
        env.check()
    else:
        env.error("channels 2 and 3 never detected their bursts")
    start = min(env.source.sent.get(ch, 0) for ch in (2, 3))
    while min(env.source.sent.get(ch, 0) for ch in (2, 3)) < start + 100:
        await Timer(cycles_ns(4000), "ns")
        env.check()
    result = await regs.commit_profile(1, new)
    dut._log.info("commit while channels are mid-burst: result %d", result)
    if result != regs.const("COMMIT_DONE"):
        env.error(f"commit in mid-burst gave {result}, expected DONE into the free copy")

    # Commit again once both jobs exist and before they complete
    created = regs.const("CNT_JOB_CREATED")
    for _ in range(400):
        if await regs.read("CNT_EVT", created) >= 2:
            break
        await Timer(cycles_ns(2000), "ns")
    else:
        env.error("the two early bursts never became jobs")
    result = await regs.commit_profile(1, newer)
    dut._log.info("commit while jobs are queued: result %d, %d completions so far", result, env.scoreboard.count)
    if result != regs.const("COMMIT_DONE"):
        env.error(f"commit with queued jobs gave {result}, expected DONE")
    await finish(env, early, run_cycles(late, env))
    late.finish()
    env.check(final=True)


@cocotb.test()
async def same_payload(dut):
    """The same payload three times on one channel and once on another."""
    profile = profile_with()
    env, cfg = await bring_up(dut, 19, {0: profile}, [8, 9])
    traffic = Traffic(env, 19)
    info = np.random.default_rng(19).integers(0, 2, profile.k)
    traffic.add(8, profile, count=3, info=info, gap=(SHORT_GAP, SHORT_GAP + 8.0))
    traffic.add(9, profile, count=1, info=info)
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))
    iterations = [job.expect.status_fields["iterations"] for ch in (8, 9) for job in traffic.jobs[ch]
                  if job.expect is not None]
    dut._log.info("iterations of the repeated payload: %s", iterations)


@cocotb.test()
async def reset_mid_traffic(dut):
    """i_rst_n in mid-burst, then an APB read and a sample in the first cycle after it."""
    profile = profile_with()
    env, cfg = await bring_up(dut, 20, {0: profile}, [1, 2])
    traffic = Traffic(env, 20)
    for ch in (1, 2):
        traffic.add(ch, profile)
    traffic.start(cfg)
    while env.source.sent.get(1, 0) < 2 * (burst.PREAMBLE_LEN + profile.lead_len) + 120:
        await Timer(cycles_ns(4000), "ns")
        env.check()
    await env.apb.wait()

    # Reset with traffic in flight
    env.source.stop()
    env.source.queues.clear()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(16):
        await RisingEdge(dut.clk)
    env.scoreboard.reset()
    traffic.jobs.clear()

    # Release reset with an APB read and a sample already waiting
    id_addr = env.regs.addr("ID")
    dut.rst_n.value = 1
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = id_addr
    dut.s_axis_tvalid.value = 1
    dut.s_axis_tdata.value = 0x00400040
    dut.s_axis_tuser.value = 1
    apb_waits = 0
    tready_low = 0
    apb_value = None
    for cycle in range(4 * INIT_CYCLES):
        await ReadOnly()
        access = cycle >= 1
        if access and apb_value is None:
            if dut.apb_pready.value == 1:
                apb_value = int(dut.apb_prdata.value)
            else:
                apb_waits += 1
        taken = dut.s_axis_tready.value == 1
        if not taken:
            tready_low += 1
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        if apb_value is not None:
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
        if taken:
            dut.s_axis_tvalid.value = 0
            break
    dut._log.info("after reset: APB answered after %d wait cycles with %s, TREADY low for %d cycles",
                  apb_waits, None if apb_value is None else hex(apb_value), tready_low)
    if apb_value != env.regs.const("ID_VALUE") or apb_waits:
        env.error(f"APB read of ID in the first cycle after reset returned {apb_value} "
                  f"after {apb_waits} wait cycles, expected {env.regs.const('ID_VALUE'):#x} with none")
    if tready_low != INIT_CYCLES:
        env.error(f"TREADY was low for {tready_low} cycles after reset, expected {INIT_CYCLES}")
    if apb_value is None:
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
    dut.s_axis_tvalid.value = 0

    # Bring the block up again and run fresh traffic
    env.regs = None
    await env.configure(cfg, {0: profile}, [1, 2])
    fresh = Traffic(env, 21)
    for ch in (1, 2):
        fresh.add(ch, profile)
    fresh.start(cfg)
    await finish(env, fresh, run_cycles(fresh, env))


@cocotb.test()
async def axi_backpressure(dut):
    """Random stalls on every AXI channel for the whole test."""
    profile = profile_with()
    env, cfg = await bring_up(dut, 22, {0: profile}, [12, 13], backpressure=True)
    traffic = Traffic(env, 22)
    # Leave acquisition its 128 samples of history between the bursts
    for ch in (12, 13):
        traffic.add(ch, profile, count=2, gap=(ACQ_REFILL_GAP, ACQ_REFILL_GAP + 40.0))
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))


@cocotb.test()
async def zero_data_llrs(dut):
    """Signal blocked after the lead group must give CRC_FAIL, not OK."""
    profile = profile_with()
    env, cfg = await bring_up(dut, 23, {0: profile}, [14], frame_cycles=ONE_CHANNEL_FRAME)
    traffic = Traffic(env, 23)
    traffic.add(14, profile, blank_after_lead=True, require=records.STATUS_CRC_FAIL)
    traffic.add(14, profile)
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))


def aw_windows(closed=4_000, opened=300):
    """Hold AWREADY low for long stretches, so that writes of both sources wait together."""
    while True:
        for _ in range(closed):
            yield True
        for _ in range(opened):
            yield False


@cocotb.test()
async def write_paths_meet(dut):
    """Spill and result writes ask for the write address channel in the same cycle."""
    profile = profile_with()
    channels = [9, 10, 11]
    env, cfg = await bring_up(dut, 26, {0: profile}, channels)

    # Close AW for long stretches, so that the result writes of one channel wait
    # together with the spill writes of the next. Keep each stretch below one
    # half of 16 symbols (6,400 cycles here), because a half that waits longer
    # is a staging overrun and a spill error.
    env.mem.ram.write_if.aw_channel.set_pause_generator(aw_windows())

    # Start each channel half a burst (252 samples) after the one before
    traffic = Traffic(env, 26)
    for index, ch in enumerate(channels):
        offset = 252.0 * index
        traffic.add(ch, profile, gap=(offset, offset + 1.0))
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))


@cocotb.test()
async def spill_slverr(dut):
    """SLVERR on one spill write in mid-burst gives SPILL_ERROR, and the ring recovers."""
    profile = profile_with()
    env, cfg = await bring_up(dut, 24, {0: profile}, [7], frame_cycles=ONE_CHANNEL_FRAME)
    traffic = Traffic(env, 24)
    traffic.add(7, profile, status=records.STATUS_SPILL_ERROR, require=None)
    traffic.add(7, profile, count=2)
    target = env.scoreboard.ring_base(7) + records.HDR_BYTES + 64
    hits = []

    def fail_once(address, length):
        if not hits and address <= target < address + length:
            hits.append(address)
            return True
        return False

    env.mem.write_error = fail_once
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))
    if not hits:
        env.error(f"the spill write at {target:#x} never happened, so no error was injected")
    env.check(final=True)


@cocotb.test()
async def long_burst(dut):
    """One burst of K = 1,024, which reaches the last rows of the working bank and the extrinsic store."""
    profile = profile_with(k=1024, f1=101, f2=522)
    env, cfg = await bring_up(dut, 25, {0: profile}, [19], frame_cycles=ONE_CHANNEL_FRAME)
    dut._log.info("long_burst: %d spilled symbols", profile.num_syms)
    traffic = Traffic(env, 25)
    traffic.add(19, profile)
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env, extra=1_000_000))


# pytest entry points
TOP_TESTS = [
    "one_channel",
    "interleaved_channels",
    "back_to_back",
    "other_outer_code",
    "zero_pilot_pattern",
    "ring_wrap",
    "profile_commit",
    "same_payload",
    "reset_mid_traffic",
    "axi_backpressure",
    "zero_data_llrs",
    "spill_slverr",
]
LEAN_TESTS = ["one_channel", "zero_data_llrs", "write_paths_meet"]


test_top, test_top_lean = top_entries("test_top", TOP_TESTS, LEAN_TESTS, ports_only=True)
test_top_macros = macro_entries("test_top", ["long_burst"])
