"""Link measurement common code."""

import argparse
import math
import multiprocessing
import os
import sys
import time
import traceback
from dataclasses import dataclass, field, fields, replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model import burst, channel, decoder, decoder_batch, float_rx, frontend  # noqa: E402

LEVEL = 512.0
BER_TARGET = 1e-4
MIN_ERRORS = 100

# Interleaver coefficients by K; 365 and 522 give the widest spread at N = 2,088
# among QPPs whose quadratic term is not N/2.
QPP = {64: (101, 42), 1024: (365, 522)}

# Acquisition range of carrier frequency, in cycles per symbol
ACQ_FREQ_RANGE = 0.019

# Noise ahead of a burst, in samples. Acquisition needs 128 samples of history
# and a settled noise estimate before it can detect.
LEAD_IN = (192.0, 256.0)


@dataclass
class Counts:
    bursts: int = 0
    bits: int = 0
    bit_errors: int = 0
    burst_errors: int = 0
    missed: int = 0
    false_jobs: int = 0
    model_errors: int = 0
    messages: list = field(default_factory=list)

    def add(self, other):
        for item in fields(self):
            if item.name == "messages":
                self.messages += other.messages
            else:
                setattr(self, item.name, getattr(self, item.name) + getattr(other, item.name))

    @property
    def ber(self):
        return self.bit_errors / self.bits if self.bits else math.nan

    @property
    def bler(self):
        return self.burst_errors / self.bursts if self.bursts else math.nan

    @property
    def miss_rate(self):
        return self.missed / self.bursts if self.bursts else math.nan


# Settings
def link_profile(k, **changes):
    if k not in QPP:
        raise ValueError(f"no interleaver coefficients for K = {k}")
    f1, f2 = QPP[k]
    base = dict(k=k, d=32, p=4, lead_len=24, lead_pat=0x00B5A6C3, pilot_pat=0x6, f1=f1, f2=f2, iter_limit=6,
                verify_thr=0x8000)
    base.update(changes)
    return burst.Profile(**base)


def link_config(profile, fade_en, changes):
    """Front-end settings of the top-level tests, with command-line changes on top."""
    settings = dict(acq_thr=72, noise_shift=8, snr_shift=6)
    settings.update(changes)
    cfg = frontend.Config(prof=[[profile, profile] for _ in range(8)], fade_en=fade_en)
    for name, value in settings.items():
        if not hasattr(cfg, name):
            raise ValueError(f"front-end config has no field {name}")
        setattr(cfg, name, value)
    return cfg


def maxstar_table(llr_unit=1.0):
    """Max* table for LLRs of llr_unit steps per natural LLR unit.

    Metrics count half LLR steps, and entry i serves metric differences 2i
    and 2i + 1, so it is taken at 2i + 0.5.
    """
    scale = 2.0 * llr_unit
    return [min(15, int(round(scale * math.log1p(math.exp(-(2 * i + 0.5) / scale))))) for i in range(8)]


def burst_symbols(profile):
    """Transmitted symbols that carry the burst's energy (preamble to the last data symbol)."""
    return burst.PREAMBLE_LEN + profile.lead_len + profile.num_syms


def esn0_of(ebn0_db, profile):
    return float(channel.esn0_from_ebn0(ebn0_db, profile.k, burst_symbols(profile)))


def parse_changes(items):
    changes = {}
    for item in items or []:
        name, _, value = item.partition("=")
        changes[name] = int(value, 0)
    return changes


# Receivers
def ideal_samples(bst, esn0_db, rng, fade=None):
    """12-bit samples of a burst that starts on sample 0 with no carrier offset."""
    impairments = channel.Impairments(delay=0.0, esn0_db=esn0_db)
    samples, _ = channel.receive(bst, 2 * len(bst.alpha), impairments, rng, fade=fade)
    i_val, q_val = burst.quantize_iq(samples, LEVEL)
    return impairments, i_val, q_val


def ideal_fixed_job(cfg, profile, i_val, q_val):
    """Spilled burst of fol_mf fed with ideally synchronized interpolants.

    Ideal means the true timing, carrier phase and frequency and unit gain.
    Every interpolant lies on the burst's own half-symbol grid, at the level
    fol_sync gives at unit NCO gain (four times the input sample). The
    interpolants start half a symbol ahead of the first strobe after
    detection, at t = 24 + LEAD_LEN, and fol_fade is left out.
    """
    common = frontend.COMMON.unpack(0)
    common.update(mode=frontend.MODE_VERIFY, hold=1)
    record = frontend.make_rec(common, 0)
    spill = frontend.Spill(ring_size_pages=16)
    first = 2 * (24 + profile.lead_len) - 1
    for m in range(first, len(i_val)):
        value = (max(-32768, min(32767, 4 * int(i_val[m]))), max(-32768, min(32767, 4 * int(q_val[m]))))
        tok = frontend.Token(valid=1, ch=0, rec=record, interp_cnt=1, interp_strobe=int(m % 2 == 0),
                             interp=[value, (0, 0)])
        tok = frontend.mf_step(tok, cfg)
        done = spill.token(tok, cfg, m)
        if done is not None:
            return done
        record = tok.rec
        if frontend.rec_common(record)["mode"] == frontend.MODE_SEARCH:
            return None
    return None


def aligned(spilled, bst):
    """The job starts on the burst's first data symbol (sign agreement peaks at no shift)."""
    signs = np.sign(np.asarray(spilled.llrs, dtype=np.int64))
    truth = bst.p
    start = bst.spill_start
    count = len(signs) - 4
    scores = [np.mean(signs[2:2 + count] == truth[start + 2 + shift:start + 2 + shift + count])
              for shift in range(-2, 3)]
    return int(np.argmax(scores)) == 2


def decode_fixed(profile, spilled, table):
    """Decisions of every spilled burst, decoded together."""
    if not spilled:
        return np.zeros((0, profile.k), dtype=np.int64)
    job = decoder.Job.from_header(spilled[0].fields)
    llrs = np.array([b.llrs for b in spilled], dtype=np.int64)
    isi_w = [decoder.to_signed(b.fields["isi_w"], 8) for b in spilled]
    start_state = [decoder.Job.from_header(b.fields).start_state for b in spilled]
    result = decoder_batch.decode_batch(job, llrs, isi_w=isi_w, start_state=start_state, maxstar_table=table)
    return result.decisions[:, :profile.k]


def count_decoded(counts, infos, decisions, profile):
    for info, decided in zip(infos, decisions):
        errors = int(np.count_nonzero(decided != info))
        counts.bits += profile.k
        counts.bit_errors += errors
        counts.burst_errors += int(errors > 0)


def run_float(task, rng, counts):
    profile = task["profile"]
    esn0_db = esn0_of(task["ebn0"], profile)
    infos, llrs, weights, states = [], [], [], []
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        impairments, i_val, q_val = ideal_samples(bst, esn0_db, rng)
        result = float_rx.front_end((i_val + 1j * q_val) / LEVEL, bst, impairments)
        infos.append(bst.info)
        llrs.append(result.llr)
        weights.append(result.isi_weight)
        states.append(bst.start_state)
    job = decoder.Job(k=profile.k, num_syms=len(llrs[0]), d=profile.d, p=profile.p, pilot_pat=profile.pilot_pat,
                      start_state=states[0], gen0=profile.gen0, gen1=profile.gen1, f1=profile.f1, f2=profile.f2,
                      iter_limit=profile.iter_limit, isi_w=0)
    result = decoder_batch.float_decode_batch(job, np.array(llrs), np.array(weights), start_state=states)
    counts.bursts += task["count"]
    count_decoded(counts, infos, result.decisions[:, :profile.k], profile)


def run_fixed(task, rng, counts):
    profile = task["profile"]

    # Detection is given, so verification must pass
    cfg = link_config(replace(profile, verify_thr=0), False, task["config"])
    esn0_db = esn0_of(task["ebn0"], profile)
    infos, spilled = [], []
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        _, i_val, q_val = ideal_samples(bst, esn0_db, rng)
        done = ideal_fixed_job(cfg, profile, i_val, q_val)
        counts.bursts += 1
        if done is None:
            counts.missed += 1
            counts.burst_errors += 1
            continue
        infos.append(bst.info)
        spilled.append(done)
    count_decoded(counts, infos, decode_fixed(profile, spilled, task["table"]), profile)


def run_sync(task, rng, counts):
    """The whole front end on one channel per burst, from a clean search."""
    profile = task["profile"]
    cfg = link_config(profile, task["fade_en"], task["config"])
    esn0_db = esn0_of(task["ebn0"], profile)
    rate_max = 2.0 * min(cfg.doppler_rate_max, 2047) / 2 ** 32
    infos, spilled = [], []
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        impairments = channel.random_impairments(rng, max_freq=task["max_freq"], max_rate=rate_max,
                                                 delay_range=LEAD_IN, esn0_db=esn0_db, doppler=task.get("doppler"))
        total = int(impairments.delay) + 2 * len(bst.alpha) + 32
        samples, _ = channel.receive(bst, total, impairments, rng)
        i_val, q_val = burst.quantize_iq(samples, LEVEL)
        counts.bursts += 1
        try:
            run = frontend.run_channel(0, list(zip(i_val.tolist(), q_val.tolist())), cfg)
        except Exception as exc:
            counts.model_errors += 1
            counts.missed += 1
            counts.burst_errors += 1
            counts.messages.append(f"front-end model error: {type(exc).__name__}: {exc}")
            continue
        good = [b for b in run.bursts if aligned(b, bst)]
        counts.false_jobs += len(run.bursts) - len(good)
        if not good:
            counts.missed += 1
            counts.burst_errors += 1
            continue
        infos.append(bst.info)
        spilled.append(good[0])
    count_decoded(counts, infos, decode_fixed(profile, spilled, task["table"]), profile)


RECEIVERS = {"float": run_float, "fixed": run_fixed, "sync": run_sync}


def run_task(task):
    counts = Counts()
    rng = np.random.default_rng(task["seed"])
    try:
        RECEIVERS[task["receiver"]](task, rng, counts)
    except Exception:
        counts.model_errors += 1
        counts.messages.append(traceback.format_exc())
    return counts


# Sweeps
class Runner:
    """Pool of workers and the seed stream of one measurement."""

    def __init__(self, jobs, seed):
        self.jobs = jobs
        self.seed = seed
        self.serial = 0
        self.pool = multiprocessing.get_context("fork").Pool(jobs)
        self.started = time.time()

    def close(self):
        self.pool.close()
        self.pool.join()

    def run(self, base, chunks, chunk):
        tasks = []
        for _ in range(chunks):
            self.serial += 1
            tasks.append(dict(base, count=chunk, seed=[self.seed, self.serial]))
        total = Counts()
        for counts in self.pool.imap_unordered(run_task, tasks):
            total.add(counts)
        return total

    def point(self, base, chunk, min_bursts, max_bursts, min_errors=MIN_ERRORS):
        """Run one Eb/N0 point until it has min_errors bit errors and min_bursts bursts."""
        total = Counts()
        chunks = self.jobs
        while True:
            total.add(self.run(base, chunks, chunk))
            for message in dict.fromkeys(total.messages):
                print(f"  error: {message.strip()}", flush=True)
            total.messages = []
            if total.model_errors or total.bursts >= max_bursts:
                break
            if total.bit_errors >= min_errors and total.bursts >= min_bursts:
                break
            per_burst = max(total.bit_errors, 1) / total.bursts
            wanted = max(min_bursts - total.bursts, 1.1 * (min_errors - total.bit_errors) / per_burst)
            wanted = min(wanted, max_bursts - total.bursts)
            chunks = max(1, math.ceil(wanted / chunk / self.jobs)) * self.jobs
        return total


@dataclass
class Point:
    ebn0: float
    esn0: float
    counts: Counts


def report_point(label, point):
    c = point.counts
    print(f"  {label}: Eb/N0 {point.ebn0:6.2f} dB (Es/N0 {point.esn0:6.2f} dB)  bursts {c.bursts:6d}  "
          f"bit errors {c.bit_errors:6d}/{c.bits:9d}  BER {c.ber:9.3e}  BLER {c.bler:8.3e}  missed {c.missed}",
          flush=True)


def crossing(points, target=BER_TARGET):
    """Eb/N0 where log BER falls through target, between the two points around it."""
    ordered = sorted(points, key=lambda p: p.ebn0)
    for low, high in zip(ordered, ordered[1:]):
        if low.counts.ber >= target > high.counts.ber:
            if high.counts.bit_errors == 0:
                return high.ebn0
            span = math.log10(low.counts.ber) - math.log10(high.counts.ber)
            return low.ebn0 + (math.log10(low.counts.ber) - math.log10(target)) / span * (high.ebn0 - low.ebn0)
    return None


def next_ebn0(points, step, target=BER_TARGET):
    """Next point: a secant step to just past the predicted crossing, or a plain step."""
    ordered = sorted(points, key=lambda p: p.ebn0)
    above = [p for p in ordered if p.counts.ber >= target]
    below = [p for p in ordered if p.counts.ber < target]
    if not above:
        return ordered[0].ebn0 - step
    top = above[-1]
    if below:
        return None
    if len(above) >= 2 and above[-2].counts.ber > top.counts.ber > 0:
        slope = (math.log10(top.counts.ber) - math.log10(above[-2].counts.ber)) / (top.ebn0 - above[-2].ebn0)
        predicted = top.ebn0 + (math.log10(target) - math.log10(top.counts.ber)) / slope
        return round(min(max(predicted + 0.05, top.ebn0 + 0.1), top.ebn0 + 2 * step), 2)
    return top.ebn0 + step


def sweep(runner, label, base, start, step, chunk, min_bursts, max_bursts, max_points=12):
    """Points around BER 1e-4 and the interpolated Eb/N0 there (None if not bracketed)."""
    points = []
    ebn0 = start
    while ebn0 is not None and len(points) < max_points:
        counts = runner.point(dict(base, ebn0=ebn0), chunk, min_bursts, max_bursts)
        point = Point(ebn0, esn0_of(ebn0, base["profile"]), counts)
        points.append(point)
        report_point(label, point)
        if counts.model_errors:
            break
        ebn0 = next_ebn0(points, step)
    return points, crossing(points)


def short_points(points):
    """Points that stopped before MIN_ERRORS bit errors."""
    return [p for p in points if p.counts.bit_errors < MIN_ERRORS]


def add_common_arguments(parser):
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="worker processes")
    parser.add_argument("--seed", type=int, default=1, help="seed of the burst stream")
    parser.add_argument("--build", choices=["default", "lean", "both"], default="both")
    parser.add_argument("--set", action="append", metavar="FIELD=VALUE",
                        help="change a front-end config field, for example --set acq_thr=80")
    parser.add_argument("--profile", action="append", metavar="FIELD=VALUE",
                        help="change a burst profile field, for example --profile p=8")
    parser.add_argument("--llr-unit", type=float, default=1.0,
                        help="LLR steps per natural LLR unit, which sets the max* table")


def builds(args):
    return ["default", "lean"] if args.build == "both" else [args.build]


def build_table(build, args):
    return maxstar_table(args.llr_unit) if build == "default" else None


def header(title, args):
    print(f"{title}: jobs {args.jobs}, seed {args.seed}, builds {', '.join(builds(args))}", flush=True)
    print(f"max* table of the default build: {maxstar_table(args.llr_unit)}", flush=True)


def argument_parser(description):
    return argparse.ArgumentParser(description=description)


def elapsed(runner):
    return f"{time.time() - runner.started:.0f} s"




# Verdicts
def check_points(points, label):
    """Failures of a sweep: model errors, points short of errors, no crossing."""
    failures = []
    if any(p.counts.model_errors for p in points):
        failures.append(f"{label}: the model raised an error")
    for p in short_points(points):
        failures.append(f"{label}: Eb/N0 {p.ebn0:.2f} dB stopped at {p.counts.bit_errors} bit errors")
    if crossing(points) is None:
        failures.append(f"{label}: BER 1e-4 not bracketed")
    return failures


def judge(label, measured, reference, limit_db):
    if measured is None or reference is None:
        print(f"MISS {label}: no Eb/N0 at BER 1e-4 to compare", flush=True)
        return [f"{label}: not measured"]
    loss = measured - reference
    verdict = "PASS" if loss <= limit_db else "MISS"
    print(f"{verdict} {label} {loss:.2f} dB (Eb/N0 {measured:.2f} dB against {reference:.2f} dB, "
          f"target at most {limit_db} dB)", flush=True)
    return [] if verdict == "PASS" else [f"{label} {loss:.2f} dB above {limit_db} dB"]


def finish(name, failures, runner):
    print(f"{name}: wall time {elapsed(runner)}", flush=True)
    for failure in failures:
        print(f"  {failure}", flush=True)
    print(f"{name}: {'FAIL' if failures else 'all targets met'}", flush=True)
    return 1 if failures else 0
