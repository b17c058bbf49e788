"""Top-level acquisition tests against the fixed-point model"""

from dataclasses import dataclass
from unittest.mock import patch

import cocotb
import numpy as np
import pytest

import fe_checks
from fe_checks import ChannelPlan, Part
from model import burst, channel, frontend, records
from test_frontend import FADE_EN, FrontEndCase, profile_with
from top_env import ModelOutcomeMiss, top_entries

# Es/N0 of the K = 1,024 operating point
OPERATING_ESN0_DB = 0.8

# Carrier offset at the edge of the acquisition range, in cycles per symbol
ACQ_RANGE = 0.02

# Largest error of a header frequency estimate against the carrier sent, in cycles per symbol
FREQ_TOLERANCE = 0.001

# Header freq unit, 2^-20 cycle per sample at two samples per symbol
FREQ_LSB_PER_CYCLE = 2 ** 20 / fe_checks.SPS

# Lead symbols that verification checks, and the least Hamming distance
# over them that it refuses, floor(n·(256 − τ)/512) + 1 with τ from the
# profile's verification threshold
LEAD_LEN = burst.DEFAULT_PROFILE.lead_len
VERIFIED_LEAD = range(5, LEAD_LEN)
VERIFY_TAU = burst.DEFAULT_PROFILE.verify_thr >> 8
LEAD_DISTANCE = len(VERIFIED_LEAD) * (256 - VERIFY_TAU) // 512 + 1

# Lead symbols that the default build's fade estimate can invert together
FADE_INVERTED_LEAD = range(LEAD_LEN - 12, LEAD_LEN)

# Noise after the last preamble, longer than a whole K = 64 burst
SETTLE_SAMPLES = 480

# Samples from a detection to its verification, with margin
UNVERIFIED_SAMPLES = 100

# Input amplitude of a burst at the operating point when a burst 19.2 dB
# stronger shares its noise, so that the strong one stays inside 12 bits
WEAK_LEVEL = 180.0

# Seeds of the stimuli, each checked against the model in both builds
WEAK_SEED = 61
EDGE_SEED = 37
NOISE_SEED = 38
NOISE_SEED_SECOND = 63
DECOY_SEED = 40
FOREIGN_SEED = 39


@dataclass
class AcqPart(Part):
    """A part with what the test requires of it, and an optional decoy ahead of the burst.

    jobs is the number of jobs the part must give and refused the least
    number of its detections that verification must drop (None when any
    number will do). The decoy is the burst's own preamble alone,
    decoy_ahead samples early at decoy_gain of the burst's amplitude, and
    must fit in the lead-in. gain_db raises the signal above the noise of
    esn0_db, and level is the input amplitude of unit signal.
    """

    jobs: int = 1
    refused: int = 0
    decoy_ahead: float = None
    decoy_gain: float = 0.5
    decoy_phase: float = 0.0
    gain_db: float = 0.0
    level: float = fe_checks.LEVEL

    @property
    def begin(self):
        return self.start - self.lead_in


def carried(bst, t, phase, freq, symbols):
    signal = burst.waveform(bst, t) * np.exp(1j * (phase + 2 * np.pi * freq * t))
    signal[t >= symbols] = 0
    return signal


def received(part, rng):
    """12-bit I and Q of one part with its decoy, noise over every sample."""
    bst = part.tx
    symbols = len(bst.alpha) if part.cut_after is None else part.cut_after
    length = part.lead_in + fe_checks.SPS * symbols + part.tail
    t = (np.arange(length) - part.lead_in - part.frac) / fe_checks.SPS
    signal = carried(bst, t, part.phase, part.freq, symbols)
    if part.decoy_ahead is not None:
        early = t + part.decoy_ahead / fe_checks.SPS
        signal = signal + part.decoy_gain * carried(bst, early, part.decoy_phase, part.freq, burst.PREAMBLE_LEN)
    signal = signal * 10 ** (part.gain_db / 20)
    return burst.quantize_iq(channel.awgn(signal, part.esn0_db, rng), part.level)


def owner_of(plan, sample):
    """The last part that began at or before a sample."""
    owner = None
    for part in plan.parts:
        if part.begin <= sample:
            owner = part
    return owner


def check_parts(plan, log):
    """Pair the model's bursts with their parts by detection and hold every part to its requirement.

    A detection always follows the start of its own preamble, so the pairing
    also holds for parts one minimum guard apart.
    """
    problems = []
    plan.matched = []
    for spilled in plan.run.bursts:
        owner = owner_of(plan, spilled.detect_sample)
        plan.matched.append((spilled, owner if owner is not None and owner.jobs else None))
    for index, part in enumerate(plan.parts):
        jobs = sum(1 for _, owner in plan.matched if owner is part)
        refused = [n for n in plan.run.false_alarms if part.begin <= n < part.end]
        detects = [n for n in plan.run.detects if part.begin <= n < part.end]
        log.info("ch %d part %d (samples %d to %d, burst at %d): model detects at %s, refuses at %s, %d jobs",
                 plan.ch, index, part.begin, part.end, part.start, detects, refused, jobs)
        if jobs != part.jobs:
            problems.append(f"ch {plan.ch}: part {index} gives {jobs} jobs in the model, the test requires "
                            f"{part.jobs}")
        if part.refused is not None and len(refused) < part.refused:
            problems.append(f"ch {plan.ch}: part {index} has {len(refused)} detections refused by verification "
                            f"in the model, the test requires at least {part.refused}")
    strays = sum(1 for _, owner in plan.matched if owner is None)
    if strays:
        problems.append(f"ch {plan.ch}: the model spills {strays} bursts that no part may give")
    return problems


class AcquisitionCase(FrontEndCase):
    """A front-end case whose parts state their own outcome and may carry a decoy."""

    def __init__(self, dut, seed, plans, profiles, **kwargs):
        super().__init__(dut, seed, plans, profiles, require_ok=True, **kwargs)

    def prepare(self):
        with patch.object(fe_checks, "received", received), patch.object(fe_checks, "soundness", check_parts):
            super().prepare()

    async def run_checked(self, model_checks=None, result_checks=None):
        await self.bring_up()
        self.prepare()
        if model_checks is not None:
            model_checks(self)
        await self.drive()
        await self.check_front_end_counters()
        await self.wait_decoded()
        if result_checks is not None:
            await result_checks(self)
        await self.check_final_registers()
        self.finish()


def weak_plans():
    profile = profile_with()
    return [
        ChannelPlan(7, [AcqPart(profile, lead_in=90, frac=0.35, phase=0.9, freq=0.006,
                                esn0_db=OPERATING_ESN0_DB)]),
        ChannelPlan(100, [AcqPart(profile, lead_in=110, frac=0.8, phase=-2.4, freq=-0.013,
                                  esn0_db=OPERATING_ESN0_DB)]),
    ], {0: profile}


@cocotb.test()
async def weak_burst(dut):
    """Bursts at the Es/N0 of the K = 1,024 operating point, detected and decoded bit-exact."""
    plans, profiles = weak_plans()
    case = AcquisitionCase(dut, WEAK_SEED, plans, profiles)
    await case.run_checked()


def edge_plans():
    profile = profile_with()
    return [
        ChannelPlan(50, [AcqPart(profile, lead_in=80, frac=0.3, phase=0.6, freq=-0.008, esn0_db=20.0, tail=0),
                         AcqPart(profile, lead_in=0, phase=-1.2, freq=ACQ_RANGE, esn0_db=20.0)]),
        ChannelPlan(51, [AcqPart(profile, lead_in=85, frac=0.7, phase=2.2, freq=0.011, esn0_db=20.0, tail=0),
                         AcqPart(profile, lead_in=0, phase=0.4, freq=-ACQ_RANGE, esn0_db=20.0)]),
    ], {0: profile}


def check_estimates(case):
    """Hold the model's header estimates to the carrier sent and its symbol timing to the burst start.

    An early commit on the rising edge of a preamble shows as a frequency
    estimate off the carrier or as a first symbol out of step with the
    burst, so the check does not depend on when the design commits.
    """
    env = case.env
    for plan in case.plans:
        timing = fe_checks.symbol_samples(plan, case.cfg, env.layout["ring_size"])
        for number, (spilled, owner) in enumerate(plan.matched):
            if owner is None:
                continue
            header = frontend.parse_header(spilled.header)
            want = owner.freq * FREQ_LSB_PER_CYCLE
            error = (header["freq"] - want) / FREQ_LSB_PER_CYCLE
            first = timing[number].get(0) if number < len(timing) else None
            offset = None if first is None else first - owner.start - owner.frac
            case.log.info("ch %d seq %d: model freq %d (sent %.0f, error %+.5f cycle/symbol), timing %d, "
                          "first symbol %.2f samples after the burst start", plan.ch, spilled.seq, header["freq"],
                          want, error, header["timing"], offset if offset is not None else float("nan"))
            if abs(error) > FREQ_TOLERANCE:
                env.error(f"stimulus: ch {plan.ch} seq {spilled.seq} model frequency estimate is off the carrier "
                          f"by {error:+.5f} cycle per symbol")
            if offset is None:
                env.error(f"stimulus: ch {plan.ch} seq {spilled.seq} has no first symbol in the model trace")
            owner.first_offset = offset
    offsets = [part.first_offset for plan in case.plans for part in plan.parts
               if getattr(part, "first_offset", None) is not None]
    if offsets and max(offsets) - min(offsets) > 1.0:
        env.error(f"stimulus: first symbols of the model lie {min(offsets):.2f} to {max(offsets):.2f} samples after "
                  f"their burst starts, more than a sample apart")


async def check_status_estimates(case):
    """Compare the frequency and timing of every status record with the model's."""
    env = case.env
    for job in case.jobs:
        if job.result is None or job.expect is None:
            env.error(f"ch {job.ch} burst {job.ordinal}: no result to compare the estimates of")
            continue
        address = env.layout["status_base"] + job.result["slot"] * records.STATUS_BYTES
        seen = records.parse_status(env.mem.read(address, records.STATUS_BYTES))
        for name in ("freq", "timing"):
            want = job.expect.status_fields[name] & 0xFFFF
            if seen[name] != want:
                env.error(f"ch {job.ch} burst {job.ordinal}: status {name} {seen[name]:#06x}, model {want:#06x}")
        case.log.info("ch %d burst %d: status freq %#06x timing %#06x", job.ch, job.ordinal, seen["freq"],
                      seen["timing"])


@cocotb.test()
async def guard_range_edges(dut):
    """Strong bursts at both edges of the acquisition range, each one minimum guard behind another burst."""
    plans, profiles = edge_plans()
    case = AcquisitionCase(dut, EDGE_SEED, plans, profiles)
    await case.run_checked(check_estimates, check_status_estimates)


def refused_then_edge_plans():
    own = profile_with()
    foreign = profile_with(lead_pat=foreign_lead(own, FOREIGN_EVEN))
    return [
        ChannelPlan(52, [AcqPart(foreign, lead_in=80, frac=0.2, phase=0.3, freq=0.004, esn0_db=20.0, tail=0,
                                 jobs=0, refused=1),
                         AcqPart(own, lead_in=0, phase=1.7, freq=ACQ_RANGE, esn0_db=20.0)]),
        ChannelPlan(53, [AcqPart(foreign, lead_in=90, frac=0.6, phase=-1.1, freq=-0.007, esn0_db=20.0, tail=0,
                                 jobs=0, refused=1),
                         AcqPart(own, lead_in=0, phase=-2.8, freq=-ACQ_RANGE, esn0_db=20.0)]),
    ], {0: own}


@cocotb.test()
async def refused_then_edge(dut):
    """A burst at each range edge one minimum guard behind a strong burst that verification refuses.

    The search runs over the data of the refused burst, so its level must
    not make the next preamble commit early.
    """
    plans, profiles = refused_then_edge_plans()
    case = AcquisitionCase(dut, EDGE_SEED, plans, profiles)
    await case.run_checked(check_estimates, check_status_estimates)


def weak_behind_strong_plans():
    profile = profile_with()
    strong = {"esn0_db": OPERATING_ESN0_DB, "gain_db": 20.0 - OPERATING_ESN0_DB, "level": WEAK_LEVEL, "tail": 0}
    weak = {"esn0_db": OPERATING_ESN0_DB, "level": WEAK_LEVEL, "lead_in": 0}
    return [
        ChannelPlan(54, [AcqPart(profile, lead_in=80, frac=0.5, phase=0.2, freq=0.003, **strong),
                         AcqPart(profile, phase=2.1, freq=-0.006, **weak)]),
        ChannelPlan(55, [AcqPart(profile, lead_in=85, frac=0.1, phase=-0.9, freq=-0.004, **strong),
                         AcqPart(profile, phase=-0.5, freq=ACQ_RANGE, **weak)]),
    ], {0: profile}


@cocotb.test()
async def weak_behind_strong(dut):
    """A burst at the operating point one minimum guard behind a burst 19.2 dB stronger, in the same noise."""
    plans, profiles = weak_behind_strong_plans()
    case = AcquisitionCase(dut, WEAK_SEED, plans, profiles)
    await case.run_checked()


def noise_plans(seed):
    """Preambles with no lead behind them, at several strengths."""
    profile = profile_with()
    rng = np.random.default_rng(seed)
    plans = []
    for ch, esn0_db in ((22, 16.0), (23, 12.0), (88, 10.0), (89, 8.0), (120, 6.0), (121, 4.0)):
        parts = [AcqPart(profile, lead_in=int(rng.integers(60, 100)), frac=float(rng.uniform(0, 1)),
                         phase=float(rng.uniform(-np.pi, np.pi)), freq=float(rng.uniform(-ACQ_RANGE, ACQ_RANGE)),
                         esn0_db=esn0_db, cut_after=burst.PREAMBLE_LEN, tail=100, jobs=0, refused=None)
                 for _ in range(3)]

        # End in noise long enough for a verified preamble to finish its burst
        parts.append(AcqPart(profile, lead_in=0, cut_after=0, tail=SETTLE_SAMPLES, jobs=0, refused=None))
        plans.append(ChannelPlan(ch, parts))
    return plans, {0: profile}


def check_all_refused(case):
    """Require the stimulus to reach verification and every detection to be refused there.

    A detection of noise in the last samples of a stream is never verified,
    so it is left out of the count.
    """
    detects = sum(1 for plan in case.plans for n in plan.run.detects if n < len(plan.re) - UNVERIFIED_SAMPLES)
    refused = sum(len(plan.run.false_alarms) for plan in case.plans)
    case.log.info("model: %d detections, %d refused by verification", detects, refused)
    if refused == 0 or refused < detects:
        case.env.error(f"stimulus: the model refuses {refused} of {detects} detections, the test requires every "
                       f"detection refused and at least one")


@cocotb.test()
async def preamble_like_noise(dut):
    """Preambles followed by noise make no job, and every detection of them is counted as a false alarm."""
    plans, profiles = noise_plans(NOISE_SEED)
    case = AcquisitionCase(dut, NOISE_SEED, plans, profiles)
    await case.run_checked(check_all_refused)


@cocotb.test()
async def preamble_like_noise_second(dut):
    """The same stimulus on a second draw of noise and offsets."""
    plans, profiles = noise_plans(NOISE_SEED_SECOND)
    case = AcquisitionCase(dut, NOISE_SEED_SECOND, plans, profiles)
    await case.run_checked(check_all_refused)


def false_candidate_plans():
    profile = profile_with()
    return [
        ChannelPlan(80, [AcqPart(profile, lead_in=280, frac=0.4, phase=1.0, freq=0.005, esn0_db=14.0,
                                 decoy_ahead=140, decoy_phase=2.0, refused=1)]),
    ], {0: profile}


@cocotb.test()
async def false_candidate(dut):
    """A copy of the preamble 140 samples ahead of a burst is refused by verification, and the burst decoded."""
    plans, profiles = false_candidate_plans()
    case = AcquisitionCase(dut, DECOY_SEED, plans, profiles)
    await case.run_checked()


def near_candidate_plans():
    profile = profile_with()
    return [
        ChannelPlan(81, [AcqPart(profile, lead_in=250, frac=0.1, phase=-0.7, freq=-0.012, esn0_db=14.0,
                                 decoy_ahead=30, decoy_phase=-2.5)]),
    ], {0: profile}


@cocotb.test()
async def false_candidate_near(dut):
    """A copy of the preamble 30 samples ahead of a burst, while the real preamble arrives, costs no burst."""
    plans, profiles = near_candidate_plans()
    case = AcquisitionCase(dut, DECOY_SEED, plans, profiles)
    await case.run_checked()


def false_commit_plans():
    profile = profile_with()
    return [
        ChannelPlan(82, [AcqPart(profile, lead_in=280, frac=0.4, phase=1.0, freq=0.005, esn0_db=14.0,
                                 decoy_ahead=60, decoy_phase=2.0, refused=None)]),
    ], {0: profile}


@cocotb.test()
async def false_commit_ahead(dut):
    """A decoy preamble 60 samples ahead of a burst must not cost the burst."""
    plans, profiles = false_commit_plans()
    case = AcquisitionCase(dut, DECOY_SEED, plans, profiles)
    await case.run_checked()


def foreign_lead(profile, positions):
    mask = sum(1 << n for n in positions)
    return profile.lead_pat ^ mask


def spread(count, first, last):
    """count positions spread evenly over first to last."""
    width = last - first + 1
    return [first + int((n + 0.5) * width / count) for n in range(count)]


def lead_distance(own, other):
    """Distance H of two lead patterns over the verified symbols, as the build's verification sees it."""
    flips = own ^ other
    plain = sum((flips >> n) & 1 for n in VERIFIED_LEAD)
    if not FADE_EN:
        return plain
    inverted = sum(((flips >> n) & 1) ^ (n in FADE_INVERTED_LEAD) for n in VERIFIED_LEAD)
    return min(plain, inverted)


# Lead symbols flipped for the foreign leads, evenly over the verified lead
# symbols and as one block at their start
FOREIGN_EVEN = spread(LEAD_DISTANCE, VERIFIED_LEAD[0], VERIFIED_LEAD[-1])
FOREIGN_BLOCK = list(range(VERIFIED_LEAD[0], VERIFIED_LEAD[0] + LEAD_DISTANCE))


def foreign_plans():
    own = profile_with()
    even = profile_with(lead_pat=foreign_lead(own, FOREIGN_EVEN))
    block = profile_with(lead_pat=foreign_lead(own, FOREIGN_BLOCK))
    return [
        ChannelPlan(70, [AcqPart(even, lead_in=90, frac=0.4, phase=1.0, freq=0.005, esn0_db=20.0, tail=120,
                                 jobs=0, refused=1)]),
        ChannelPlan(71, [AcqPart(even, lead_in=85, frac=0.1, phase=-2.0, freq=-0.009, esn0_db=20.0)],
                    profile_index=2),
        ChannelPlan(72, [AcqPart(block, lead_in=95, frac=0.7, phase=2.6, freq=0.014, esn0_db=20.0, tail=120,
                                 jobs=0, refused=1)]),
    ], {0: own, 2: even}


@cocotb.test()
async def foreign_lead_refused(dut):
    """Bursts whose lead is another profile's, at Hamming distance LEAD_DISTANCE, are refused and counted.

    Channel 71 takes the same foreign lead as its own profile and must
    decode it, which shows that the burst itself is sound.
    """
    plans, profiles = foreign_plans()
    case = AcquisitionCase(dut, FOREIGN_SEED, plans, profiles)

    def check_distances(case):
        for plan in plans:
            own = profiles[plan.profile_index].lead_pat
            sent = plan.parts[0].profile.lead_pat
            distance = lead_distance(own, sent)
            case.log.info("ch %d: lead %#08x on a channel of profile %d, distance %d", plan.ch, sent,
                          plan.profile_index, distance)
            if sent != own and distance != LEAD_DISTANCE:
                case.env.error(f"stimulus: ch {plan.ch} lead lies at distance {distance}, not {LEAD_DISTANCE}")

    await case.run_checked(check_distances)


# pytest entry points
def expected_failure(testcase, reason):
    """A case that must fail on the model's own outcome alone; any other failure fails it."""
    return pytest.param(testcase, marks=pytest.mark.xfail(strict=True, raises=ModelOutcomeMiss, reason=reason))


NOISE_VERIFIED = ("verification passes the noise behind one of the 18 preambles that have no lead and makes a job, "
                  "in the model too")
LOST_BEHIND_DECOY = ("the decoy is committed before the real preamble peaks and refused only after that preamble has "
                     "passed, so the burst is lost, in the model too")
FULL_TESTS = ["weak_burst", "guard_range_edges", "refused_then_edge", "weak_behind_strong", "preamble_like_noise",
              expected_failure("preamble_like_noise_second", NOISE_VERIFIED),
              "false_candidate", "false_candidate_near",
              expected_failure("false_commit_ahead", LOST_BEHIND_DECOY), "foreign_lead_refused"]
LEAN_TESTS = ["weak_burst", "guard_range_edges", "refused_then_edge",
              "weak_behind_strong", "preamble_like_noise",
              expected_failure("preamble_like_noise_second", NOISE_VERIFIED),
              "false_candidate", "false_candidate_near",
              expected_failure("false_commit_ahead", LOST_BEHIND_DECOY), "foreign_lead_refused"]


test_acquisition, test_acquisition_lean = top_entries("test_acquisition", FULL_TESTS, LEAN_TESTS)
