"""Top-level tests of burst ends that outpace the write responses."""

import cocotb

from model import records
from test_resets import StreamWatch, drain
from test_rings import Stream, expect_counters, start_block
from test_top import LEAD_IN, profile_with
from top_env import STIMULUS, AxiPortMonitor, ResponseTimer, top_entries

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

    # Queue one burst per channel, all ending at the same sample index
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
    dut._log.info("%d bursts of %d symbols end with sample %s of their channels", len(jobs), PROFILE.num_syms, last)
    env.source.start()
    longest = max(len(stream.re) for stream, _ in streams)
    env.watchdog.arm(longest * FRAME + 400_000)

    # Check that the last symbols enter the front end in consecutive slots
    cycles = await last_symbol_cycles(env, last)
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    dut._log.info("samples with the last symbols taken in cycles %s", cycles)
    if any(gap != SAMPLE_GAP for gap in gaps) or env.source.stall_cycles:
        env.error(f"{STIMULUS}samples with the last symbols taken {gaps} cycles apart with "
                  f"{env.source.stall_cycles} stalls, expected {SAMPLE_GAP} and none")
    await drain(env, longest * FRAME + 300_000)

    # Every burst must decode
    for job in jobs:
        status = None if job.result is None else job.result["status"]
        name = "no completion" if status is None else records.STATUS_NAMES.get(status, status)
        dut._log.info("ch %d: %s", job.ch, name)
        if status != records.STATUS_OK:
            env.error(f"ch {job.ch}: burst completed with {name}, expected OK")
    scoreboard = env.scoreboard
    dut._log.info("%d spills and %d results compared with the model", scoreboard.spill_checked,
                  scoreboard.decode_checked)
    if scoreboard.spill_checked != len(jobs):
        env.error(f"{scoreboard.spill_checked} of {len(jobs)} spilled headers and symbol areas compared")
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


# pytest entry points
TESTS = ["late_responses", "slow_handshakes"]

test_burst_ends, test_burst_ends_lean = top_entries("test_burst_ends", TESTS)
