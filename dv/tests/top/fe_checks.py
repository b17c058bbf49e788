"""Front-end stimulus, expectations and spill checks"""

import logging
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from model import burst, channel, frontend, records

LEVEL = 512.0
SPS = 2
RING_SPAN_CH = 128

FRONT_END_COUNTERS = ("OVERFLOW", "DETECT", "FALSE_ALARM", "RING_FULL", "PEND_DROP", "SPILL_ERR",
                      "JOB_CREATED")
ERROR_INTERRUPTS = ("OVERFLOW", "RING_FULL", "PEND_DROP", "SPILL_ERR", "OUT_ERR", "FETCH_ERR",
                    "JOB_ABORTED")


@dataclass
class Part:
    """One stretch of a channel's stream: noise, then a burst at a fractional delay.

    cut_after stops the transmitted waveform after that many symbols of the
    burst, which leaves a preamble and part of the lead in noise, and ends
    the part tail samples later.
    """

    profile: burst.Profile
    lead_in: int
    frac: float = 0.0
    phase: float = 0.0
    freq: float = 0.0
    esn0_db: float = 14.0
    cut_after: int = None
    tail: int = 40
    bits: np.ndarray = None
    start: int = 0
    end: int = 0
    tx: burst.Burst = None

    @property
    def false_alarm(self):
        return self.cut_after is not None


def received(part, rng, level=LEVEL):
    """12-bit I and Q of one part, noise over every sample."""
    bst = part.tx
    delay = part.lead_in + part.frac
    length = part.lead_in + SPS * len(bst.alpha) + part.tail
    if part.cut_after is not None:
        length = part.lead_in + SPS * part.cut_after + part.tail
    t = (np.arange(length) - delay) / SPS
    signal = burst.waveform(bst, t) * np.exp(1j * (part.phase + 2 * np.pi * part.freq * t))
    if part.cut_after is not None:
        signal[t >= part.cut_after] = 0
    if part.esn0_db is not None:
        signal = channel.awgn(signal, part.esn0_db, rng)
    return burst.quantize_iq(signal, level)


def build_stream(parts, rng):
    """Samples of one channel, every part placed after the previous one."""
    re_parts, im_parts = [], []
    offset = 0
    for part in parts:
        if part.bits is None:
            part.bits = rng.integers(0, 2, part.profile.k)
        part.tx = burst.build_burst(part.bits, part.profile)
        re_samples, im_samples = received(part, rng)
        part.start = offset + part.lead_in
        part.end = offset + len(re_samples)
        offset = part.end
        re_parts.append(re_samples)
        im_parts.append(im_samples)
    return np.concatenate(re_parts), np.concatenate(im_parts)


@dataclass
class ChannelPlan:
    ch: int
    parts: list
    profile_index: int = 0
    re: np.ndarray = None
    im: np.ndarray = None
    run: frontend.ChannelRun = None
    matched: list = field(default_factory=list)


def run_model(plans, cfg, ring_pages):
    """Run the front-end model on every channel's whole stream."""
    streams = {plan.ch: list(zip(plan.re.tolist(), plan.im.tolist())) for plan in plans}
    runs = frontend.expected_front_end(streams, cfg, ring_size_pages=ring_pages)
    for plan in plans:
        plan.run = runs[plan.ch]
    return runs


def match_bursts(plan):
    """Pair every model burst with the transmitted part that holds its last sample."""
    plan.matched = []
    for spilled in plan.run.bursts:
        owner = None
        for part in plan.parts:
            if part.start - 64 <= spilled.last_sample < part.end:
                owner = part
        plan.matched.append((spilled, owner))
    return plan.matched


def soundness(plan, log):
    """Problems of the stimulus itself, as the model sees it."""
    problems = []
    match_bursts(plan)
    owners = [owner for _, owner in plan.matched]
    for index, part in enumerate(plan.parts):
        hits = sum(1 for owner in owners if owner is part)
        if part.false_alarm:
            # Count a refusal up to the next part, because verification can end after the cut
            stop = plan.parts[index + 1].start if index + 1 < len(plan.parts) else len(plan.re)
            inside = [n for n in plan.run.false_alarms if part.start <= n < stop]
            if hits or not inside:
                problems.append(f"ch {plan.ch}: part {index} should be a false alarm, but the model spills "
                                f"{hits} bursts and rejects {len(inside)} detections in it")
        elif hits != 1:
            problems.append(f"ch {plan.ch}: part {index} (burst at sample {part.start}) gives {hits} spilled "
                            f"bursts in the model, expected 1")
    for spilled, owner in plan.matched:
        if owner is not None and not owner.false_alarm:
            errors = int(np.sum((np.asarray(spilled.llrs) >= 0) != (owner.tx.spilled_p > 0)))
            log.info("ch %d: model burst seq %d, detect at sample %s, last at %s, %d hard errors in %d LLRs",
                     plan.ch, spilled.seq, spilled.detect_sample, spilled.last_sample, errors,
                     len(spilled.llrs))
    return problems


def expected_counters(plans):
    """Front-end counters the model gives for the whole stimulus."""
    return {
        "OVERFLOW": 0,
        "DETECT": sum(len(plan.run.detects) for plan in plans),
        "FALSE_ALARM": sum(len(plan.run.false_alarms) for plan in plans),
        "RING_FULL": sum(plan.run.ring_full for plan in plans),
        "PEND_DROP": 0,
        "SPILL_ERR": 0,
        "JOB_CREATED": sum(len(plan.run.bursts) for plan in plans),
    }


def header_diff(seen, want):
    """Names of the header fields that differ, with seen and model values."""
    got = frontend.parse_header(seen)
    exp = frontend.parse_header(want)
    return ", ".join(f"{name} {got[name]} (model {exp[name]})" for name in exp if got.get(name) != exp[name])


@dataclass
class ExpectedWrite:
    offset: int
    data: bytes
    seq: int
    half: int
    first_symbol: int
    count: int
    done_sample: int
    beats_seen: int = 0
    seen: bytearray = field(default_factory=bytearray)

    @property
    def label(self):
        if self.half is None:
            return f"burst seq {self.seq} header"
        return f"burst seq {self.seq} half {self.half} (symbols {self.first_symbol} to " \
               f"{self.first_symbol + self.count - 1})"


def symbol_samples(plan, cfg, ring_pages):
    """Sample index at which the model outputs every spilled symbol, per burst in order."""
    samples = list(zip(plan.re.tolist(), plan.im.tolist()))
    run = frontend.run_channel(plan.ch, samples, cfg, spill=frontend.Spill(ring_pages), trace=True)
    per_burst, current = [], {}
    for index, stages in enumerate(run.trace):
        tok = stages["mf"]
        if tok.verify_pass:
            current = {}
        if tok.sym_valid:
            current[tok.sym_idx] = index
            if tok.sym_last:
                per_burst.append(current)
                current = {}
    return per_burst


class SpillMonitor:
    """Compares every spill write beat in the ring area with the model, channel by channel, in order.

    The memory model reports a write one 8-byte beat at a time, so the
    expected writes are followed beat by beat. The channel's sample count at
    the first beat of a write is checked against the sample with which the
    model completes that half, which shows a detection or verification made
    at another sample.
    """

    def __init__(self, env, plans, layout, cfg, latency_samples=4, max_errors_per_channel=8):
        self.env = env
        self.log = logging.getLogger("cocotb.spill")
        self.base = layout["ring_base"]
        self.ring_bytes = layout["ring_size"] * 4096
        self.latency = latency_samples
        self.max_errors = max_errors_per_channel
        self.expected = {}
        self.beats = {}
        self.errors = {}
        self.bursts_ok = {}
        self.bad_bursts = set()
        for plan in plans:
            timing = symbol_samples(plan, cfg, layout["ring_size"])
            queue = deque()
            for number, spilled in enumerate(plan.run.bursts):
                sample_of = timing[number] if number < len(timing) else {}
                halves = -(-len(spilled.llrs) // 16)
                for index, (offset, data) in enumerate(spilled.writes):
                    if index < halves:
                        count = min(16, len(spilled.llrs) - 16 * index)
                        done = sample_of.get(16 * index + count - 1)
                        queue.append(ExpectedWrite(offset, bytes(data), spilled.seq, index, 16 * index, count, done))
                    else:
                        done = sample_of.get(len(spilled.llrs) - 1)
                        queue.append(ExpectedWrite(offset, bytes(data), spilled.seq, None, 0, 0, done))
            self.expected[plan.ch] = queue
            self.beats[plan.ch] = 0
            self.errors[plan.ch] = 0
            self.bursts_ok[plan.ch] = []
        env.mem.write_listeners.append(self._on_write)

    def _error(self, ch, message):
        self.errors[ch] = self.errors.get(ch, 0) + 1
        if self.errors[ch] <= self.max_errors:
            self.env.error(f"ch {ch} {message}")
        elif self.errors[ch] == self.max_errors + 1:
            self.env.error(f"ch {ch}: further spill mismatches of the channel are not listed")

    def _on_write(self, address, data):
        if not self.base <= address < self.base + RING_SPAN_CH * self.ring_bytes:
            return
        ch = (address - self.base) // self.ring_bytes
        offset = (address - self.base) % self.ring_bytes
        self.beats[ch] = self.beats.get(ch, 0) + 1
        queue = self.expected.get(ch)
        if not queue:
            self._error(ch, f": spill write beat at ring offset {offset:#x} that the model does not make "
                            f"({self.beats[ch]} beats of the channel seen)")
            return
        want = queue[0]
        sent = self.env.source.sent.get(ch, 0)

        # Check the address and timing at the first beat
        if want.beats_seen == 0:
            if want.done_sample is not None and not want.done_sample < sent <= want.done_sample + self.latency:
                self._error(ch, f"{want.label}: written when {sent} samples of the channel had been sent, the "
                                f"model completes it with sample {want.done_sample} (index from 0)")
        expected_offset = want.offset + 8 * want.beats_seen
        if offset != expected_offset:
            self._error(ch, f"{want.label}: beat {want.beats_seen} written at ring offset {offset:#x}, model "
                            f"expects {expected_offset:#x}")
            self.bad_bursts.add((ch, want.seq))
        want.seen += bytes(data)
        want.beats_seen += 1
        if len(want.seen) < len(want.data):
            return
        queue.popleft()

        # Compare the whole write
        seen = bytes(want.seen[:len(want.data)])
        if seen == want.data:
            if want.half is None and (ch, want.seq) not in self.bad_bursts:
                self.bursts_ok[ch].append(want.seq)
                self.log.info("ch %d: burst seq %d spilled, header and every LLR match the model", ch, want.seq)
            return
        self.bad_bursts.add((ch, want.seq))
        if want.half is None:
            self.env.error(f"ch {ch} {want.label} differs: {header_diff(seen, want.data)}")
            return
        got = records.parse_llrs(seen, 16)
        model = records.parse_llrs(want.data, 16)
        wrong = [n for n in range(16) if got[n] != model[n]]
        first = wrong[0]
        place = "padding byte" if first >= want.count else "symbol"
        self._error(ch, f"{want.label}: {len(wrong)} of 16 bytes differ, first at {place} "
                        f"{want.first_symbol + first}: seen {got[first]}, model {model[first]}; "
                        f"seen {got}, model {model}")

    def missing(self):
        """Report every model write that never appeared."""
        count = 0
        for ch, queue in self.expected.items():
            if queue:
                first = queue[0]
                self.env.error(f"ch {ch}: {len(queue)} spill writes of the model never appeared, first "
                               f"{first.label} at ring offset {first.offset:#x}, due after sample "
                               f"{first.done_sample} ({self.beats[ch]} beats of the channel seen)")
                count += len(queue)
        return count

    def outstanding(self):
        return sum(len(queue) for queue in self.expected.values())
