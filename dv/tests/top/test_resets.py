"""Top-level tests of the block reset, quiesce and channel resets."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer

from model import burst, channel, frontend, records
import test_top
from test_top import BASE_PROFILE, FADE_EN, LEAD_IN, LEVEL, MAX_FREQ, Traffic, bring_up
from top_env import (
    INIT_CYCLES,
    RESET_CYCLES,
    AxiPortMonitor,
    Env,
    Job,
    cycles_ns,
    front_end_config,
    model_spills,
    now_cycles,
    macro_entries,
    top_entries,
)

FRAME = 200
ESN0_DB = 14.0
FIRST_GAP = (LEAD_IN + 64.0, LEAD_IN + 96.0)

# A reset request is issued this many cycles after a sample of its channel
# was taken, so that sample has left the intake FIFO and the next one has not
# arrived. The reset then falls between two known samples of the channel.
REQUEST_AFTER_SAMPLE = 60
REQUEST_WINDOW = (50, FRAME - 20)
SETTLE_CYCLES = 800


def settings_config():
    """The model's configuration with the front-end settings that bring_up loads."""
    return front_end_config(fade_en=FADE_EN, **getattr(test_top, "ACQ_SETTINGS", {}))


class StreamWatch:
    """The samples the source has handed over per channel, and the cycle of the latest one."""

    def __init__(self, source):
        self.source = source
        self.count = source.sent
        self.last = source.taken_at

    async def wait_count(self, ch, count):
        while self.count.get(ch, 0) < count:
            self.source.taken.clear()
            await self.source.taken.wait()


async def decode_fresh(env, cfg, profile, seed, grace):
    """Configure channels 1 and 2 again after a block reset and decode one burst on each."""
    env.regs = None
    await env.configure(cfg, {0: profile}, [1, 2])
    fresh = Traffic(env, seed)
    for ch in (1, 2):
        fresh.add(ch, profile)
    fresh.start(cfg)
    await env.wait_jobs(fresh.sample_count(1) * FRAME + grace)
    fresh.finish()


# Block reset with an access in the first cycle after it


async def reset_with_access(env, address, write=None, setup_in_reset=False, cycles=RESET_CYCLES):
    """Pulse i_rst_n and run one APB transfer and one stream sample around its end.

    The APB setup phase is the last reset cycle or the first cycle after it,
    and the sample is offered from the first cycle after it. Returns the APB
    wait states, read data and PSLVERR, and how many cycles TREADY stayed low
    after the reset.
    """
    dut = env.dut
    await env.apb.wait()
    env.source.stop()
    env.source.queues.clear()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(cycles - 1):
        await RisingEdge(dut.clk)

    # Drive the setup phase in the last reset cycle or the first one after it
    def setup():
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write is not None)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = write or 0
        dut.apb_pstrb.value = 0xF

    if setup_in_reset:
        setup()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    if setup_in_reset:
        dut.apb_penable.value = 1
    else:
        setup()
    dut.s_axis_tvalid.value = 1
    dut.s_axis_tdata.value = 0x00400040
    dut.s_axis_tuser.value = 1

    # Run the access phase and hold the sample until TREADY
    waits = 0
    data = None
    error = None
    tready_low = 0
    sample_taken = False
    in_access = setup_in_reset
    while not sample_taken or data is None:
        await ReadOnly()
        if data is None and in_access:
            if dut.apb_pready.value == 1:
                data = int(dut.apb_prdata.value)
                error = int(dut.apb_pslverr.value)
            else:
                waits += 1
        if not sample_taken:
            if dut.s_axis_tready.value == 1:
                sample_taken = True
            else:
                tready_low += 1
        if tready_low > 4 * INIT_CYCLES:
            break
        await RisingEdge(dut.clk)
        if data is not None:
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
        elif not in_access:
            dut.apb_penable.value = 1
            in_access = True
        if sample_taken:
            dut.s_axis_tvalid.value = 0
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.s_axis_tvalid.value = 0
    return waits, data, error, tready_low


async def check_after_reset(env, waits, data, error, tready_low, want_waits, want_data):
    """Check the transfers around the reset and the register reset values."""
    regs = env.regs
    await RisingEdge(env.dut.clk)
    env.dut._log.info("after reset: APB answered after %d wait states with %s, PSLVERR %s, TREADY low for "
                      "%d cycles", waits, None if data is None else hex(data), error, tready_low)
    if waits != want_waits or error != 0 or (want_data is not None and data != want_data):
        env.error(f"APB transfer across reset: {waits} wait states, data {data}, PSLVERR {error}; expected "
                  f"{want_waits} wait states" + (f" and data {want_data:#x}" if want_data is not None else ""))
    if tready_low != INIT_CYCLES:
        env.error(f"TREADY was low for {tready_low} cycles after reset, expected {INIT_CYCLES}")

    # Compare registers with their reset values, the front-end ones from the model
    reset_cfg = frontend.reset_config(fade_en=FADE_EN)
    want = {
        "CTRL": 0,
        "COMP_HEAD": 0,
        "COMP_TAIL": 0,
        "RING_SIZE": 1,
        "COMP_LOG2": 1,
        "OUT_ERR_IDX": 0,
        "ACQ_THR": reset_cfg.acq_thr,
        "NOISE_SHIFT": reset_cfg.noise_shift,
        "DOPPLER_RATE_MAX": reset_cfg.doppler_rate_max,
        "SNR_SHIFT": reset_cfg.snr_shift,
        "LLR_SCALE_MAX": reset_cfg.llr_scale_max,
    }
    for name, value in want.items():
        seen = await regs.read(name)
        if seen != value:
            env.error(f"{name} reads {seen:#x} after reset, expected {value:#x}")
    for index in range(4):
        for name in ("CH_ENABLE", "PROF_HOLD"):
            seen = await regs.read(name, index)
            if seen:
                env.error(f"{name}[{index}] reads {seen:#x} after reset, expected 0")
    for index in range(13):
        seen = await regs.read("CNT_EVT", index)
        if seen:
            env.error(f"CNT_EVT[{index}] reads {seen} after reset, expected 0")
    status = await regs.read("STATUS")
    if status != regs.const("STATUS_INIT_DONE"):
        env.error(f"STATUS reads {status:#x} after initialization, expected only INIT_DONE")


# Channel resets at chosen points


class ResetPlan:
    """One channel's two bursts, the reset between them, and the model's view of both halves."""

    def __init__(self, name, ch, seed, kind, lead_extra=0, second_gap=(LEAD_IN + 180.0, LEAD_IN + 220.0)):
        self.name = name
        self.ch = ch
        self.kind = kind
        rng = np.random.default_rng(seed)
        self.parts = []
        self.infos = []
        for gap in ((FIRST_GAP[0] + lead_extra, FIRST_GAP[1] + lead_extra), second_gap):
            bits = rng.integers(0, 2, BASE_PROFILE.k)
            bst = burst.build_burst(bits, BASE_PROFILE)
            impairments = channel.random_impairments(rng, max_freq=MAX_FREQ, delay_range=gap, esn0_db=ESN0_DB)
            length = int(np.ceil(impairments.delay)) + 2 * len(bst.alpha) + 8
            self.parts.append(channel.received_iq(bst, length, impairments, rng, LEVEL))
            self.infos.append(bits)
        self.re = np.concatenate([part[0] for part in self.parts])
        self.im = np.concatenate([part[1] for part in self.parts])
        self.first_end = len(self.parts[0][0])
        self.first = None
        self.first_last = None
        self.reset_at = None
        self.resume_at = None
        self.job = None

    def model_first(self, cfg):
        """The first burst as the model spills it without a reset, and the index of its last sample."""
        run = frontend.run_channel(self.ch, list(zip(self.re[:self.first_end].astype(int),
                                                     self.im[:self.first_end].astype(int))), cfg)
        assert len(run.bursts) == 1, f"{self.name}: the model spills {len(run.bursts)} first bursts"
        spilled = run.bursts[0]
        self.first = (bytes(spilled.header), [int(v) for v in spilled.llrs])
        self.first_last = spilled.last_sample
        self.detect = spilled.detect_sample
        return self.first

    def model_second(self, cfg):
        """The model's bursts from the first sample after the reset, with the channel back at idle."""
        if self.kind == "none":
            return model_spills(cfg, self.ch, self.re, self.im)[1:]
        start = self.resume_at if self.resume_at is not None else self.reset_at
        return model_spills(cfg, self.ch, self.re[start:], self.im[start:])


async def request(env, watch, ch, action, enabled):
    """Issue a channel reset, or an enable change, between two samples of the channel."""
    regs = env.regs
    await RisingEdge(env.dut.clk)
    if now_cycles() - watch.last.get(ch, 0) > REQUEST_WINDOW[1] - 20:
        await watch.wait_count(ch, watch.count.get(ch, 0) + 1)
        await RisingEdge(env.dut.clk)
    wait = watch.last.get(ch, 0) + REQUEST_AFTER_SAMPLE - now_cycles()
    if wait > 0:
        await ClockCycles(env.dut.clk, wait)
    if action == "reset":
        await regs.reset_channel(ch)
    else:
        if action == "disable":
            enabled.discard(ch)
        else:
            enabled.add(ch)
        word = sum(1 << (other % 32) for other in enabled if other // 32 == ch // 32)
        await regs.write("CH_ENABLE", word, ch // 32)
    since = now_cycles() - watch.last.get(ch, 0)
    if not REQUEST_WINDOW[0] <= since <= REQUEST_WINDOW[1]:
        env.error(f"ch {ch}: {action} issued {since} cycles after its latest sample, outside "
                  f"{REQUEST_WINDOW}, so the reset point is not known")
    return watch.count.get(ch, 0)


def collect_errors(env):
    """Defer every mismatch to the end of the test, so one run shows all of them."""
    report = env.error
    env.error = lambda message, defer=False: report(message, defer=True)


async def reset_between(env, watch, plan, index, action, enabled):
    """Reset plan's channel after its sample index - 1 and before sample index."""
    await watch.wait_count(plan.ch, index)
    return await request(env, watch, plan.ch, action, enabled)


def header_writes(env, ch):
    """Addresses of the writes that land on the first header unit of channel ch."""
    base = env.scoreboard.ring_base(ch)
    seen = []
    env.mem.write_listeners.append(lambda address, data: seen.append(address) if address == base else None)
    return seen


async def run_plans(env, cfg, plans, scenario):
    """Send every plan's stream, run each plan's scenario, then expect its second burst."""
    watch = StreamWatch(env.source)
    enabled = {plan.ch for plan in plans}
    for plan in plans:
        plan.first_header_writes = header_writes(env, plan.ch)
        env.source.add(plan.ch, plan.re, plan.im)
    env.source.start()
    longest = max(len(plan.re) for plan in plans)
    env.watchdog.arm(longest * FRAME + 400_000)

    async def one(plan):
        await scenario(plan, watch, enabled)
        await Timer(cycles_ns(SETTLE_CYCLES), "ns")
        plan.headers_written = len(plan.first_header_writes)
        spills = plan.model_second(cfg)
        if len(spills) != 1:
            env.error(f"{plan.name}: the model spills {len(spills)} bursts after the reset at sample "
                      f"{plan.reset_at}, expected 1", defer=True)
        for spill in spills:
            env.scoreboard.expect(Job(plan.ch, BASE_PROFILE, info=plan.infos[1], spill=spill,
                                      require=records.STATUS_OK))
        env.dut._log.info("%s: ch %d reset after sample %s (first burst ends at %s), resumed at %s", plan.name,
                          plan.ch, plan.reset_at, plan.first_last, plan.resume_at)

    tasks = [cocotb.start_soon(one(plan)) for plan in plans]
    for task in tasks:
        await task
    await drain(env, longest * FRAME + 300_000)


async def drain(env, max_cycles, poll_cycles=2000):
    """Wait for every expected job like Env.wait_jobs, but leave the final verdict to the test."""
    waited = 0
    while env.scoreboard.outstanding() or env.source.pending():
        if env.errors or waited >= max_cycles:
            env.error(f"stopped waiting after {waited} cycles ({env.summary()})")
            return
        await Timer(cycles_ns(poll_cycles), "ns")
        waited += poll_cycles
    await Timer(cycles_ns(4 * poll_cycles), "ns")
    env.scoreboard.final_check()


async def check_abort_counters(env, plans, created):
    regs = env.regs
    await RisingEdge(env.dut.clk)
    aborted = sum(1 for plan in plans if plan.job is not None and plan.job.status == records.STATUS_ABORTED)
    seen_aborted = await regs.counter("ABORTED")
    seen_created = await regs.counter("JOB_CREATED")
    ring_full = await regs.counter("RING_FULL")
    pend_drop = await regs.counter("PEND_DROP")
    status = await regs.read("INT_STATUS")
    env.dut._log.info("CNT_ABORTED %d (expected %d), CNT_JOB_CREATED %d (expected %d), INT_STATUS %#x",
                      seen_aborted, aborted, seen_created, created, status)
    if seen_aborted != aborted or seen_created != created or ring_full or pend_drop:
        env.error(f"counters aborted {seen_aborted}, created {seen_created}, ring full {ring_full}, pending drops "
                  f"{pend_drop}; expected {aborted}, {created}, 0 and 0")
    if aborted and not status & regs.const("INT_JOB_ABORTED"):
        env.error("INT_STATUS.JOB_ABORTED is clear after aborts")
    for plan in plans:
        if plan.job is not None and plan.job.result is not None:
            seq = plan.job.result["seq"]
            want = records.parse_header(plan.first[0])["seq"]
            env.dut._log.info("%s: first burst completed as %s with sequence number %d", plan.name,
                              records.STATUS_NAMES.get(plan.job.result["status"]), seq)
            if seq != want:
                env.error(f"{plan.name}: sequence number {seq}, the burst's header has {want}")


@cocotb.test()
async def channel_reset_in_burst(dut):
    """Channel resets and enable changes in mid-burst and around the burst's last symbol (R11, S6).

    Each reset is issued 60 cycles after a sample of its channel was taken,
    found by watching the stream, so it falls between two known samples. The
    model's last-sample index of the burst gives the two points around the
    end, and the AXI write of the burst's last spill half gives the third.
    """
    plans = [
        ResetPlan("reset mid-burst", 6, 50, "reset"),
        ResetPlan("enable change mid-burst", 22, 51, "disable"),
        ResetPlan("reset before the last sample", 38, 52, "reset"),
        ResetPlan("enable change after the last sample", 54, 53, "disable"),
        ResetPlan("reset at the last spill write", 70, 54, "reset"),
    ]
    channels = [plan.ch for plan in plans]
    env, cfg = await bring_up(dut, 50, {0: BASE_PROFILE}, channels, frame_cycles=FRAME)
    collect_errors(env)
    created = 0
    for plan in plans:
        plan.model_first(cfg)

    # Jobs of the first bursts that are created and then aborted
    for plan in plans[3:]:
        plan.job = env.scoreboard.expect(Job(plan.ch, BASE_PROFILE, spill=plan.first,
                                             status=records.STATUS_ABORTED))
        created += 1

    # Last spill half: symbols 16j to S - 1 at unit 1 + j // 2, byte 16 for odd j
    last_half = (BASE_PROFILE.num_syms - 1) // 16
    last_write = env.scoreboard.ring_base(70) + 32 * (1 + last_half // 2) + 16 * (last_half % 2)
    spilled_last = Event()
    env.mem.write_listeners.append(lambda address, data: spilled_last.set() if address == last_write else None)

    async def scenario(plan, watch, enabled):
        if plan.name == "reset mid-burst":
            plan.reset_at = await reset_between(env, watch, plan, plan.detect + 150, "reset", enabled)
        elif plan.name == "enable change mid-burst":
            plan.reset_at = await reset_between(env, watch, plan, plan.detect + 150, "disable", enabled)
            plan.resume_at = await reset_between(env, watch, plan, plan.reset_at + 40, "enable", enabled)
        elif plan.name == "reset before the last sample":
            plan.reset_at = await reset_between(env, watch, plan, plan.first_last, "reset", enabled)
        elif plan.name == "enable change after the last sample":
            plan.reset_at = await reset_between(env, watch, plan, plan.first_last + 1, "disable", enabled)
            plan.resume_at = await reset_between(env, watch, plan, plan.reset_at + 40, "enable", enabled)
        else:
            await spilled_last.wait()
            plan.reset_at = await request(env, watch, plan.ch, "reset", enabled)
            if plan.reset_at != plan.first_last + 1:
                env.error(f"{plan.name}: the last spill write came after sample {plan.reset_at}, expected "
                          f"{plan.first_last + 1}")

    await run_plans(env, cfg, plans, scenario)
    created += len(plans)

    # An abandoned burst writes no header, so the second burst takes its place
    for plan in plans:
        want = 0 if plan in plans[:3] else 1
        if plan.headers_written != want:
            env.error(f"{plan.name}: {plan.headers_written} header writes at ring unit 0 by the reset, "
                      f"expected {want}")
    await check_abort_counters(env, plans, created)
    env.check(final=True)


@cocotb.test()
async def channel_reset_in_decoder(dut):
    """Channel resets and enable changes while the channel's job waits for its write responses, is queued,
    is being fetched or is being decoded (R10, R11, S6).

    The points are found on the AXI port: the write of the job's header
    (responses then held), the read of another channel's header (read data
    then held, so that fetch holds the fetch stage and the job stays
    queued), the read of the job's header (read data then held), and the read
    of the job's last fetch burst (decoding then starts). The points are
    taken from the memory model as the first beat of each transfer is
    served. The pending slot
    needs a full queue of 64 entries and is covered by the spill unit tests.
    """
    plans = [
        ResetPlan("enable change awaiting write responses", 7, 60, "disable"),
        ResetPlan("queued behind another fetch", 39, 61, "none", lead_extra=25),
        ResetPlan("reset while queued", 40, 62, "reset", lead_extra=28),
        ResetPlan("enable change while fetching", 71, 63, "disable", lead_extra=53),
        ResetPlan("reset while decoding", 103, 64, "reset", lead_extra=78),
    ]
    channels = [plan.ch for plan in plans]
    env, cfg = await bring_up(dut, 60, {0: BASE_PROFILE}, channels, frame_cycles=FRAME)
    collect_errors(env)
    ram = env.mem.ram
    base = env.scoreboard.ring_base
    created = 0
    for plan in plans:
        plan.model_first(cfg)
        status = None if plan.kind == "none" else records.STATUS_ABORTED
        plan.job = env.scoreboard.expect(Job(plan.ch, BASE_PROFILE, info=plan.infos[0], spill=plan.first,
                                             status=status, require=records.STATUS_OK))
        created += 1

    # Watch the header writes and the fetch reads of every first burst in the memory model
    events = {name: Event() for name in ("w_header", "q_fetch", "q_header", "f_header", "d_last")}
    second_read = base(103) + 16 * 8

    def on_write(address, data):
        if address == base(7) and not events["w_header"].is_set():
            ram.write_if.b_channel.pause = True
            events["w_header"].set()
        elif address == base(40):
            events["q_header"].set()

    def on_read(address, length):
        if address == base(39) and not events["q_fetch"].is_set():
            ram.read_if.r_channel.pause = True
            events["q_fetch"].set()
        elif address == base(71) and not events["f_header"].is_set():
            ram.read_if.r_channel.pause = True
            events["f_header"].set()
        elif address == second_read:
            events["d_last"].set()

    env.mem.write_listeners.append(on_write)
    env.mem.read_listeners.append(on_read)

    async def hold_then_release(plan, watch, enabled, action, release):
        plan.reset_at = await request(env, watch, plan.ch, action, enabled)
        await Timer(cycles_ns(SETTLE_CYCLES), "ns")
        release()
        if action == "disable":
            plan.resume_at = await reset_between(env, watch, plan, plan.reset_at + 20, "enable", enabled)

    async def scenario(plan, watch, enabled):
        if plan.ch == 7:
            await events["w_header"].wait()
            await hold_then_release(plan, watch, enabled, "disable",
                                    lambda: setattr(ram.write_if.b_channel, "pause", False))
        elif plan.ch == 39:
            await events["q_fetch"].wait()
        elif plan.ch == 40:
            await events["q_header"].wait()
            await Timer(cycles_ns(400), "ns")
            if not events["q_fetch"].is_set():
                env.error("the queued job's channel wrote its header before the other fetch was held")
            await hold_then_release(plan, watch, enabled, "reset",
                                    lambda: setattr(ram.read_if.r_channel, "pause", False))
        elif plan.ch == 71:
            await events["f_header"].wait()
            await hold_then_release(plan, watch, enabled, "disable",
                                    lambda: setattr(ram.read_if.r_channel, "pause", False))
        else:
            await events["d_last"].wait()
            await Timer(cycles_ns(300), "ns")
            plan.reset_at = await request(env, watch, plan.ch, "reset", enabled)

    await run_plans(env, cfg, plans, scenario)
    created += len(plans)
    await check_abort_counters(env, plans, created)
    env.check(final=True)


@cocotb.test()
async def reset_mid_traffic_first_cycle(dut):
    """i_rst_n in mid-traffic with the memory reset too, then an APB write and a sample in the first cycle
    after it (R13)."""
    profile = BASE_PROFILE
    env, cfg = await bring_up(dut, 70, {0: profile}, [1, 2], frame_cycles=FRAME, backpressure=True)
    env.monitor = AxiPortMonitor(env)
    traffic = Traffic(env, 70)
    for ch in (1, 2):
        traffic.add(ch, profile)
    traffic.start(cfg)
    while env.source.sent.get(1, 0) < 2 * (burst.PREAMBLE_LEN + profile.lead_len) + 120 + LEAD_IN:
        await Timer(cycles_ns(4000), "ns")
        env.check()
    dut._log.info("reset with %d writes and %d read beats outstanding", *env.monitor.outstanding())

    # Reset the block and the memory, then write INT_ENABLE in the first cycle after it
    enable_bits = env.regs.const("INT_JOB_DONE") | env.regs.const("INT_JOB_ABORTED")
    result = await reset_with_access(env, env.regs.addr("INT_ENABLE"), write=enable_bits)
    env.monitor.clear()
    env.mem.clear_backpressure()
    env.scoreboard.reset()
    traffic.jobs.clear()
    await check_after_reset(env, *result, want_waits=0, want_data=None)
    seen = await env.regs.read("INT_ENABLE")
    if seen != enable_bits:
        env.error(f"INT_ENABLE written in the first cycle after reset reads {seen:#x}, expected {enable_bits:#x}")

    # Bring the block up again and decode fresh bursts
    await decode_fresh(env, cfg, profile, 71, 200_000)
    env.check(final=True)


@cocotb.test()
async def quiesce_then_block_reset(dut):
    """CTRL.QUIESCE in mid-traffic, STATUS.IDLE, then i_rst_n of the block alone with the memory kept running
    and an APB read and a sample in the first cycle after it, then a resume (R13).

    QUIESCE is written in the cycle after the first read address of a fetch
    is taken, so reads are outstanding. The memory model stalls every
    channel at random until after the reset, and the handshake monitor
    fails the test on any write response or read beat that no request of
    the block waits for.
    """
    profile = BASE_PROFILE
    env = Env(dut, 80, frame_cycles=FRAME, follow_reset=False)
    env.mem.set_backpressure(80)
    env.monitor = AxiPortMonitor(env)
    await env.reset()
    await env.wait_ready()
    cfg = settings_config()
    await env.configure(cfg, {0: profile}, [1, 2])
    regs = env.regs

    # Two bursts on channel 1 and one on channel 2, which starts later
    traffic = Traffic(env, 80)
    traffic.add(1, profile, count=2, gap=(160.0, 200.0))
    traffic.add(2, profile, gap=(300.0, 340.0))
    traffic.start(cfg)

    # Quiesce as the fetch of channel 1's first job starts, with its reads outstanding
    fetch = Event()
    header = env.scoreboard.ring_base(1)
    env.monitor.listeners["ar"].append(lambda address, beats: fetch.set() if address == header else None)
    await fetch.wait()
    await RisingEdge(dut.clk)
    done_before = env.scoreboard.count
    dut._log.info("quiesce with %d completions, %d writes and %d read beats outstanding", done_before,
                  *env.monitor.outstanding())

    # Quiesce and wait for idle
    await regs.write("CTRL", regs.const("CTRL_ENABLE") | regs.const("CTRL_QUIESCE"))
    idle = False
    for poll in range(2000):
        status = await regs.read("STATUS")
        if dut.s_axis_tready.value != 0:
            env.error("TREADY is high while CTRL.QUIESCE is set")
        if status & regs.const("STATUS_IDLE"):
            idle = True
            break
        await ClockCycles(dut.clk, 100)
    writes, beats = env.monitor.outstanding()
    dut._log.info("STATUS.IDLE after %d polls with %d writes and %d read beats outstanding, %d completions",
                  poll, writes, beats, env.scoreboard.count)
    if not idle or writes or beats:
        env.error(f"STATUS.IDLE {idle} with {writes} writes and {beats} read beats outstanding")
    for name in ("awvalid", "wvalid", "arvalid"):
        if getattr(dut, f"m_axi_{name}").value != 0:
            env.error(f"{name} is high while STATUS.IDLE is set")

    # Reset the block alone and read ID in the first cycle after it
    await Timer(cycles_ns(200), "ns")
    result = await reset_with_access(env, regs.addr("ID"))
    lost = env.scoreboard.outstanding()
    env.scoreboard.reset()
    traffic.jobs.clear()
    await check_after_reset(env, *result, want_waits=0, want_data=regs.const("ID_VALUE"))
    dut._log.info("%d jobs were lost with the reset, %d completed before it", lost, done_before)

    # Leave the memory stalls running for a while to catch stale responses
    await Timer(cycles_ns(2000), "ns")
    writes, beats = env.monitor.outstanding()
    if writes or beats:
        env.error(f"{writes} writes and {beats} read beats outstanding after the block reset")
    env.mem.clear_backpressure()

    # Resume with fresh bursts, which must start at ring unit 0 and completion slot 0
    await decode_fresh(env, cfg, profile, 81, 300_000)
    env.check(final=True)


@cocotb.test()
async def apb_setup_in_reset(dut):
    """An APB read whose setup phase falls in the last reset cycle gets one wait state (R13)."""
    env = Env(dut, 90, frame_cycles=FRAME)
    env.monitor = AxiPortMonitor(env)
    await env.reset()
    await env.wait_ready()
    from regmap import Registers

    env.regs = Registers(env.apb, dut)
    result = await reset_with_access(env, env.regs.addr("ID"), setup_in_reset=True)
    await check_after_reset(env, *result, want_waits=1, want_data=env.regs.const("ID_VALUE"))
    env.check(final=True)


# Profile commits at the edges of bursts


def fixed_delay_burst(seed, profile, delay):
    """One burst after exactly delay samples of noise, and its guard."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, profile.k)
    bst = burst.build_burst(bits, profile)
    impairments = channel.random_impairments(rng, max_freq=MAX_FREQ, delay_range=(delay, delay), esn0_db=ESN0_DB)
    length = int(np.ceil(impairments.delay)) + 2 * len(bst.alpha) + 8
    re_samples, im_samples = channel.received_iq(bst, length, impairments, rng, LEVEL)
    return bits, re_samples, im_samples


def model_run(cfg, ch, samples):
    run = frontend.run_channel(ch, list(zip(samples[1].astype(int), samples[2].astype(int))), cfg)
    assert len(run.bursts) == 1, f"ch {ch}: the model spills {len(run.bursts)} bursts"
    spilled = run.bursts[0]
    return spilled, (bytes(spilled.header), [int(v) for v in spilled.llrs])


async def timed_commit(env, index, profile=None):
    """Commit the shadow (written first if a profile is given) and poll for the result.

    Returns the result, the cycle of the COMMIT write and the cycle at which
    the result was first seen, a few cycles after it appeared.
    """
    regs = env.regs
    await RisingEdge(env.dut.clk)
    if profile is not None:
        shadow = regs.const("REG_PROF_SHADOW")
        for offset, word in regs.profile_words(profile).items():
            await regs.write_addr(shadow + offset, word)
    start = now_cycles()
    await regs.write("COMMIT", index)
    while True:
        status = await regs.read("STATUS")
        result = (status & regs.const("STATUS_COMMIT_RESULT_MASK")) >> regs.const("STATUS_COMMIT_RESULT_SHIFT")
        if not status & regs.const("STATUS_COMMIT_PENDING") and result != regs.const("COMMIT_NONE"):
            return result, start, now_cycles()
        if now_cycles() - start > 20_000:
            raise AssertionError(f"commit of profile {index} still pending after 20,000 cycles")


def holders(word, index):
    """Holder counts of the two copies of profile index from its PROF_HOLD word."""
    shift = 16 * (index % 2)
    return (word >> shift) & 0xFF, (word >> (shift + 8)) & 0xFF


# The acquisition slot of a sample starts between 20 and 60 cycles after the
# stream takes it, and the commit latency is measured only to the polling
# granularity. The flip is therefore placed well clear of that window on
# either side of the detection sample.
FLIP_BEFORE = -120
FLIP_AFTER = 160


async def commit_at_burst_edges(dut, flip_offset):
    """Commit a new copy of profile 1 with its flip flip_offset cycles from the
    cycle in which the stream takes the sample that ends one burst of the
    profile and is the detection sample of another.
    """
    old = burst.with_profile(BASE_PROFILE, iter_limit=6)
    new = burst.with_profile(BASE_PROFILE, gen0=0o31, gen1=0o27, f1=13, f2=126, iter_limit=5)
    newer = burst.with_profile(BASE_PROFILE, f1=25, f2=84, iter_limit=7)
    ending, detected = 12, 13

    # A flip before the detection gives the new copy 1, a flip after it the old copy 0
    before = flip_offset < 0
    captured, held = (new, 1) if before else (old, 0)
    dut._log.info("the detected burst must capture the %s copy %d", "new" if before else "old", held)
    env, cfg = await bring_up(dut, 85, {1: old}, [ending, detected], frame_cycles=FRAME,
                              ch_profile={ending: 1, detected: 1})
    env.monitor = AxiPortMonitor(env)
    regs = env.regs
    watch = StreamWatch(env.source)

    # Place the second burst's detection on the first burst's last sample, coded for the copy it must capture
    first = fixed_delay_burst(85, old, 350.0)
    first_spill, first_expect = model_run(cfg, ending, first)
    delay = 350.0
    for _ in range(3):
        second = fixed_delay_burst(86, captured, delay)
        second_spill, _ = model_run(cfg, detected, second)
        shift = first_spill.last_sample - second_spill.detect_sample
        if shift == 0:
            break
        delay += shift
    dut._log.info("first burst ends with sample %d, second burst detected at sample %d",
                  first_spill.last_sample, second_spill.detect_sample)
    if first_spill.last_sample != second_spill.detect_sample:
        env.error(f"could not place the detection (sample {second_spill.detect_sample}) "
                  f"on the last sample of the first burst ({first_spill.last_sample})")
    env.scoreboard.expect(Job(ending, old, info=first[0], spill=first_expect, require=records.STATUS_OK))

    # Measure the commit latency, which also leaves both copies of profile 1 at the old values
    result, start, seen = await timed_commit(env, 1, old)
    latency = seen - start
    dut._log.info("commit latency at most %d cycles (result %d)", latency, result)
    if result != regs.const("COMMIT_DONE"):
        env.error(f"commit of the old profile gave {result}, expected COMMIT_DONE")
    shadow = regs.const("REG_PROF_SHADOW")
    for offset, word in regs.profile_words(new).items():
        await regs.write_addr(shadow + offset, word)

    # Send both channels and time the commit so that its flip lands at the chosen offset
    env.source.add(ending, first[1], first[2])
    env.source.add(detected, second[1], second[2])
    env.source.start()
    env.watchdog.arm(len(second[1]) * FRAME + 400_000)
    target = second_spill.detect_sample
    lead = (latency - min(flip_offset, 0)) // FRAME + 2
    await watch.wait_count(detected, target - lead)
    taken_at = watch.last[detected] + (target - watch.count[detected] + 1) * FRAME
    await ClockCycles(dut.clk, max(1, taken_at + flip_offset - latency - now_cycles()))
    result, start, flipped = await timed_commit(env, 1)
    await watch.wait_count(detected, target + 1)
    taken = watch.last[detected] - (watch.count[detected] - target - 1) * FRAME
    dut._log.info("commit written %d cycles and result seen %d cycles from the detection sample, result %d",
                  start - taken, flipped - taken, result)
    if result != regs.const("COMMIT_DONE"):
        env.error(f"commit during the first burst gave {result}, expected COMMIT_DONE into the free copy")

    # The flip is at most the measured latency after the write, and the slot
    # of the detection sample lies 20 to 60 cycles after the stream took it
    flip_latest = start + latency - taken
    flip_earliest = start + latency - 40 - taken
    if flip_offset < 0 and flip_latest >= 0:
        env.error(f"flip up to {flip_latest} cycles after the detection sample, meant to be before it")
    if flip_offset > 0 and flip_earliest <= 80:
        env.error(f"flip from {flip_earliest} cycles after the detection sample, meant to be after its slot")

    # Only the detected burst holds a copy once the ending burst has given its copy back
    await ClockCycles(dut.clk, 4000)
    counts = holders(await regs.read("PROF_HOLD", 0), 1)
    want_counts = (0, 1) if held else (1, 0)
    dut._log.info("holders of profile 1 copies: %s, expected %s", counts, want_counts)
    if tuple(counts) != want_counts:
        env.error(f"profile 1 holder counts {counts}, expected {want_counts}")

    # The next commit targets copy 0, which is free only if the burst took copy 1
    result, _, _ = await timed_commit(env, 1, newer)
    want = regs.const("COMMIT_DONE") if before else regs.const("COMMIT_BUSY")
    dut._log.info("commit while the detected burst is in flight: result %d, expected %d", result, want)
    if result != want:
        env.error(f"commit into copy 0 with the detected burst on copy {held} gave {result}, expected {want}")

    # The detected burst must decode as the model does with that copy, and only that copy passes its CRC
    cfg.prof[1] = [captured, captured]
    _, second_expect = model_run(cfg, detected, second)
    env.scoreboard.expect(Job(detected, captured, info=second[0], spill=second_expect, require=records.STATUS_OK))
    await env.wait_jobs(len(second[1]) * FRAME + 300_000)
    for index in range(4):
        word = await regs.read("PROF_HOLD", index)
        if word:
            env.error(f"PROF_HOLD[{index}] is {word:#x} after every burst ended")
    env.check(final=True)


@cocotb.test()
async def profile_commit_before_detection(dut):
    """A commit whose flip lands before the detection sample gives the detected burst the new copy (R8)."""
    await commit_at_burst_edges(dut, FLIP_BEFORE)


@cocotb.test()
async def profile_commit_after_detection(dut):
    """A commit whose flip lands after the detection slot leaves the old copy to the detected burst,
    and a later commit into that copy is refused (R8)."""
    await commit_at_burst_edges(dut, FLIP_AFTER)


# pytest entry points
TESTS = [
    "channel_reset_in_burst",
    "channel_reset_in_decoder",
    "reset_mid_traffic_first_cycle",
    "quiesce_then_block_reset",
    "apb_setup_in_reset",
    "profile_commit_before_detection",
    "profile_commit_after_detection",
]


test_resets, test_resets_lean = top_entries("test_resets", TESTS)
test_resets_macros = macro_entries("test_resets", ["channel_reset_in_decoder"])
