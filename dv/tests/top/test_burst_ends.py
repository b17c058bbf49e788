"""Top-level tests of burst ends that outpace the write responses."""

import cocotb
from cocotb.triggers import ClockCycles

from model import records
from test_resets import StreamWatch, drain
from test_rings import Stream, expect_counters, half_address, start_block
from test_top import LEAD_IN, profile_with
from top_env import STIMULUS, AxiPortMonitor, ResponseTimer, now_cycles, top_entries

CHANNELS = [5, 21, 37, 53, 69, 85, 101, 117]
PROFILE = profile_with()
ESN0_DB = 30.0
STREAM_SEED = 70
FIRST_DELAY = LEAD_IN + 80.0

# Each channel takes one sample every 200 cycles, the channels 20 cycles
# apart, so samples of one index enter the front end in consecutive slots and
# the stream keeps to the pacing rule. The source's wait before each sample
# ends one cycle early, so it is given a step of 21 cycles and a frame of 208.
FRAME = 208
SOURCE_STEP = 21
SAMPLE_GAP = 20

# Six channels beside the eight take the slots after them, so the frame grows
# to 14 samples of 26 cycles and the stream keeps to the pacing rule.
RESET_CHANNELS = [120, 121, 122, 123, 124, 125]
RESULT_FRAME = 364
RESET_DELAY = FIRST_DELAY - 40.0
EARLIER_BY = 24

# Responses at the latency bound, addresses and last beats at the edge of theirs
EDGE_LATENCY = 160
ADDRESS_WAIT = 3

# Fetch reads run again when the eight channels are this many samples from their last symbols
RELEASE_SAMPLES = 2


def aligned_streams(env, cfg):
    """One burst per channel, each delayed so that the model ends them all at the same sample index."""
    streams = []
    target = None
    for ch in CHANNELS:
        delay = FIRST_DELAY
        for _ in range(4):
            stream = Stream(ch, STREAM_SEED + ch, [delay], profile=PROFILE, esn0_db=ESN0_DB)
            bursts = stream.run_model(cfg)
            if len(bursts) != 1:
                env.error(f"{STIMULUS}ch {ch}: the model spills {len(bursts)} bursts, expected 1")
                break
            if target is None:
                target = bursts[0].last_sample
            shift = target - bursts[0].last_sample
            if shift == 0:
                break
            delay += shift
        streams.append((stream, bursts))
    return streams, target


async def last_symbol_cycles(env, last):
    """Cycle at which each channel's sample `last` is taken, in channel order."""
    watch = StreamWatch(env.source)
    cycles = []
    for ch in CHANNELS:
        await watch.wait_count(ch, last + 1)
        cycles.append(env.source.taken_at[ch])
    return cycles


def check_write_timing(env, monitor, timer, latency, stalled):
    """Fail unless every write response came `latency` cycles after its write, with the stalls asked for."""
    log = env.dut._log
    latencies = timer.latencies()
    log.info("%d writes, %d responses %s to %s cycles after their last data beat, %d of them timed from a late "
             "address", monitor.count["aw"], len(latencies), min(latencies, default=None),
             max(latencies, default=None), timer.late_addresses(latency))
    log.info("AW waited %d cycles over %d addresses, W %d cycles over %d beats", timer.waits["aw"],
             timer.transfers["aw"], timer.waits["w"], timer.transfers["w"])
    if not latencies or len(latencies) != monitor.count["aw"]:
        env.error(f"{len(latencies)} write responses timed for {monitor.count['aw']} writes")
    for message in timer.mismatches(latency)[:8]:
        env.error(f"write response latency not applied: {message}")

    # Check the ready pattern of the write address and data channels
    if stalled:
        for name in ("aw", "w"):
            if timer.waits[name] < timer.transfers[name]:
                env.error(f"{name.upper()} transfers waited {timer.waits[name]} cycles in all, "
                          f"less than one a transfer, so the stalls were not applied")
    elif timer.waits["aw"] or timer.waits["w"]:
        env.error(f"AW or W waited for ready ({timer.waits}), expected ready in every cycle")


def queue_aligned_bursts(env, cfg):
    """Expect and send one burst per channel of CHANNELS, all ending at the same sample index."""
    streams, last = aligned_streams(env, cfg)
    jobs = []
    for stream, bursts in streams:
        for job in stream.jobs(bursts):
            job.require = records.STATUS_OK
            env.scoreboard.expect(job)
            jobs.append(job)
        env.source.add(stream.ch, stream.re, stream.im)
    ends = [bursts[0].last_sample for _, bursts in streams if bursts]
    if len(ends) != len(CHANNELS) or set(ends) != {last}:
        env.error(f"{STIMULUS}the model's bursts end at samples {ends}, not at one index on every channel")
    env.dut._log.info("%d bursts of %d symbols end with sample %s of their channels", len(jobs), PROFILE.num_syms,
                      last)
    longest = max(len(stream.re) for stream, _ in streams)
    return jobs, last, longest


async def check_consecutive_slots(env, last):
    """Fail unless the samples with the last symbols enter the front end in consecutive slots."""
    cycles = await last_symbol_cycles(env, last)
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    env.dut._log.info("samples with the last symbols taken in cycles %s", cycles)
    if any(gap != SAMPLE_GAP for gap in gaps) or env.source.stall_cycles:
        env.error(f"{STIMULUS}samples with the last symbols taken {gaps} cycles apart with "
                  f"{env.source.stall_cycles} stalls, expected {SAMPLE_GAP} and none")
    return cycles


def check_decoded(env, jobs):
    """Every one of the aligned bursts must decode with status OK and a spill equal to the model's."""
    log = env.dut._log
    for job in jobs:
        status = None if job.result is None else job.result["status"]
        name = "no completion" if status is None else records.STATUS_NAMES.get(status, status)
        log.info("ch %d: %s", job.ch, name)
        if status != records.STATUS_OK:
            env.error(f"ch {job.ch}: burst completed with {name}, expected OK")
    scoreboard = env.scoreboard
    log.info("%d spills and %d results compared with the model", scoreboard.spill_checked,
             scoreboard.decode_checked)
    if scoreboard.spill_checked != len(jobs):
        env.error(f"{scoreboard.spill_checked} of {len(jobs)} spilled headers and symbol areas compared")


async def run_burst_ends(dut, seed, latency, ready_probability=None):
    """End a K = 64 burst on each of eight channels in eight consecutive slots and decode every one."""
    env, cfg = await start_block(dut, seed, CHANNELS, FRAME, packed=True, step=SOURCE_STEP)
    env.mem.set_response_latency(latency)
    if ready_probability is not None:
        env.mem.set_backpressure(seed, ready_probability, channels=("aw", "w"))
    monitor = AxiPortMonitor(env)
    timer = ResponseTimer(monitor)
    dut._log.info("write responses %d cycles after the last beat, AWREADY and WREADY high in %s of the cycles",
                  latency, "all" if ready_probability is None else f"{ready_probability:.0%}")

    jobs, last, longest = queue_aligned_bursts(env, cfg)
    env.source.start()
    env.watchdog.arm(longest * FRAME + 400_000)
    await check_consecutive_slots(env, last)
    await drain(env, longest * FRAME + 300_000)

    check_decoded(env, jobs)
    await expect_counters(env, {"SPILL_ERR": 0, "JOB_DONE": len(CHANNELS), "RING_FULL": 0, "PEND_DROP": 0})
    check_write_timing(env, monitor, timer, latency, ready_probability is not None)
    env.check(final=True)


@cocotb.test()
async def late_responses(dut):
    """Eight burst ends in consecutive slots with every write response 100 cycles after its last data beat.

    AWREADY and WREADY are high in every cycle, and reads run without stalls.
    """
    await run_burst_ends(dut, 81, latency=100)


@cocotb.test()
async def slow_handshakes(dut):
    """The same burst ends with AWREADY and WREADY each high in 30 % of the cycles at random and every
    write response 20 cycles after its last data beat. Reads run without stalls.
    """
    await run_burst_ends(dut, 82, latency=20, ready_probability=0.3)


def last_writes_window(env, timer):
    """First offer of a last half and last header response of the aligned bursts, in cycles."""
    scoreboard = env.scoreboard
    halves = -(-PROFILE.num_syms // 16)
    last_halves = {half_address(env, ch, 0, halves - 1) for ch in CHANNELS}
    headers = {scoreboard.ring_base(ch) for ch in CHANNELS}
    starts = [write["offered"] for write in timer.writes if write["id"] == 0 and write["address"] in last_halves]
    ends = [response[3] for write, response in zip(timer.writes, timer.responses)
            if write["id"] == 0 and write["address"] in headers]
    if len(starts) != len(CHANNELS) or len(ends) != len(CHANNELS):
        env.error(f"{len(starts)} last halves and {len(ends)} answered headers of the {len(CHANNELS)} aligned "
                  f"bursts seen on the port")
    if not starts or not ends:
        return None
    return min(starts), max(ends)


async def release_reads(env, ch, sample):
    """Let fetch reads run again once sample `sample` of channel ch is taken."""
    await StreamWatch(env.source).wait_count(ch, sample + 1)
    env.mem.ram.read_if.ar_channel.pause = False
    env.dut._log.info("fetch reads released in cycle %d", now_cycles())


async def pause_addresses(env, sample, cycles):
    """Hold AWREADY low for a number of cycles once sample `sample` of the first channel is taken."""
    await StreamWatch(env.source).wait_count(CHANNELS[0], sample + 1)
    env.mem.ram.write_if.aw_channel.pause = True
    env.dut._log.info("write addresses held from cycle %d for %d cycles", now_cycles(), cycles)
    await ClockCycles(env.dut.clk, cycles)
    env.mem.ram.write_if.aw_channel.pause = False


async def run_beside_results(dut, seed, latency, address_pause=None):
    """End the eight bursts while the result writer sends a stream of ABORTED completions.

    Six more channels end one burst each well before the eight. Fetch reads are held from the start, so
    their jobs wait in the queue, and the six channels are reset while their jobs wait. The reads run
    again shortly before the eight last symbols arrive, so the six ABORTED completions are written one
    after another while the last halves and headers of the eight bursts are written and answered.
    Without address_pause every write is taken at the edge of the acceptance bound. Otherwise the
    write addresses are held for address_pause cycles from the release of the reads.
    """
    channels = CHANNELS + RESET_CHANNELS
    env, cfg = await start_block(dut, seed, channels, RESULT_FRAME, layout={"comp_log2": 5}, packed=True,
                                 step=SOURCE_STEP)
    env.mem.set_response_latency(latency)
    if address_pause is None:
        env.mem.set_edge_stalls(ADDRESS_WAIT)
        dut._log.info("addresses taken %d cycles after their first offer, last beats at n + %d, responses %d "
                      "cycles after the last beat", ADDRESS_WAIT, ADDRESS_WAIT, latency)
    monitor = AxiPortMonitor(env)
    timer = ResponseTimer(monitor)

    # Hold fetch reads so that every job stays in the queue
    env.mem.ram.read_if.ar_channel.pause = True
    jobs, last, longest = queue_aligned_bursts(env, cfg)

    # Add one earlier burst on each channel to be reset, which completes as ABORTED
    aborted = []
    for ch in RESET_CHANNELS:
        stream = Stream(ch, STREAM_SEED + ch, [RESET_DELAY], profile=PROFILE, esn0_db=ESN0_DB)
        bursts = stream.run_model(cfg)
        if len(bursts) != 1 or bursts[0].last_sample > last - EARLIER_BY:
            ends = [spilled.last_sample for spilled in bursts]
            env.error(f"{STIMULUS}ch {ch}: the model's bursts end at samples {ends}, expected one burst "
                      f"ending by sample {last - EARLIER_BY}")
        for job in stream.jobs(bursts, aborted=set(range(len(bursts)))):
            env.scoreboard.expect(job)
            aborted.append(job)
        env.source.add(ch, stream.re, stream.im)
    env.source.start()
    env.watchdog.arm(longest * RESULT_FRAME + 400_000)

    # Reset the six channels once their jobs wait in the queue
    while await env.regs.counter("JOB_CREATED") < len(aborted):
        await ClockCycles(dut.clk, 2000)
    mask = sum(1 << (ch % 32) for ch in RESET_CHANNELS)
    await env.regs.write("CH_RESET", mask, RESET_CHANNELS[0] // 32)
    dut._log.info("channels %s reset in cycle %d with %d jobs queued", RESET_CHANNELS, now_cycles(), len(aborted))
    release = cocotb.start_soon(release_reads(env, CHANNELS[0], last - RELEASE_SAMPLES))
    if address_pause is not None:
        cocotb.start_soon(pause_addresses(env, last - RELEASE_SAMPLES, address_pause))

    cycles = await check_consecutive_slots(env, last)
    await release
    await drain(env, longest * RESULT_FRAME + 300_000)

    # Count the result writes among the last writes of the eight bursts
    window = last_writes_window(env, timer)
    if window is not None:
        start, end = window
        results = [write for write in timer.writes if write["id"] == 1 and start <= write["accepted"] <= end]
        dut._log.info("last halves offered from cycle %d (%d cycles after the first last symbol was taken), last "
                      "header answered in cycle %d, %d result writes (ID 1) taken in between: %s", start,
                      start - cycles[0], end, len(results), [f"{write['address']:#x}" for write in results])
        if not results:
            env.error(f"{STIMULUS}no result write was taken between cycles {start} and {end}, while the eight "
                      f"bursts wrote their last halves and headers")

    # Every burst must decode and every reset channel's job complete as ABORTED
    check_decoded(env, jobs)
    for job in aborted:
        status = None if job.result is None else job.result["status"]
        dut._log.info("ch %d: %s", job.ch, "no completion" if status is None else records.STATUS_NAMES.get(status))
    await expect_counters(env, {"SPILL_ERR": 0, "JOB_CREATED": len(jobs) + len(aborted),
                                "ABORTED": len(aborted), "JOB_DONE": len(jobs) + len(aborted), "RING_FULL": 0,
                                "PEND_DROP": 0})
    check_write_timing(env, monitor, timer, latency, stalled=True)
    if address_pause is not None:
        env.check(final=True)
        return
    misses = timer.acceptance_mismatches(ADDRESS_WAIT)
    late = timer.late_data(ADDRESS_WAIT)
    dut._log.info("%d writes checked against the acceptance bound, %d not taken at its edge, %d with a last beat "
                  "that the manager offered after the edge (ID, address, cycles late: %s)", len(timer.writes),
                  len(misses), len(late), [(bid, f"{address:#x}", over) for bid, address, over in late[:8]])
    for message in misses[:8]:
        env.error(f"write not taken at the edge of the bound: {message}")
    env.check(final=True)


@cocotb.test()
async def beside_results(dut):
    """Result writes beside the eight burst ends, every write at the edge of the acceptance bound and
    every response 160 cycles after its last data beat.
    """
    await run_beside_results(dut, 83, EDGE_LATENCY)


@cocotb.test()
async def results_held(dut):
    """Result writes beside the eight burst ends with the write addresses held for 1,200 cycles from the
    release of the reads, beyond the bound. The first ABORTED completion waits on the port while the
    spill writes of all eight burst ends queue up, and the rest wait for the spill writes to drain.
    """
    await run_beside_results(dut, 84, 20, address_pause=1200)


# pytest entry points
TESTS = ["late_responses", "slow_handshakes", "beside_results", "results_held"]

test_burst_ends, test_burst_ends_lean = top_entries("test_burst_ends", TESTS)
