"""Top-level tests of full rings, busy channels and channel resets in the spill and the queue."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer

from model import burst, channel, frontend, records
from test_top import FADE_EN, LEAD_IN, LEVEL, MAX_FREQ, ONE_CHANNEL_FRAME, SHORT_GAP, profile_with
from test_resets import collect_errors, drain
from top_env import AxiPortMonitor, Env, Job, cycles_ns, front_end_config, now_cycles, top_entries

ESN0_DB = 14.0
PROFILE = profile_with()
UNITS = 1 + -(-PROFILE.num_syms // 32)
HALVES = -(-PROFILE.num_syms // 16)


class Stream:
    """One channel's bursts, each after a given number of noise samples, and the model's view of them."""

    def __init__(self, ch, seed, delays, profile=PROFILE, esn0_db=ESN0_DB):
        self.ch = ch
        self.profile = profile
        rng = np.random.default_rng(seed)
        self.infos = []
        re_parts, im_parts = [], []
        for delay in delays:
            bits = rng.integers(0, 2, profile.k)
            bst = burst.build_burst(bits, profile)
            impairments = channel.random_impairments(rng, max_freq=MAX_FREQ, delay_range=(delay, delay),
                                                     esn0_db=esn0_db)
            length = int(np.ceil(impairments.delay)) + 2 * len(bst.alpha) + 8
            re_samples, im_samples = channel.received_iq(bst, length, impairments, rng, LEVEL)
            re_parts.append(re_samples)
            im_parts.append(im_samples)
            self.infos.append(bits)
        self.re = np.concatenate(re_parts)
        self.im = np.concatenate(im_parts)
        self.bursts = []

    def samples(self, start=0):
        return list(zip(self.re[start:].astype(int), self.im[start:].astype(int)))

    def run_model(self, cfg, start=0):
        """The model's bursts from sample start on, with the channel idle there."""
        run = frontend.run_channel(self.ch, self.samples(start), cfg)
        for spilled in run.bursts:
            for name in ("detect_sample", "verify_sample", "last_sample"):
                if getattr(spilled, name) is not None:
                    setattr(spilled, name, getattr(spilled, name) + start)
        return run.bursts

    def jobs(self, bursts, skip=(), aborted=(), first=0):
        """Scoreboard jobs of the model's bursts from burst number first on, less those the ring refuses."""
        jobs = []
        for index, spilled in enumerate(bursts):
            if index in skip:
                continue
            spill = (bytes(spilled.header), [int(v) for v in spilled.llrs])
            if index in aborted:
                jobs.append(Job(self.ch, self.profile, spill=spill, status=records.STATUS_ABORTED, require=None))
            else:
                jobs.append(Job(self.ch, self.profile, info=self.infos[first + index], spill=spill))
        return jobs


async def start_block(dut, seed, channels, frame, layout=None, packed=False, step=None):
    env = Env(dut, seed, layout=layout, frame_cycles=frame, packed=packed, sample_step=step)
    await env.reset()
    await env.wait_ready()
    cfg = front_end_config(fade_en=FADE_EN)
    await env.configure(cfg, {0: PROFILE}, channels)
    collect_errors(env)
    return env, cfg


def half_address(env, ch, unit, half):
    """Byte address of spill half `half` of the burst whose header is at ring unit `unit`."""
    ring_units = env.scoreboard.ring_units()
    position = (unit + 1 + half // 2) % ring_units
    return env.scoreboard.ring_base(ch) + 32 * position + 16 * (half % 2)


async def reset_between_samples(env, ch, after=60):
    """Request a reset of ch a fixed time after one of its samples is taken; returns the samples before it."""
    source = env.source
    count = source.sent.get(ch, 0)
    while source.sent.get(ch, 0) == count:
        await Timer(cycles_ns(10), "ns")
    count = source.sent[ch]
    await ClockCycles(env.dut.clk, max(1, source.taken_at[ch] + after - now_cycles()))
    await env.regs.reset_channel(ch)
    if source.sent[ch] != count:
        env.error(f"ch {ch}: a sample was taken before the reset request, so the reset point is not known")
    return count


async def wait_samples(env, ch, count, poll=500):
    while env.source.sent.get(ch, 0) < count:
        await Timer(cycles_ns(poll), "ns")


async def expect_counters(env, want):
    regs = env.regs

    # Start on a clock edge, because an APB access started from a timer can race the edge
    await RisingEdge(env.dut.clk)
    for name, value in want.items():
        seen = await regs.counter(name)
        env.dut._log.info("CNT_%s = %d (expected %d)", name, seen, value)
        if seen != value:
            env.error(f"CNT_{name} is {seen}, expected {value}")


@cocotb.test()
async def ring_full(dut):
    """Fill a one-page ring with the fetch held, so the next burst is refused with CNT_RING_FULL and
    INT_STATUS.RING_FULL, then let the fetch return space and decode the burst after it.
    """
    ch = 30
    env, cfg = await start_block(dut, 44, [ch], ONE_CHANNEL_FRAME, layout={"ring_size": 1, "comp_log2": 5})
    regs = env.regs
    ring_units = env.scoreboard.ring_units()
    fit = ring_units // UNITS
    dut._log.info("%d bursts of %d units fit in the %d-unit ring, burst %d is refused", fit, UNITS, ring_units,
                  fit + 1)

    # Hold the read address channel so that no fetch returns ring space
    ram = env.mem.ram
    ram.read_if.ar_channel.pause = True
    await regs.write("INT_STATUS", regs.const("INT_ALL"))
    stream = Stream(ch, 44, [LEAD_IN + 80.0] + [SHORT_GAP + 4.0 * n for n in range(fit + 1)])
    bursts = stream.run_model(cfg)
    if len(bursts) != fit + 2:
        env.error(f"the model spills {len(bursts)} bursts, expected {fit + 2}")
    for job in stream.jobs(bursts, skip={fit}):
        env.scoreboard.expect(job)
    env.source.add(ch, stream.re, stream.im)
    env.source.start()
    env.watchdog.arm(len(stream.re) * ONE_CHANNEL_FRAME + 400_000)

    # Check the refusal once the burst after the full ring has passed verification
    await wait_samples(env, ch, bursts[fit].verify_sample + 4)
    await ClockCycles(dut.clk, 400)
    status = await regs.read("INT_STATUS")
    irq = int(dut.irq.value)
    dut._log.info("after the refused burst: INT_STATUS %#x, irq %d", status, irq)
    if status != regs.const("INT_RING_FULL") or irq != 1:
        env.error(f"INT_STATUS {status:#x} and irq {irq} after the refusal, expected only RING_FULL and 1")
    await expect_counters(env, {"RING_FULL": 1, "JOB_CREATED": fit, "PEND_DROP": 0, "JOB_DONE": 0})

    # Clear the interrupt, then release the fetch so that the space comes back
    await regs.write("INT_STATUS", regs.const("INT_RING_FULL"))
    await RisingEdge(dut.clk)
    await ReadOnly()
    if int(dut.irq.value) != 0:
        env.error("irq is still high in the cycle after INT_STATUS.RING_FULL was cleared")
    await RisingEdge(dut.clk)
    ram.read_if.ar_channel.pause = False
    await drain(env, len(stream.re) * ONE_CHANNEL_FRAME + 300_000)
    await expect_counters(env, {"RING_FULL": 1, "JOB_CREATED": fit + 1, "PEND_DROP": 0, "JOB_DONE": fit + 1})
    env.check(final=True)


@cocotb.test()
async def busy_channel_refused(dut):
    """A burst that passes verification while a write of its channel's previous burst waits in the
    request queue, is held in the write engine, or waits for its response, is refused as ring full.

    Channels 44 and 45 end their first bursts a few symbols apart. The write
    address channel is held from the landing of channel 45's tenth half, so
    one channel's write sits in the engine and the other's wait in the
    queue while both second bursts pass verification. Then channel 44's
    third burst has its header response held while the fourth passes
    verification. The fifth burst must be stored right after the third.
    """
    first, second = 44, 45
    env, cfg = await start_block(dut, 45, [first, second], ONE_CHANNEL_FRAME)
    regs = env.regs
    ram = env.mem.ram

    # Align the end of channel 44's first burst a few samples after channel 45's
    delays = [LEAD_IN + 80.0, SHORT_GAP, 300.0, SHORT_GAP, 200.0]
    lead = Stream(first, 45, delays)
    lead_bursts = lead.run_model(cfg)
    delay = LEAD_IN + 80.0
    for _ in range(4):
        other = Stream(second, 46, [delay, SHORT_GAP])
        other_bursts = other.run_model(cfg)
        shift = lead_bursts[0].last_sample - 8 - other_bursts[0].last_sample
        if shift == 0:
            break
        delay += shift
    dut._log.info("first bursts end at samples %d (ch %d) and %d (ch %d)", lead_bursts[0].last_sample, first,
                  other_bursts[0].last_sample, second)
    if len(lead_bursts) != 5 or len(other_bursts) != 2:
        env.error(f"the model spills {len(lead_bursts)} and {len(other_bursts)} bursts, expected 5 and 2")
    if not 0 < lead_bursts[0].last_sample - other_bursts[0].last_sample <= 16:
        env.error("the first bursts do not end within 16 samples of each other")
    lead_jobs = lead.jobs(lead_bursts, skip={1, 3})
    for job in lead_jobs + other.jobs(other_bursts, skip={1}):
        env.scoreboard.expect(job)

    # Hold write addresses from the landing of channel 45's tenth half
    aw_held = Event()
    tenth = half_address(env, second, 0, HALVES - 2)

    def hold_addresses(address, data):
        if address == tenth and not aw_held.is_set():
            ram.write_if.aw_channel.pause = True
            aw_held.set()

    # Hold write responses from the landing of channel 44's third header
    b_held = Event()
    third_header = env.scoreboard.ring_base(first) + 32 * lead_jobs[1].unit

    def hold_responses(address, data):
        if address == third_header and not b_held.is_set():
            ram.write_if.b_channel.pause = True
            b_held.set()

    env.mem.write_listeners += [hold_addresses, hold_responses]
    for stream in (lead, other):
        env.source.add(stream.ch, stream.re, stream.im)
    env.source.start()
    env.watchdog.arm(len(lead.re) * ONE_CHANNEL_FRAME + 400_000)

    # Release the addresses once both second bursts have passed verification
    await aw_held.wait()
    dut._log.info("write addresses held")
    await wait_samples(env, first, lead_bursts[1].verify_sample + 4)
    await wait_samples(env, second, other_bursts[1].verify_sample + 4)
    await ClockCycles(dut.clk, 400)
    await expect_counters(env, {"RING_FULL": 2, "JOB_CREATED": 0})
    ram.write_if.aw_channel.pause = False
    dut._log.info("write addresses released")

    # Release the responses once the fourth burst has passed verification
    await b_held.wait()
    dut._log.info("write responses held")
    await wait_samples(env, first, lead_bursts[3].verify_sample + 4)
    await ClockCycles(dut.clk, 400)
    await expect_counters(env, {"RING_FULL": 3, "JOB_CREATED": 2})
    ram.write_if.b_channel.pause = False
    dut._log.info("write responses released")

    await drain(env, len(lead.re) * ONE_CHANNEL_FRAME + 300_000)
    await RisingEdge(dut.clk)
    status = await regs.read("INT_STATUS")
    if not status & regs.const("INT_RING_FULL"):
        env.error(f"INT_STATUS {status:#x} lacks RING_FULL")
    await expect_counters(env, {"RING_FULL": 3, "JOB_CREATED": 4, "SPILL_ERR": 0, "ABORTED": 0})
    env.check(final=True)


@cocotb.test()
async def reset_header_in_engine(dut):
    """A channel reset while the burst's header write is held in the write engine aborts its job.

    The write address channel is held from the handshake of the burst's last
    half, so the header write waits in the engine until well after the reset
    takes effect. The job completes once as ABORTED, and the next burst of
    the channel starts after the aborted reservation.
    """
    ch = 50
    env, cfg = await start_block(dut, 47, [ch], ONE_CHANNEL_FRAME)
    regs = env.regs
    ram = env.mem.ram
    monitor = AxiPortMonitor(env)
    stream = Stream(ch, 47, [LEAD_IN + 80.0, 400.0])
    bursts = stream.run_model(cfg)
    if len(bursts) != 2:
        env.error(f"the model spills {len(bursts)} bursts, expected 2")
    aborted = stream.jobs(bursts[:1], aborted={0})[0]
    env.scoreboard.expect(aborted)

    # Hold the write address channel from the handshake of the last half
    last_half = half_address(env, ch, 0, HALVES - 1)
    held = Event()
    counts = {}

    def on_address(address, beats):
        if address == last_half and not held.is_set():
            ram.write_if.aw_channel.pause = True
            counts["aw"] = monitor.count["aw"]
            held.set()

    monitor.listeners["aw"].append(on_address)
    env.source.add(ch, stream.re, stream.im)
    env.source.start()
    env.watchdog.arm(len(stream.re) * ONE_CHANNEL_FRAME + 400_000)

    # Reset the channel while its header write is held
    await held.wait()
    dut._log.info("write addresses held after the last half of ch %d", ch)
    reset_at = await reset_between_samples(env, ch)
    await ClockCycles(dut.clk, 1000)
    if monitor.count["aw"] != counts["aw"]:
        env.error("a write address was taken while the channel was held")
    if int(dut.m_axi_awvalid.value) != 1:
        env.error("no write address waits while the channel is held")
    ram.write_if.aw_channel.pause = False
    dut._log.info("ch %d reset after sample %d, write addresses released", ch, reset_at)

    # The burst after the reset comes from an idle channel
    after = stream.run_model(cfg, start=reset_at)
    if len(after) != 1:
        env.error(f"the model spills {len(after)} bursts after the reset, expected 1")
    for job in stream.jobs(after, first=1):
        env.scoreboard.expect(job)
    await drain(env, len(stream.re) * ONE_CHANNEL_FRAME + 300_000)
    if aborted.result is not None:
        dut._log.info("aborted job completed with status %s and sequence %d",
                      records.STATUS_NAMES.get(aborted.result["status"]), aborted.result["seq"])
    await RisingEdge(dut.clk)
    status = await regs.read("INT_STATUS")
    if not status & regs.const("INT_JOB_ABORTED"):
        env.error(f"INT_STATUS {status:#x} lacks JOB_ABORTED")
    await expect_counters(env, {"ABORTED": 1, "JOB_CREATED": 2, "RING_FULL": 0, "PEND_DROP": 0})
    env.check(final=True)


@cocotb.test()
async def reset_job_pending(dut):
    """A channel reset while the channel's job waits in its pending slot behind a full queue.

    The read address channel is held from the start, so the first job stays
    in the fetch stage and the next 64 fill the queue. Channels 60 and 61
    end the last two bursts, whose jobs go to their pending slots. Channel
    61 is then reset, which aborts its five queued jobs and the pending one.
    Each completes once as ABORTED when the reads run again, their space
    comes back in order, and the next burst starts right after the last
    aborted reservation with a fresh sequence number.
    """
    others = [4 + 9 * n for n in range(11)]
    pending, held_second = 61, 60
    channels = others + [held_second, pending]
    frame = 22 * len(channels)
    env, cfg = await start_block(dut, 49, channels, frame, layout={"comp_log2": 7}, packed=True)
    regs = env.regs
    ram = env.mem.ram
    ram.read_if.ar_channel.pause = True

    # Five bursts on eleven channels, then six on the last two, which end later
    streams = [Stream(ch, 100 + ch, [LEAD_IN + 80.0] + [SHORT_GAP + 8.0] * 4) for ch in others]
    streams.append(Stream(held_second, 160, [LEAD_IN + 80.0] + [SHORT_GAP + 8.0] * 5))
    target = Stream(pending, 161, [LEAD_IN + 130.0] + [SHORT_GAP + 8.0] * 5 + [600.0])
    created = 0
    for stream in streams:
        bursts = stream.run_model(cfg)
        created += len(bursts)
        for job in stream.jobs(bursts):
            env.scoreboard.expect(job)
    target_bursts = target.run_model(cfg)
    if len(target_bursts) != 7:
        env.error(f"the model spills {len(target_bursts)} bursts on ch {pending}, expected 7")
    target_jobs = target.jobs(target_bursts[:6], aborted=set(range(6)))
    for job in target_jobs:
        env.scoreboard.expect(job)
    created += len(target_jobs)
    dut._log.info("%d jobs are created before the reset", created)
    for stream in streams + [target]:
        env.source.add(stream.ch, stream.re, stream.im)
    env.source.start()
    env.watchdog.arm(len(target.re) * frame + 600_000)

    # Reset channel 61 once every job exists, two of them in pending slots
    while await regs.counter("JOB_CREATED") < created:
        await ClockCycles(dut.clk, 4000)
    reset_at = await reset_between_samples(env, pending)
    await ClockCycles(dut.clk, 1000)
    await expect_counters(env, {"JOB_CREATED": created, "PEND_DROP": 0, "ABORTED": 0, "JOB_DONE": 0})
    dut._log.info("ch %d reset after sample %d with its job pending, reads released", pending, reset_at)
    ram.read_if.ar_channel.pause = False

    # The burst after the reset comes from an idle channel
    after = target.run_model(cfg, start=reset_at)
    if len(after) != 1:
        env.error(f"the model spills {len(after)} bursts after the reset, expected 1")
    for job in target.jobs(after, first=6):
        env.scoreboard.expect(job)
    await drain(env, len(target.re) * frame + 800_000)
    aborted = target_jobs[5]
    if aborted.result is not None:
        dut._log.info("pending job completed as %s with sequence %d",
                      records.STATUS_NAMES.get(aborted.result["status"]), aborted.result["seq"])
    await expect_counters(env, {"ABORTED": len(target_jobs), "JOB_CREATED": created + 1, "PEND_DROP": 0,
                                "RING_FULL": 0, "JOB_DONE": created + 1})
    env.check(final=True)


# pytest entry points
TESTS = ["ring_full", "busy_channel_refused", "reset_header_in_engine", "reset_job_pending"]

test_rings, test_rings_lean = top_entries("test_rings", TESTS)
