"""Top-level test of STATUS.IDLE after channel resets under quiesce"""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from model import burst, channel, frontend, records
from test_top import BASE_PROFILE, ESN0_DB, FAST_FRAME, LEAD_IN, LEVEL, MAX_FREQ, bring_up
from top_env import AxiPortMonitor, Job, model_spills, now_cycles, top_entries

CHANNELS = [1, 40, 77, 126]
ALL_CHANNELS = 128
SLOT_CYCLES = 20

# STATUS.IDLE rises 20·(r − 1) + 121 to 20·(r − 1) + 141 cycles after r
# requests under quiesce (lean: 20 fewer), the lower bound counted from the
# first request and the upper from the last. The poll times are taken from
# the testbench's side of the APB transfers, so they get a few cycles of slack.
LEAN = os.environ.get("FOL_FADE_EN", "1") == "0"
IDLE_RISE = (121 - 20 * LEAN, 141 - 20 * LEAN)
LEAST_IDLE_CYCLES = SLOT_CYCLES * (ALL_CHANNELS - 1) + IDLE_RISE[0]
MOST_IDLE_CYCLES = SLOT_CYCLES * (ALL_CHANNELS - 1) + IDLE_RISE[1]
POLL_SLACK = 4

# Quiet time after the source stops, longer than a sample spends in the intake
# FIFO when one channel sends every 50 cycles, so that no sample is left to
# carry a reset
DRAIN_CYCLES = 60

# Quiesce is held this long after STATUS.IDLE, longer than the specification's
# bound on the write-back of the last of 128 resets
HOLD_CYCLES = 3_000
MAX_IDLE_POLLS = 4_000

# The rings move here from the default layout's base, clear of every other area
NEW_RING_BASE = 0x300000

# Register snapshot of the checks after STATUS.IDLE
WATCHED_COUNTERS = ("DETECT", "FALSE_ALARM", "RING_FULL", "PEND_DROP", "SPILL_ERR", "JOB_CREATED", "ABORTED",
                    "JOB_DONE")


def burst_stream(rng, profile):
    """Noise, one burst and its guard, as the channelizer delivers them."""
    bits = rng.integers(0, 2, profile.k)
    bst = burst.build_burst(bits, profile)
    impairments = channel.random_impairments(rng, max_freq=MAX_FREQ, delay_range=(LEAD_IN, LEAD_IN + 8.0),
                                             esn0_db=ESN0_DB)
    length = int(np.ceil(impairments.delay)) + 2 * len(bst.alpha) + 8
    re_samples, im_samples = channel.received_iq(bst, length, impairments, rng, LEVEL)
    return bits, re_samples, im_samples


async def snapshot(regs):
    """Holder counts, event counters and interrupt status."""
    values = {}
    for word in range(4):
        values[f"PROF_HOLD[{word}]"] = await regs.read("PROF_HOLD", word)
    for name in WATCHED_COUNTERS:
        values[f"CNT_{name}"] = await regs.counter(name)
    values["INT_STATUS"] = await regs.read("INT_STATUS")
    return values


def holders(values):
    return sum((values[f"PROF_HOLD[{word}]"] >> (8 * lane)) & 0xFF for word in range(4) for lane in range(4))


@cocotb.test()
async def ring_move_after_idle(dut):
    """RING_BASE is moved as soon as STATUS.IDLE reads 1 after 128 channel resets under quiesce.

    Four channels are in mid-burst, holding a profile copy and a ring
    reservation, when the source stops and quiesce is set. Every channel is
    then reset at once, with no wait. No reset may take effect after the
    move: STATUS.IDLE must rise within the specification's window after the
    requests, every holder count must be 0 after the move and stay so, and no
    counter or interrupt may change while quiesce is held. After the resume a
    fresh burst on every channel must land at unit 0 of its ring at the new
    base and decode bit-exact against the model.
    """
    profile = BASE_PROFILE
    env, cfg = await bring_up(dut, 120, {0: profile}, CHANNELS, frame_cycles=FAST_FRAME)
    env.monitor = AxiPortMonitor(env)
    regs = env.regs
    rng = np.random.default_rng(120)

    # Start one burst per channel and find its verification and end in the model
    verified, ends = [], []
    for ch in CHANNELS:
        _, re_samples, im_samples = burst_stream(rng, profile)
        run = frontend.run_channel(ch, list(zip(re_samples.tolist(), im_samples.tolist())), cfg)
        if len(run.bursts) != 1:
            env.error(f"stimulus: the model spills {len(run.bursts)} bursts on ch {ch}, expected 1")
            env.check(final=True)
        verified.append(run.bursts[0].verify_sample)
        ends.append(run.bursts[0].last_sample)
        env.source.add(ch, re_samples, im_samples)
    env.source.start()
    env.watchdog.arm(max(ends) * FAST_FRAME + 200_000)
    stop_at = max(verified) + 16
    dut._log.info("model: verification at samples %s, last symbols at %s; source stops after sample %d",
                  verified, ends, stop_at)

    # Stop the source in mid-burst on every channel
    while min(env.source.sent.get(ch, 0) for ch in CHANNELS) < stop_at:
        await ClockCycles(dut.clk, 50)
    env.source.stop()
    env.source.queues.clear()
    sent = [env.source.sent[ch] for ch in CHANNELS]
    if max(sent) > min(ends) - 16:
        env.error(f"stimulus: samples sent {sent} reach the end of a burst at {min(ends)}")
    await ClockCycles(dut.clk, DRAIN_CYCLES)

    # Quiesce and check that every channel holds its profile copy
    await regs.write("CTRL", regs.const("CTRL_ENABLE") | regs.const("CTRL_QUIESCE"))
    before = await snapshot(regs)
    dut._log.info("quiesced after samples %s with %d profile holders: %s", sent, holders(before), before)
    if holders(before) != len(CHANNELS):
        env.error(f"stimulus: {holders(before)} profile holders at quiesce, expected {len(CHANNELS)}")

    # Reset all 128 channels at once
    requests = []
    for word in range(4):
        await regs.write("CH_RESET", 0xFFFFFFFF, word)
        requests.append(now_cycles())

    # Move the rings at the first STATUS.IDLE
    idle_mask = regs.const("STATUS_IDLE")
    polls = 0
    last_busy = None
    while True:
        started = now_cycles()
        if await regs.read("STATUS") & idle_mask:
            break
        last_busy = started
        polls += 1
        if polls > MAX_IDLE_POLLS:
            env.error(f"STATUS.IDLE still 0 after {polls} polls, {now_cycles() - requests[0]} cycles")
            env.check(final=True)
    idle_at = started - requests[0]
    await regs.write("RING_BASE_LO", NEW_RING_BASE & 0xFFFFFFFF)
    await regs.write("RING_BASE_HI", NEW_RING_BASE >> 32)
    moved = await snapshot(regs)
    busy_at = None if last_busy is None else last_busy - requests[-1]
    moved_aw, moved_ar = env.monitor.count["aw"], env.monitor.count["ar"]
    dut._log.info("STATUS.IDLE read 1 %d cycles after the first reset request, last read 0 %s cycles after the "
                  "last one (%d polls); after the move: %s", idle_at, busy_at, polls, moved)
    if idle_at < LEAST_IDLE_CYCLES - POLL_SLACK:
        env.error(f"STATUS.IDLE read 1 {idle_at} cycles after the first of 128 reset requests under quiesce, "
                  f"before the last of them can have come back ({LEAST_IDLE_CYCLES} cycles)", defer=True)
    if busy_at is not None and busy_at > MOST_IDLE_CYCLES + POLL_SLACK:
        env.error(f"STATUS.IDLE still read 0 {busy_at} cycles after the last reset request, later than "
                  f"{MOST_IDLE_CYCLES} cycles", defer=True)
    if holders(moved):
        env.error(f"{holders(moved)} profile holders left after STATUS.IDLE and the move: the resets of their "
                  f"channels had not yet come back", defer=True)

    # Hold quiesce past the last possible write-back and look for a late reset
    await ClockCycles(dut.clk, HOLD_CYCLES)
    held = await snapshot(regs)
    status = await regs.read("STATUS")
    dut._log.info("after %d more cycles of quiesce: STATUS %#x, %s", HOLD_CYCLES, status, held)
    if not status & idle_mask:
        env.error(f"STATUS.IDLE fell while quiesce was held ({status:#x})", defer=True)
    changed = {name: (moved[name], held[name]) for name in held if held[name] != moved[name]}
    if changed:
        env.error(f"a reset took effect after the ring move, these changed (at the move, later): {changed}",
                  defer=True)
    if env.monitor.count["aw"] != moved_aw or env.monitor.count["ar"] != moved_ar:
        env.error("an AXI transaction started while quiesce was held", defer=True)

    # Resume with a fresh burst per channel, which starts at unit 0 of its ring at the new base
    env.layout["ring_base"] = NEW_RING_BASE
    env.scoreboard.ring_unit.clear()
    await regs.write("CTRL", regs.const("CTRL_ENABLE"))
    longest = 0
    for ch in CHANNELS:
        bits, re_samples, im_samples = burst_stream(rng, profile)
        spills = model_spills(cfg, ch, re_samples, im_samples)
        if len(spills) != 1:
            env.error(f"stimulus: the model spills {len(spills)} fresh bursts on ch {ch}, expected 1")
        for spill in spills:
            env.scoreboard.expect(Job(ch, profile, info=bits, spill=spill, require=records.STATUS_OK))
        env.source.add(ch, re_samples, im_samples)
        longest = max(longest, len(re_samples))
    env.source.start()
    env.watchdog.arm(longest * FAST_FRAME + 300_000)
    await env.wait_jobs(longest * FAST_FRAME + 200_000)
    dut._log.info("%s; %d spills and %d results compared", env.summary(), env.scoreboard.spill_checked,
                  env.scoreboard.decode_checked)
    env.check(final=True)


# pytest entry points
TESTS = ["ring_move_after_idle"]

test_idle, test_idle_lean = top_entries("test_idle", TESTS)
