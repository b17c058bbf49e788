"""Top-level front-end tests against the fixed-point model"""

import os
from pathlib import Path
from unittest.mock import patch

import cocotb
import numpy as np
import pytest
from cocotb.triggers import Timer

import fe_checks
import top_env
from fe_checks import ChannelPlan, Part, SpillMonitor
from model import burst, frontend, records
from top_env import Env, Job, cycles_ns, now_cycles

FADE_EN = os.environ.get("FOL_FADE_EN", "1") == "1"

# Adjacent test channels sit one real channelizer slot (25 cycles) apart. A
# channel's own samples come once per frame, which must stay above the six
# slots (120 cycles) one token spends in the front-end pipeline.
CHANNEL_CYCLES = 25
MIN_FRAME = 200
POLL_CYCLES = 20_000
SPILL_GRACE_CYCLES = 30_000
DECODE_CYCLES_PER_JOB = 15_000
MAX_FREQ = 0.019


def profile_with(**changes):
    return burst.with_profile(burst.DEFAULT_PROFILE, **changes)


class FrontEndCase:
    """One stimulus on a few channels, its model expectations and every check of the front end."""

    def __init__(self, dut, seed, plans, profiles, cfg_changes=None, require_ok=False):
        self.dut = dut
        self.seed = seed
        self.plans = plans
        self.profiles = profiles
        self.cfg_changes = cfg_changes or {}
        self.require_ok = require_ok
        self.rng = np.random.default_rng(seed)
        self.log = dut._log
        self.frame = max(MIN_FRAME, CHANNEL_CYCLES * len(plans))
        self.jobs = []
        self.env = None
        self.cfg = None
        self.monitor = None

    async def bring_up(self):
        self.env = Env(self.dut, self.seed, frame_cycles=self.frame, packed=True)
        env = self.env
        await env.reset()
        await env.wait_ready()
        self.cfg = frontend.Config(fade_en=FADE_EN, **self.cfg_changes)
        channels = [plan.ch for plan in self.plans]
        ch_profile = {plan.ch: plan.profile_index for plan in self.plans}
        await env.configure(self.cfg, self.profiles, channels, ch_profile)
        self.log.info("configured channels %s, frame of %d cycles, fade %s", channels, self.frame, FADE_EN)

    def prepare(self):
        """Build the streams, run the model and load the expectations."""
        env = self.env
        for plan in self.plans:
            plan.re, plan.im = fe_checks.build_stream(plan.parts, self.rng)
        fe_checks.run_model(self.plans, self.cfg, env.layout["ring_size"])

        # Check the stimulus against the model
        for plan in self.plans:
            for problem in fe_checks.soundness(plan, env.log):
                env.error(f"stimulus: {problem}")

        # Queue the jobs in channel order for the end-to-end scoreboard
        for plan in self.plans:
            for spilled, owner in plan.matched:
                profile = self.cfg.prof[self.cfg.ch_profile[plan.ch]][0]
                info = None if owner is None else owner.bits
                require = records.STATUS_OK if self.require_ok else None
                job = Job(plan.ch, profile, info=info, spill=(spilled.header, spilled.llrs), require=require)
                self.jobs.append(job)
                env.scoreboard.expect(job)
            env.source.add(plan.ch, plan.re, plan.im)

        self.monitor = SpillMonitor(env, self.plans, env.layout, self.cfg)
        self.expected = fe_checks.expected_counters(self.plans)
        longest = max(len(plan.re) for plan in self.plans)
        budget = longest * self.frame + SPILL_GRACE_CYCLES + DECODE_CYCLES_PER_JOB * (len(self.jobs) + 2)
        env.watchdog.arm(budget)
        self.log.info("model: %d detections, %d false alarms, %d spilled bursts; longest stream %d samples, "
                      "watchdog %d cycles", self.expected["DETECT"], self.expected["FALSE_ALARM"],
                      self.expected["JOB_CREATED"], longest, budget)

    async def drive(self, during=None):
        """Send every sample, reporting progress, then let the spill writes drain."""
        env = self.env
        env.source.start()
        start = now_cycles()
        while env.source.pending():
            await Timer(cycles_ns(POLL_CYCLES), "ns")
            sent = ", ".join(f"{ch}:{env.source.sent.get(ch, 0)}" for ch in sorted(env.source.queues))
            self.log.info("cycle %d: samples sent %s; spill writes %d left; %d completions",
                          now_cycles() - start, sent, self.monitor.outstanding(), env.scoreboard.count)
            if during is not None:
                await during(self)
        waited = 0
        while self.monitor.outstanding() and waited < SPILL_GRACE_CYCLES:
            await Timer(cycles_ns(1000), "ns")
            waited += 1000
        await Timer(cycles_ns(2000), "ns")
        self.monitor.missing()
        self.log.info("stream done at cycle %d; bursts matching the model: %s", now_cycles() - start,
                      {ch: seqs for ch, seqs in self.monitor.bursts_ok.items()})

    async def check_front_end_counters(self):
        regs = self.env.regs
        for name in fe_checks.FRONT_END_COUNTERS:
            seen = await regs.counter(name)
            want = self.expected[name]
            self.log.info("CNT_%s = %d (model %d)", name, seen, want)
            if seen != want:
                self.env.error(f"counter CNT_{name} is {seen}, the model gives {want}")
        for word in range(4):
            value = await regs.read("CH_OVERFLOW", word)
            if value:
                self.env.error(f"CH_OVERFLOW[{word}] is {value:#010x}: the stimulus triggered the intake hold-off")

    async def wait_decoded(self):
        """Wait for every job to complete, without stopping at the first error."""
        env = self.env
        budget = DECODE_CYCLES_PER_JOB * (len(self.jobs) + 2)
        env.watchdog.arm(budget + 40_000)
        waited = 0
        while env.scoreboard.outstanding() and waited < budget:
            await Timer(cycles_ns(2000), "ns")
            waited += 2000
        await Timer(cycles_ns(4000), "ns")
        if env.scoreboard.outstanding():
            env.error(f"{env.scoreboard.outstanding()} jobs did not complete within {budget} cycles "
                      f"({env.summary()})")
        env.scoreboard.final_check()
        self.log.info("%d spilled bursts compared at fetch, %d results compared", env.scoreboard.spill_checked,
                      env.scoreboard.decode_checked)

    async def check_final_registers(self):
        env = self.env
        regs = env.regs
        jobs = len(self.jobs)
        decoded = [job.expect for job in self.jobs if job.expect is not None]
        want = {
            "JOB_DONE": jobs,
            "CRC_FAIL": sum(1 for e in decoded if e.status == records.STATUS_CRC_FAIL),
            "EARLY_STOP": sum(1 for e in decoded if (e.status_fields.get("flags", 0) >> 1) & 1),
            "ABORTED": 0,
            "FETCH_ERR": 0,
            "OUT_ERR": 0,
        }
        if len(decoded) != jobs:
            env.error(f"only {len(decoded)} of {jobs} jobs were fetched, so CRC_FAIL and EARLY_STOP "
                      f"expectations cover those only")
        for name, value in want.items():
            seen = await regs.counter(name)
            self.log.info("CNT_%s = %d (expected %d)", name, seen, value)
            if seen != value:
                env.error(f"counter CNT_{name} is {seen}, expected {value}")

        # Completion ring and profile holders
        head = await regs.read("COMP_HEAD")
        if head != jobs & 0xFFFF:
            env.error(f"COMP_HEAD is {head}, expected {jobs}")
        for word in range(4):
            holders = await regs.read("PROF_HOLD", word)
            if holders:
                env.error(f"PROF_HOLD[{word}] is {holders:#010x} after every burst ended, expected 0")

        # Error interrupts stay clear
        status = await regs.read("INT_STATUS")
        for name in fe_checks.ERROR_INTERRUPTS:
            if status & regs.const(f"INT_{name}"):
                env.error(f"INT_STATUS.{name} is set ({status:#x})")
        if jobs and not status & regs.const("INT_JOB_DONE"):
            env.error(f"INT_STATUS.JOB_DONE is clear after {jobs} completions ({status:#x})")

    def dump(self):
        """Save the stimulus and the rings for offline comparison when FOL_FE_DUMP names a folder."""
        folder = os.environ.get("FOL_FE_DUMP")
        if not folder:
            return
        env = self.env
        ring_bytes = env.layout["ring_size"] * 4096
        arrays = {}
        for plan in self.plans:
            arrays[f"re_{plan.ch}"] = plan.re
            arrays[f"im_{plan.ch}"] = plan.im
            arrays[f"ring_{plan.ch}"] = np.frombuffer(env.mem.read(env.scoreboard.ring_base(plan.ch), ring_bytes),
                                                      dtype=np.uint8)
        path = Path(folder) / f"{'full' if FADE_EN else 'lean'}_{self.seed}.npz"
        path.parent.mkdir(parents=True, exist_ok=True)
        np.savez(path, **arrays)
        self.log.info("stimulus and rings saved in %s", path)

    def finish(self):
        """Fail on every error, the deferred spill checks of the scoreboard and failed listeners included."""
        self.dump()
        self.env.check(final=True)

    async def run(self, during=None):
        await self.bring_up()
        self.prepare()
        await self.drive(during)
        await self.check_front_end_counters()
        await self.wait_decoded()
        await self.check_final_registers()
        self.finish()


# Keep noise lead-ins short. A noise crossing that passes the lead check and
# then fails verification restarts the search with 128 samples of warm-up,
# which can cost a burst that follows soon after.
def random_part(rng, profile, lead_in=(70, 100), esn0_db=10.0, **changes):
    values = dict(lead_in=int(rng.integers(*lead_in)), frac=float(rng.uniform(0, 1)),
                  phase=float(rng.uniform(-np.pi, np.pi)), freq=float(rng.uniform(-MAX_FREQ, MAX_FREQ)),
                  esn0_db=esn0_db)
    values.update(changes)
    return Part(profile, **values)


@cocotb.test()
async def one_channel_clean(dut):
    """One burst on one channel at high SNR with no frequency offset."""
    profile = profile_with()
    plans = [ChannelPlan(5, [Part(profile, lead_in=80, frac=0.25, phase=0.4, esn0_db=24.0)])]
    case = FrontEndCase(dut, 31, plans, {0: profile}, require_ok=True)
    await case.run()


@cocotb.test()
async def interleaved_awgn(dut):
    """Four channels, two profiles, random timing, phase and frequency within the acquisition range."""
    rng = np.random.default_rng(32)
    first = profile_with()
    second = profile_with(lead_pat=0x00C3A5, d=40, p=5, f1=11, f2=84)
    plans = [
        ChannelPlan(3, [random_part(rng, first), random_part(rng, first, lead_in=(60, 90))]),
        ChannelPlan(40, [random_part(rng, second)], profile_index=2),
        ChannelPlan(77, [random_part(rng, first, lead_in=(160, 260))]),
        ChannelPlan(126, [random_part(rng, second), random_part(rng, second, lead_in=(60, 90))],
                    profile_index=2),
    ]
    for plan in plans:
        for part in plan.parts:
            dut._log.info("ch %d: lead-in %d + %.2f samples, phase %.2f rad, offset %.4f of the symbol rate",
                          plan.ch, part.lead_in, part.frac, part.phase, part.freq)
    case = FrontEndCase(dut, 32, plans, {0: first, 2: second})
    await case.run()


def false_alarm_plans(rng, profile):
    # The cut keeps the preamble and the first three lead symbols, and leaves
    # every verified lead symbol to noise, so verification fails.
    cut = burst.PREAMBLE_LEN + 3
    return [
        ChannelPlan(9, [Part(profile, lead_in=80, frac=0.6, phase=1.1, freq=0.004, esn0_db=14.0, cut_after=cut),
                        Part(profile, lead_in=110, frac=0.3, phase=-2.0, freq=-0.006, esn0_db=14.0)]),
        ChannelPlan(10, [random_part(rng, profile, lead_in=(150, 250), esn0_db=14.0)]),
    ]


@cocotb.test()
async def false_alarm(dut):
    """A preamble whose lead fades into noise is detected, fails verification and makes no job."""
    profile = profile_with()
    plans = false_alarm_plans(np.random.default_rng(33), profile)
    case = FrontEndCase(dut, 33, plans, {0: profile})
    await case.run()


def match_in_order(plan):
    """Pair the model's bursts with the channel's real bursts in order.

    The usual pairing by sample window needs a gap of 64 samples or more
    between parts, which the minimum guard does not leave.
    """
    owners = [part for part in plan.parts if not part.false_alarm]
    plan.matched = [(spilled, owners[n] if n < len(owners) else None) for n, spilled in enumerate(plan.run.bursts)]
    return plan.matched


class GuardCase(FrontEndCase):
    def prepare(self):
        with patch.object(fe_checks, "match_bursts", match_in_order):
            super().prepare()


@cocotb.test()
async def minimum_guard(dut):
    """Bursts that follow a burst or a dropped false alarm after the minimum guard of 8 symbols."""
    profile = profile_with()
    # Cut as in false_alarm, with a tail that ends the part a few samples
    # after verification drops the detection
    cut = burst.PREAMBLE_LEN + 3
    plans = [
        ChannelPlan(12, [Part(profile, lead_in=80, frac=0.3, phase=0.6, freq=0.007, esn0_db=14.0, tail=0),
                         Part(profile, lead_in=0, frac=0.0, phase=-1.9, freq=-0.011, esn0_db=14.0, tail=0),
                         Part(profile, lead_in=0, frac=0.0, phase=2.7, freq=0.015, esn0_db=14.0)]),
        ChannelPlan(13, [Part(profile, lead_in=90, frac=0.8, phase=-0.4, freq=-0.005, esn0_db=14.0, cut_after=cut,
                              tail=60),
                         Part(profile, lead_in=0, frac=0.5, phase=1.3, freq=0.012, esn0_db=14.0)]),
    ]
    case = GuardCase(dut, 36, plans, {0: profile})
    await case.bring_up()
    case.prepare()

    # Check that the stimulus really leaves the minimum guard before each burst
    false_alarm = plans[1].run.false_alarms
    gap = plans[1].parts[1].start - false_alarm[0] if false_alarm else None
    dut._log.info("ch 13: false alarm dropped at sample %s, next burst %s samples later", false_alarm, gap)
    if gap is None or gap > 2 * burst.GUARD_MIN:
        case.env.error(f"stimulus: ch 13 burst starts {gap} samples after the dropped false alarm")
    await case.drive()
    await case.check_front_end_counters()
    await case.wait_decoded()
    await case.check_final_registers()
    case.finish()


@cocotb.test()
async def same_symbol(dut):
    """Eight channels start a burst in the same symbol, in consecutive channelizer slots."""
    rng = np.random.default_rng(34)
    profile = profile_with()
    channels = [0, 1, 2, 3, 64, 65, 126, 127]
    plans = [ChannelPlan(ch, [random_part(rng, profile, lead_in=(80, 81), esn0_db=12.0, frac=0.5)])
             for ch in channels]

    async def holders_mid_burst(case):
        """Read the holder count once every channel is past verification and before any burst ends."""
        if getattr(case, "holders_checked", False):
            return
        sent = [case.env.source.sent.get(plan.ch, 0) for plan in case.plans]
        verified = [plan.run.bursts[0].verify_sample for plan in case.plans if plan.run.bursts]
        last = [plan.run.bursts[0].last_sample for plan in case.plans if plan.run.bursts]
        if len(verified) != len(case.plans) or min(sent) < max(verified) + 4:
            return
        case.holders_checked = True
        if max(sent) > min(last) - 4:
            case.env.error("holder check missed its window: a burst had already ended")
            return
        holders = await case.env.regs.read("PROF_HOLD", 0)
        inside = sum(1 for plan, count in zip(case.plans, sent)
                     if any(b.detect_sample + 4 <= count <= b.last_sample - 4 for b in plan.run.bursts))
        want = inside << 8
        case.log.info("PROF_HOLD[0] mid-burst is %#010x (model %#010x)", holders, want)
        if holders != want:
            case.env.error(f"PROF_HOLD[0] mid-burst is {holders:#010x}, the model has {inside} channels in a "
                           f"burst on profile 0 copy 1 ({want:#010x})")

    case = FrontEndCase(dut, 34, plans, {0: profile})
    await case.run(during=holders_mid_burst)
    if not getattr(case, "holders_checked", False):
        raise AssertionError("the mid-burst holder check never ran")


@cocotb.test()
async def llr_saturation(dut):
    """High SNR with the LLR scale cap at its largest, so many LLRs clip at +-31."""
    rng = np.random.default_rng(35)
    profile = profile_with(pilot_pat=0x5)
    plans = [ChannelPlan(20, [random_part(rng, profile, esn0_db=32.0, freq=0.002)]),
             ChannelPlan(21, [random_part(rng, profile, esn0_db=28.0)])]
    case = FrontEndCase(dut, 35, plans, {0: profile}, cfg_changes={"llr_scale_max": 0}, require_ok=True)
    await case.bring_up()
    case.prepare()

    # The case only tests saturation if the model clips
    for plan in plans:
        for spilled in plan.run.bursts:
            clipped = sum(1 for v in spilled.llrs if abs(v) == 31)
            dut._log.info("ch %d: model clips %d of %d LLRs", plan.ch, clipped, len(spilled.llrs))
            if 4 * clipped < len(spilled.llrs):
                case.env.error(f"stimulus: ch {plan.ch} model clips only {clipped} of {len(spilled.llrs)} LLRs")
    await case.drive()
    await case.check_front_end_counters()
    await case.wait_decoded()
    await case.check_final_registers()
    case.finish()


# pytest entry points
FULL_TESTS = ["one_channel_clean", "interleaved_awgn", "false_alarm", "minimum_guard", "same_symbol",
              "llr_saturation"]
LEAN_TESTS = ["one_channel_clean", "false_alarm", "minimum_guard", "same_symbol"]


@pytest.mark.parametrize("testcase", FULL_TESTS)
def test_frontend(testcase):
    top_env.run_top("test_frontend", testcase)


@pytest.mark.parametrize("testcase", LEAN_TESTS)
def test_frontend_lean(testcase):
    top_env.run_top("test_frontend", testcase, lean=True)
