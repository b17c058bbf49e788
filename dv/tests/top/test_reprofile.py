"""Top-level test of a profile commit that lands on the cycle a burst gives its copy back."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer

from model import burst, channel, frontend, records
from test_top import FADE_EN, LEAD_IN, LEVEL, MAX_FREQ, profile_with
from test_resets import collect_errors, drain
from top_env import CLK_PERIOD_NS, Env, Job, cycles_ns, front_end_config, now_cycles, top_entries

ESN0_DB = 14.0
PROFILE_INDEX = 1
CH = 9

# A sample every eight slots, so that every sample of the channel meets the
# slot schedule at the same phase and the release follows its sample by a
# fixed number of cycles.
PERIOD = 160

# The profiles differ only in decoder fields, which the front end never reads
PROFILES = [
    profile_with(),
    profile_with(gen0=0o31, gen1=0o27, f1=13, f2=126, iter_limit=5),
    profile_with(gen0=0o25, gen1=0o37, f1=25, f2=84, iter_limit=7),
    profile_with(f1=11, f2=84, iter_limit=4),
]

# Flip of the current copy against the release, in cycles, for bursts 1 to 3
OFFSETS = [-1, 0, 1]


class PacedSource:
    """Sends one channel's samples at exactly one every PERIOD cycles from a start cycle."""

    def __init__(self, env, ch, re_samples, im_samples, start):
        self.env = env
        self.ch = ch
        self.samples = [(int(i), int(q)) for i, q in zip(re_samples, im_samples)]
        self.start = start
        self.count = 0
        self.progress = Event()
        self.done = Event()
        cocotb.start_soon(self._run())

    def cycle_of(self, index):
        return self.start + index * PERIOD

    async def wait_count(self, count):
        while self.count < count:
            self.progress.clear()
            await self.progress.wait()

    async def _run(self):
        dut = self.env.dut
        for index, (i, q) in enumerate(self.samples):
            await wait_until(dut, self.cycle_of(index))
            dut.s_axis_tdata.value = (i & 0xFFF) | ((q & 0xFFF) << 16)
            dut.s_axis_tuser.value = self.ch
            dut.s_axis_tvalid.value = 1
            await ReadOnly()
            if dut.s_axis_tready.value != 1:
                self.env.error(f"sample {index} was not taken in cycle {now_cycles()}")
            await RisingEdge(dut.clk)
            dut.s_axis_tvalid.value = 0
            self.count = index + 1
            self.progress.set()
        self.done.set()


async def wait_until(dut, cycle):
    """Return just after the rising edge that starts the given cycle."""
    ahead = cycle - now_cycles()
    if ahead > 1:
        await Timer(cycles_ns(ahead - 1) - CLK_PERIOD_NS // 2, "ns")
    while now_cycles() < cycle:
        await RisingEdge(dut.clk)


class EdgeLog:
    """Cycles of the profile releases and of the rising edges of irq.

    Both are sampled in every cycle, because a value-change trigger on the
    internal release strobe is not reliable in the port-only build.
    """

    def __init__(self, dut):
        self.dut = dut
        self.releases = []
        self.irq_rises = []
        cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.dut
        irq_before = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.u_dut.hold_rel_valid.value == 1:
                self.releases.append((now_cycles(), int(dut.u_dut.hold_rel_prof.value)))
            irq = int(dut.irq.value)
            if irq and not irq_before:
                self.irq_rises.append(now_cycles())
            irq_before = irq

    async def wait(self, found, limit):
        """Wait until found() returns a value, at most limit cycles."""
        end = now_cycles() + limit
        value = found()
        while value is None and now_cycles() < end:
            await ClockCycles(self.dut.clk, 50)
            value = found()
        return value


def stream_of(seed, delays, profiles):
    """Noise and one burst per delay, each coded for its profile."""
    rng = np.random.default_rng(seed)
    infos, re_parts, im_parts = [], [], []
    for delay, profile in zip(delays, profiles):
        bits = rng.integers(0, 2, profile.k)
        bst = burst.build_burst(bits, profile)
        impairments = channel.random_impairments(rng, max_freq=MAX_FREQ, delay_range=(delay, delay),
                                                 esn0_db=ESN0_DB)
        length = int(np.ceil(impairments.delay)) + 2 * len(bst.alpha) + 8
        re_samples, im_samples = channel.received_iq(bst, length, impairments, rng, LEVEL)
        infos.append(bits)
        re_parts.append(re_samples)
        im_parts.append(im_samples)
    return infos, np.concatenate(re_parts), np.concatenate(im_parts)


def with_decoder_fields(header, profile):
    """A header with the decoder fields of the copy the burst captured."""
    fields = records.parse_header(header)
    fields.update(gen0=profile.gen0, gen1=profile.gen1, f1=profile.f1, f2=profile.f2,
                  iter_state=(fields["iter_state"] & 0xF0) | profile.iter_limit)
    return records.pack_header(**fields)


class Committer:
    """COMMIT writes driven on the APB pins so that their access phase falls in a chosen cycle."""

    def __init__(self, env, log):
        self.env = env
        self.log = log
        self.regs = env.regs

    async def write_shadow(self, profile):
        shadow = self.regs.const("REG_PROF_SHADOW")
        for offset, word in self.regs.profile_words(profile).items():
            await self.regs.write_addr(shadow + offset, word)

    async def commit_at(self, cycle):
        env = self.env
        dut = env.dut
        await env.apb.wait()
        if now_cycles() >= cycle - 1:
            env.error(f"the COMMIT write for cycle {cycle} is late, now {now_cycles()}")
        await wait_until(dut, cycle - 1)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 1
        dut.apb_paddr.value = self.regs.addr("COMMIT")
        dut.apb_pwdata.value = PROFILE_INDEX
        dut.apb_pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await ReadOnly()
        if dut.apb_pready.value != 1 or dut.apb_pslverr.value != 0:
            env.error(f"COMMIT write in cycle {cycle}: PREADY {dut.apb_pready.value}, PSLVERR "
                      f"{dut.apb_pslverr.value}")
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0

    async def result(self):
        status = await self.regs.read("STATUS")
        return (status & self.regs.const("STATUS_COMMIT_RESULT_MASK")) >> self.regs.const(
            "STATUS_COMMIT_RESULT_SHIFT")

    async def measure(self, profile):
        """Cycles from the COMMIT access phase to the first cycle of irq high."""
        await self.write_shadow(profile)
        cycle = now_cycles() + 20
        rises = len(self.log.irq_rises)
        await self.commit_at(cycle)
        rise = await self.log.wait(lambda: self.log.irq_rises[rises] if len(self.log.irq_rises) > rises else None,
                                   20_000)
        await self.regs.write("INT_STATUS", self.regs.const("INT_ALL"))
        if rise is None:
            self.env.error("no commit interrupt within 20,000 cycles")
            return None
        return rise - cycle


async def holders(regs, index):
    word = await regs.read("PROF_HOLD", index // 2)
    shift = 16 * (index % 2)
    return (word >> shift) & 0xFF, (word >> (shift + 8)) & 0xFF


@cocotb.test()
async def reprofile_at_burst_end(dut):
    """Commits of the channel's profile whose flip of the current copy falls one cycle before, on and one
    cycle after the cycle in which a burst gives its copy back.

    The release of a copy (hold_rel_valid in fol_top) is the only internal
    event the test reads. The first burst measures how many cycles the
    release follows the burst's releasing sample, and two commits without
    a burst measure how many cycles irq (enabled for INT_STATUS.COMMIT only)
    follows the COMMIT write. The flip is the cycle before irq rises. Each
    later burst then gets a COMMIT write timed for its offset. Every burst
    must decode with the copy it captured, every commit must be accepted,
    and the holder counts must fall back to 0, so that the next commit into
    the released copy is accepted too.
    """
    env = Env(dut, 90)
    await env.reset()
    await env.wait_ready()
    cfg = front_end_config(fade_en=FADE_EN)
    await env.configure(cfg, {PROFILE_INDEX: PROFILES[0]}, [CH], ch_profile={CH: PROFILE_INDEX})
    collect_errors(env)
    env._tail_task.cancel()
    env._tail_task = None
    regs = env.regs
    log = EdgeLog(dut)
    committer = Committer(env, log)
    await regs.write("INT_ENABLE", regs.const("INT_COMMIT"))
    await regs.write("INT_STATUS", regs.const("INT_ALL"))

    # Measure the commit latency twice, which leaves the current copy where it was
    latencies = [await committer.measure(PROFILES[0]) for _ in range(2)]
    dut._log.info("COMMIT write to irq: %s cycles", latencies)
    if None in latencies or latencies[0] != latencies[1]:
        env.error(f"the commit latency is not fixed: {latencies}")
    latency = latencies[0] or 0

    # Calibration burst, three timed bursts and a last one, each coded for the copy it will capture
    captured = [PROFILES[0], PROFILES[0], PROFILES[1], PROFILES[2], PROFILES[3]]
    delays = [LEAD_IN + 80.0, 160.0, 160.0, 160.0, 160.0]
    infos, re_samples, im_samples = stream_of(90, delays, captured)
    run = frontend.run_channel(CH, list(zip(re_samples.astype(int), im_samples.astype(int))), cfg)
    if len(run.bursts) != len(delays):
        env.error(f"the model spills {len(run.bursts)} bursts, expected {len(delays)}")
    jobs = []
    for spilled, profile, info in zip(run.bursts, captured, infos):
        header = with_decoder_fields(bytes(spilled.header), profile)
        job = Job(CH, profile, info=info, spill=(header, [int(v) for v in spilled.llrs]), require=records.STATUS_OK)
        jobs.append(env.scoreboard.expect(job))
    source = PacedSource(env, CH, re_samples, im_samples, now_cycles() + 200)
    env.watchdog.arm(len(re_samples) * PERIOD + 400_000)

    def release_after(cycle):
        def found():
            hits = [at for at, prof in log.releases if prof == PROFILE_INDEX and at > cycle]
            return hits[0] if hits else None
        return found

    # Find the releasing sample of the first burst
    first = run.bursts[0]
    await source.wait_count(first.last_sample - 4)
    release = await log.wait(release_after(source.cycle_of(first.last_sample) - 4 * PERIOD), 40 * PERIOD)
    if release is None:
        env.error(f"the first burst never gave its copy back, releases seen: {log.releases}")
        env.check(final=True)
    sample = (release - source.start) // PERIOD
    delay = release - source.cycle_of(sample)
    shift = sample - first.last_sample
    dut._log.info("the first burst gave its copy back in cycle %d, %d cycles after sample %d (its last sample "
                  "%+d)", release, delay, sample, shift)

    # Time one commit against the release of each of the next three bursts
    for number, offset in enumerate(OFFSETS, start=1):
        spilled = run.bursts[number]
        newer = captured[number + 1]
        await source.wait_count(spilled.detect_sample + 40)
        current = await holders(regs, PROFILE_INDEX)
        if sorted(current) != [0, 1]:
            env.error(f"burst {number}: holder counts {current} in mid-burst, expected one holder")
        await committer.write_shadow(newer)

        # Place the flip at the release plus the offset
        releasing = spilled.last_sample + shift
        expected_release = source.cycle_of(releasing) + delay
        flip = expected_release + offset
        write = flip + 1 - latency
        rises = len(log.irq_rises)
        await committer.commit_at(write)
        seen_release = await log.wait(release_after(expected_release - PERIOD), 8 * PERIOD)
        seen_rise = await log.wait(lambda: log.irq_rises[rises] if len(log.irq_rises) > rises else None, 20_000)
        seen_offset = None if seen_release is None or seen_rise is None else seen_rise - 1 - seen_release
        dut._log.info("burst %d: release in cycle %s (expected %d), flip in cycle %s, offset %s (wanted %+d)",
                      number, seen_release, expected_release, None if seen_rise is None else seen_rise - 1,
                      seen_offset, offset)
        if seen_offset != offset:
            env.error(f"burst {number}: the flip fell {seen_offset} cycles from the release, wanted {offset}")

        # The commit is accepted and the released copy has no holder left
        result = await committer.result()
        await ClockCycles(dut.clk, 100)
        counts = await holders(regs, PROFILE_INDEX)
        dut._log.info("burst %d: commit result %d, holder counts %s", number, result, counts)
        if result != regs.const("COMMIT_DONE"):
            env.error(f"burst {number}: commit result {result}, expected COMMIT_DONE")
        if counts != (0, 0):
            env.error(f"burst {number}: holder counts {counts} after the release, expected none")
        await regs.write("INT_STATUS", regs.const("INT_ALL"))

    # The last burst captured the newest copy, and a commit into the other one is accepted
    last = run.bursts[-1]
    await source.wait_count(last.detect_sample + 40)
    await committer.write_shadow(PROFILES[0])
    await regs.write("COMMIT", PROFILE_INDEX)
    await ClockCycles(dut.clk, 3 * latency)
    result = await committer.result()
    dut._log.info("commit during the last burst: result %d", result)
    if result != regs.const("COMMIT_DONE"):
        env.error(f"commit into the copy released by burst 3 gave {result}, expected COMMIT_DONE")
    await source.done.wait()
    await drain(env, 400_000)
    await RisingEdge(dut.clk)
    counts = await holders(regs, PROFILE_INDEX)
    if counts != (0, 0):
        env.error(f"holder counts {counts} after every burst ended")
    env.check(final=True)


# pytest entry points
test_reprofile, test_reprofile_lean = top_entries("test_reprofile", ["reprofile_at_burst_end"])
