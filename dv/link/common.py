"""Link measurement common code."""

import argparse
import hashlib
import json
import math
import multiprocessing
import os
import signal
import sys
import time
import traceback
from dataclasses import dataclass, field, fields, replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model import burst, channel, decoder, decoder_batch, float_rx, frontend, mf_batch  # noqa: E402

LEVEL = 512.0

# fol_mf emits LLRs in quarter steps
LLR_UNIT = 4.0
BER_TARGET = 1e-4
MIN_ERRORS = 100

# Bit errors cluster in failed bursts (tens at K = 64, hundreds at K = 1,024), so
# a point also needs a few failed bursts before its BER means anything.
MIN_BURST_ERRORS = 5

# Interleaver coefficients by K; 365 and 522 give the widest spread at N = 2,088
# among QPPs whose quadratic term is not N/2.
QPP = {64: (101, 42), 1024: (365, 522)}

# Carrier offset of the acquisition range, in cycles per symbol
ACQ_FREQ_RANGE = 0.02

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
    detected: int = 0
    slips: int = 0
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

    @property
    def slip_rate(self):
        return self.slips / self.detected if self.detected else math.nan


# Settings
def link_profile(k, **changes):
    if k not in QPP:
        raise ValueError(f"no interleaver coefficients for K = {k}")
    f1, f2 = QPP[k]
    base = dict(k=k, d=32, p=4, lead_len=24, f1=f1, f2=f2, iter_limit=6)
    base.update(changes)
    return burst.with_profile(**base)


def link_config(profile, fade_en, changes):
    """The model's front-end settings, with command-line changes on top."""
    cfg = frontend.Config(prof=[[profile, profile] for _ in range(8)], fade_en=fade_en)
    for name, value in changes.items():
        if not hasattr(cfg, name):
            raise ValueError(f"front-end config has no field {name}")
        setattr(cfg, name, value)
    return cfg


def maxstar_table(llr_unit=LLR_UNIT):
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
def ideal_samples(bst, esn0_db, rng):
    """12-bit samples of a burst that starts on sample 0 with no carrier offset."""
    impairments = channel.Impairments(delay=0.0, esn0_db=esn0_db)
    samples, _ = channel.receive(bst, 2 * len(bst.alpha), impairments, rng)
    i_val, q_val = burst.quantize_iq(samples, LEVEL)
    return impairments, i_val, q_val


def ideal_fixed_job(cfg, profile, i_val, q_val):
    """Spilled burst of fol_mf fed with ideally synchronized interpolants.

    Ideal means the true timing, carrier phase and frequency at unit NCO
    gain. Every interpolant lies on the burst's own half-symbol grid, at four
    times the input sample times the gain of fol_sync for the level that
    acquisition settles on over the preamble (frontend.preamble_level). The
    interpolants start in lead mode half a symbol ahead of the first strobe
    after detection, at t = 37, and fol_fade is left out.
    """
    common = frontend.COMMON.unpack(0)
    common.update(mode=frontend.MODE_LEAD, hold=1)
    record = frontend.make_rec(common, 0)
    spill = frontend.Spill(ring_size_pages=16)
    table, exponent = frontend.sync_gain(frontend.preamble_level(i_val, q_val))
    first = mf_batch.IDEAL_FIRST
    for m in range(first, len(i_val)):
        value = tuple(max(-32768, min(32767, frontend.ideal_interp(int(part[m]), table, exponent)))
                      for part in (i_val, q_val))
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


def decode_variants(task, bursts, missed, infos, spilled, extra=None, ideal=None):
    """Counts of every decoder variant (a max* table or none) on the same spilled bursts.

    With ideal, the ideally synchronized spill of every burst in spilled (or
    None), a burst that fails to decode but whose ideal spill decodes counts
    as a slip.
    """
    results = {}
    for name, table in task["tables"].items():
        counts = Counts(bursts=bursts, missed=missed, burst_errors=missed, **(extra or {}))
        decisions = decode_fixed(task["profile"], spilled, table)
        count_decoded(counts, infos, decisions, task["profile"])
        if ideal is not None:
            counts.detected = len(spilled)
            failed = [n for n, (info, decided) in enumerate(zip(infos, decisions))
                      if np.any(decided != info) and ideal[n] is not None]
            if failed:
                again = decode_fixed(task["profile"], [ideal[n] for n in failed], table)
                counts.slips = sum(int(not np.any(decided != infos[n])) for n, decided in zip(failed, again))
        results[name] = counts
    return results


def ideal_received(bst, samples, impairments):
    """12-bit samples of a received burst with its true timing, carrier and frequency removed.

    The carrier is taken off every sample, and the burst is then shifted by
    its fractional delay with an FFT phase ramp, which keeps the noise
    white, so that sample m lies at t = m/2 from the burst start.
    """
    k = np.arange(len(samples))
    t = (k - impairments.delay) / 2
    base = samples * np.conj(impairments.carrier(t))
    whole = int(np.floor(impairments.delay))
    fraction = impairments.delay - whole
    freqs = np.fft.fftfreq(len(base))
    shifted = np.fft.ifft(np.fft.fft(base) * np.exp(2j * np.pi * freqs * fraction))
    return burst.quantize_iq(shifted[whole:whole + 2 * len(bst.alpha)], LEVEL)


def run_float(task, rng):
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
    counts = Counts(bursts=task["count"])
    count_decoded(counts, infos, result.decisions[:, :profile.k], profile)
    return {"float": counts}


def run_fixed(task, rng):
    profile = task["profile"]

    # Detection is given, so verification must pass
    cfg = link_config(replace(profile, verify_thr=0), False, task["config"])
    esn0_db = esn0_of(task["ebn0"], profile)
    infos, i_rows, q_rows = [], [], []
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        _, i_val, q_val = ideal_samples(bst, esn0_db, rng)
        infos.append(bst.info)
        i_rows.append(i_val)
        q_rows.append(q_val)

    # Filter every burst at once, bit-exact with ideal_fixed_job
    batch = mf_batch.ideal_fixed_batch(cfg, profile, np.array(i_rows), np.array(q_rows))
    infos = [info for info, valid in zip(infos, batch.valid) if valid]
    spilled = batch.spilled()
    return decode_variants(task, task["count"], task["count"] - len(spilled), infos, spilled)


def run_sync(task, rng):
    """The whole front end on one channel per burst, from a clean search."""
    profile = task["profile"]
    cfg = link_config(profile, task["fade_en"], task["config"])
    esn0_db = esn0_of(task["ebn0"], profile)
    rate_max = 2.0 * min(cfg.doppler_rate_max, 2047) / 2 ** 32
    infos, spilled = [], []
    extra = dict(false_jobs=0, model_errors=0, messages=[])
    ideal_rows = []
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        impairments = channel.random_impairments(rng, max_freq=task["max_freq"], max_rate=rate_max,
                                                 delay_range=LEAD_IN, esn0_db=esn0_db, doppler=task.get("doppler"))
        total = int(impairments.delay) + 2 * len(bst.alpha) + 32
        samples, _ = channel.receive(bst, total, impairments, rng)
        i_val, q_val = burst.quantize_iq(samples, LEVEL)
        try:
            run = frontend.run_channel(0, list(zip(i_val.tolist(), q_val.tolist())), cfg)
        except Exception as exc:
            extra["model_errors"] += 1
            extra["messages"].append(f"front-end model error: {type(exc).__name__}: {exc}")
            continue
        good = [b for b in run.bursts if aligned(b, bst)]
        extra["false_jobs"] += len(run.bursts) - len(good)
        if good:
            infos.append(bst.info)
            spilled.append(good[0])
            if not task.get("doppler"):
                ideal_rows.append(ideal_received(bst, samples, impairments))

    # Synchronize the detected bursts ideally on the same samples, to tell slips from decoding errors.
    # Fading has no ideal twin here, so slips are counted in AWGN only.
    ideal = None if task.get("doppler") else []
    if ideal_rows and ideal is not None:
        ideal_cfg = link_config(replace(profile, verify_thr=0), False, task["config"])
        batch = mf_batch.ideal_fixed_batch(ideal_cfg, profile, np.array([r[0] for r in ideal_rows]),
                                           np.array([r[1] for r in ideal_rows]))
        by_row = iter(batch.spilled())
        ideal = [next(by_row) if valid else None for valid in batch.valid]
    return decode_variants(task, task["count"], task["count"] - len(spilled), infos, spilled, extra, ideal)


RECEIVERS = {"float": run_float, "fixed": run_fixed, "sync": run_sync}


def run_task(task):
    rng = np.random.default_rng(task["seed"])
    try:
        return RECEIVERS[task["receiver"]](task, rng)
    except Exception:
        return {None: Counts(bursts=task["count"], model_errors=1, messages=[traceback.format_exc()])}


# Sweeps
class Runner:
    """Pool of workers and the seed stream of one measurement."""

    def __init__(self, jobs, seed):
        self.jobs = jobs
        self.seed = seed
        self.issued = {}
        self.pool = multiprocessing.get_context("fork").Pool(jobs)
        self.started = time.time()
        signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(1))

    def close(self):
        """Stop the workers; every task whose result counts has been collected by now."""
        self.pool.terminate()
        self.pool.join()

    def run(self, base, chunks, chunk):
        """Counts by variant over chunks tasks of chunk bursts each.

        Seeds follow the burst length, Eb/N0 and Doppler spread, so every
        receiver and build sees the same bursts and noise at a point.
        """
        stream = (base["profile"].k, int(round(1000 * base["ebn0"])), int(round(1e6 * (base.get("doppler") or 0))))
        tasks = []
        for _ in range(chunks):
            index = self.issued.get(stream, 0)
            self.issued[stream] = index + 1
            tasks.append(dict(base, count=chunk, seed=[self.seed, *stream, chunk, index]))
        total = {}
        for result in self.pool.imap_unordered(run_task, tasks):
            for name, counts in result.items():
                total.setdefault(name, Counts()).add(counts)
        messages = [message for counts in total.values() for message in counts.messages]
        for message in dict.fromkeys(messages):
            print(f"  error: {message.strip()}", flush=True)
        for counts in total.values():
            counts.messages = []
        if None in total:
            raise RuntimeError("a worker failed, see the error above")
        return total

    def restart(self):
        """Start every seed stream again, for a new receiver."""
        self.issued = {}

    def point(self, base, chunk, min_bursts, max_bursts, needed):
        """Run one Eb/N0 point until every needed variant has its errors.

        A point stops short when the errors would need more than three times
        the bits of a point at the target BER, because it lies too far below
        the target to be worth completing. Rounds at most triple the bursts,
        so a point with few errors early does not overshoot.
        """
        total = {}
        chunks = self.jobs
        bit_limit = 3 * MIN_ERRORS / BER_TARGET
        burst_limit = min(max_bursts, math.ceil(bit_limit / base["profile"].k))
        while True:
            for name, counts in self.run(base, chunks, chunk).items():
                total.setdefault(name, Counts()).add(counts)
            bursts = next(iter(total.values())).bursts
            short = [total[name] for name in needed if not enough(total[name])]
            if bursts >= burst_limit or (not short and bursts >= min_bursts):
                break
            wanted = min_bursts - bursts
            for counts in short:
                per_burst = max(counts.bit_errors, 1) / counts.bursts
                per_burst_error = max(counts.burst_errors - counts.missed, 1) / counts.bursts
                wanted = max(wanted, 1.1 * (MIN_ERRORS - counts.bit_errors) / per_burst,
                             1.1 * (MIN_BURST_ERRORS - counts.burst_errors + counts.missed) / per_burst_error)
            wanted = min(wanted, 2 * bursts, burst_limit - bursts)
            chunks = max(1, math.ceil(wanted / chunk / self.jobs)) * self.jobs
        return total


def enough(counts):
    """A point has the bit errors the target asks for and enough failed bursts to trust them."""
    return counts.bit_errors >= MIN_ERRORS and counts.burst_errors - counts.missed >= MIN_BURST_ERRORS


@dataclass
class Point:
    ebn0: float
    esn0: float
    counts: dict


def report_point(point, variants):
    for name in variants:
        c = point.counts[name]
        print(f"  {name:8s} Eb/N0 {point.ebn0:6.2f} dB (Es/N0 {point.esn0:6.2f} dB)  bursts {c.bursts:6d}  "
              f"bit errors {c.bit_errors:6d}/{c.bits:9d}  BER {c.ber:9.3e}  BLER {c.bler:8.3e}  "
              f"missed {c.missed}" + (f"  slips {c.slips} of {c.detected} detected ({c.slip_rate:.2e})"
                                      if c.detected else ""), flush=True)


def complete(point, name):
    return enough(point.counts[name])


def bracket(points, name, target=BER_TARGET):
    """The two complete points around BER target for one variant (the highest pair), or None."""
    ordered = sorted((p for p in points if complete(p, name)), key=lambda p: p.ebn0)
    pairs = [(low, high) for low, high in zip(ordered, ordered[1:])
             if low.counts[name].ber >= target > high.counts[name].ber]
    return pairs[-1] if pairs else None


def crossing(points, name, target=BER_TARGET):
    """Eb/N0 where log BER falls through target, between the two points around it."""
    pair = bracket(points, name, target)
    if pair is None:
        return None
    low, high = pair
    low_log, high_log = math.log10(low.counts[name].ber), math.log10(high.counts[name].ber)
    return low.ebn0 + (low_log - math.log10(target)) / (low_log - high_log) * (high.ebn0 - low.ebn0)


def proposal(points, name, step, target=BER_TARGET):
    """Next Eb/N0 for one variant.

    Below every point when all are under the target. Otherwise a secant step
    from the two highest points above the target, to just past the predicted
    crossing when the top point is near the target and a little short of it
    when not, because the waterfall steepens and a point under the target
    costs the most bits. Below BER 1e-2 a step is 0.3 dB at most, and it is
    kept short of any point that fell under the target too fast to collect
    its errors.
    """
    ordered = sorted(points, key=lambda p: p.ebn0)
    above = [p for p in ordered if p.counts[name].ber >= target]
    if not above:
        return ordered[0].ebn0 - step
    top = above[-1]
    higher = [p for p in ordered if p.ebn0 > top.ebn0]
    if len(above) >= 2 and above[-2].counts[name].ber > top.counts[name].ber:
        previous = above[-2]
        slope = (math.log10(top.counts[name].ber) - math.log10(previous.counts[name].ber)) / (top.ebn0 - previous.ebn0)
        predicted = top.ebn0 + (math.log10(target) - math.log10(top.counts[name].ber)) / slope
        margin = 0.03 if top.counts[name].ber < 3 * target else -0.1
        guess = min(max(predicted + margin, top.ebn0 + 0.05), top.ebn0 + 2 * step)
    else:
        guess = top.ebn0 + step
    if top.counts[name].ber < 1e-2:
        guess = min(guess, top.ebn0 + 0.3)
    if higher:
        guess = min(guess, (top.ebn0 + higher[0].ebn0) / 2)
    return round(guess, 2)


def sweep(runner, base, variants, start, step, chunk, min_bursts, max_bursts, max_points=16, max_ebn0=None):
    """Points around BER 1e-4 for every variant, and the Eb/N0 of each there.

    The sweep stops without a crossing when its next point would lie above
    max_ebn0.
    """
    points = []
    ebn0 = start
    runner.restart()
    while len(points) < max_points:
        needed = [name for name in variants if bracket(points, name) is None]
        if not needed:
            break
        if points:
            ebn0 = min(proposal(points, name, step) for name in needed)
            if any(abs(ebn0 - p.ebn0) < 0.01 for p in points):
                break
        if max_ebn0 is not None and ebn0 > max_ebn0:
            print(f"  next point {ebn0:.2f} dB lies above {max_ebn0:.2f} dB, the sweep stops", flush=True)
            break
        counts = runner.point(dict(base, ebn0=ebn0), chunk, min_bursts, max_bursts, needed)
        point = Point(ebn0, esn0_of(ebn0, base["profile"]), counts)
        points.append(point)
        report_point(point, variants)
    return points, {name: crossing(points, name) for name in variants}


# Command line and stored results
def link_parser(description, sweep=False, build=True, chunk=True):
    """Start a link script's parser with the options the scripts share.

    A sweep runs on every core by default and takes model and decoder changes.
    """
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() if sweep else 2, help="worker processes")
    parser.add_argument("--seed", type=int, default=1, help="seed of the burst stream")
    if build:
        parser.add_argument("--build", choices=["default", "lean", "both"], default="both")
    if chunk and not sweep:
        parser.add_argument("--chunk", type=int, default=8, help="bursts per worker task")
    if sweep:
        parser.add_argument("--set", action="append", metavar="FIELD=VALUE",
                            help="change a front-end config field, for example --set acq_thr=80")
        parser.add_argument("--profile", action="append", metavar="FIELD=VALUE",
                            help="change a burst profile field, for example --profile p=8")
        parser.add_argument("--llr-unit", type=float, default=LLR_UNIT,
                            help="LLR steps per natural LLR unit, which sets the max* table")
        parser.add_argument("--chunk", type=int, help="bursts per worker task")
        parser.add_argument("--min-burst-errors", type=int, default=MIN_BURST_ERRORS,
                            help="failed bursts a point needs besides its bit errors")
    return parser


def builds(args):
    return ["default", "lean"] if args.build == "both" else [args.build]


def build_tables(args):
    """Decoder tables by build: the max* table in the default build, none in the lean one."""
    return {build: maxstar_table(args.llr_unit) if build == "default" else None for build in builds(args)}


def header(title, args):
    global MIN_BURST_ERRORS
    MIN_BURST_ERRORS = args.min_burst_errors
    print(f"{title}: jobs {args.jobs}, seed {args.seed}, builds {', '.join(builds(args))}", flush=True)
    print(f"max* table of the default build: {maxstar_table(args.llr_unit)}, a point needs {MIN_ERRORS} bit errors "
          f"in {MIN_BURST_ERRORS} failed bursts", flush=True)
    if args.set or args.profile:
        print(f"changes: config {args.set or []}, profile {args.profile or []}", flush=True)


def elapsed(runner):
    return f"{time.time() - runner.started:.0f} s"


def ideal_key(args, k):
    """Identifies an ideal-sync result by its settings and the model sources."""
    digest = hashlib.sha1()
    for path in sorted((Path(__file__).resolve().parent.parent / "model").glob("*.py")):
        digest.update(path.read_bytes())
    return json.dumps([k, args.seed, sorted(args.set or []), sorted(args.profile or []), args.llr_unit,
                       digest.hexdigest()])


def store_file():
    return Path(os.environ.get("FOL_BUILD_DIR", "build")) / "link" / "ideal_sync.json"


def store_ideal(args, k, results):
    path = store_file()
    path.parent.mkdir(parents=True, exist_ok=True)
    stored = json.loads(path.read_text()) if path.exists() else {}
    stored.setdefault(ideal_key(args, k), {}).update(results)
    path.write_text(json.dumps(stored, indent=1))


def stored_ideal(args, k):
    path = store_file()
    if not path.exists():
        return {}
    return json.loads(path.read_text()).get(ideal_key(args, k), {})


# Verdicts
def check_points(points, name, label):
    """Failures of one variant's sweep: model errors or no bracket of complete points."""
    failures = []
    if any(p.counts[name].model_errors for p in points):
        failures.append(f"{label}: the model raised an error")
    if bracket(points, name) is None:
        failures.append(f"{label}: BER 1e-4 not bracketed by points with {MIN_ERRORS} bit errors "
                        f"in {MIN_BURST_ERRORS} bursts")
        for point in points:
            if not complete(point, name):
                failures.append(f"{label}: Eb/N0 {point.ebn0:.2f} dB stopped at {point.counts[name].bit_errors} "
                                f"bit errors")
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


# Bursts at the minimum guard behind another burst. The first burst is either
# not received (no preamble, or the lead of another profile), received, or
# left out as a reference, and the second is the one judged.
BEHIND_CASES = {
    "no preamble": dict(first_esn0=20.0, second_esn0=20.0, level=LEVEL),
    "other lead": dict(first_esn0=20.0, second_esn0=20.0, level=LEVEL),
    "behind 20 dB": dict(first_esn0=20.0, second_esn0=0.8, level=150.0),
    "behind 30 dB": dict(first_esn0=30.0, second_esn0=0.8, level=150.0),
    "alone": dict(first_esn0=None, second_esn0=0.8, level=150.0),
}


def other_lead(profile):
    """The profile's lead pattern with H_min verified symbols inverted, which verification refuses."""
    n = profile.lead_len - 5
    h_min = n * (256 - (profile.verify_thr >> 8)) // 512 + 1
    return profile.lead_pat ^ sum(1 << (5 + i) for i in range(h_min))


def behind_pair(rng, case, k, freq):
    """Samples of two bursts at the minimum guard, the second burst and its peak sample."""
    setting = BEHIND_CASES[case]
    profile = link_profile(k)
    if case == "no preamble":
        first = burst.random_burst(rng, profile, preamble=int(rng.integers(0, 1 << 32)))
    elif case == "other lead":
        first = burst.random_burst(rng, replace(profile, lead_pat=other_lead(profile)))
    else:
        first = burst.random_burst(rng, profile)
    second = burst.random_burst(rng, profile)

    # Place them back to back and add noise at the second burst's Es/N0
    starts = [rng.uniform(*LEAD_IN)]
    starts.append(starts[0] + 2 * len(first.alpha))
    total = int(starts[1]) + 2 * len(second.alpha) + 64
    signal = np.zeros(total, dtype=complex)
    for bst, start, esn0 in zip((first, second), starts, (setting["first_esn0"], setting["second_esn0"])):
        if esn0 is None:
            continue
        amplitude = 10 ** ((esn0 - setting["second_esn0"]) / 20)
        impairments = channel.Impairments(delay=start, phase=rng.uniform(-np.pi, np.pi), freq=freq,
                                          amplitude=amplitude)
        part, _ = channel.receive(bst, total, impairments, rng)
        signal += part
    signal = channel.awgn(signal, setting["second_esn0"], rng)
    i_val, q_val = burst.quantize_iq(signal, setting["level"])
    return list(zip(i_val.tolist(), q_val.tolist())), second, starts[1] + 63


def judge_second(run, second, peak, hold=frontend.ACQ_HOLD):
    """Whether the first commit near the second burst came early, and whether its job was received."""
    commits = [n - hold for n in run.detects if peak - 160 <= n - hold <= peak + 64]
    early = bool(commits) and commits[0] - peak < -1.5
    received = any(aligned(job, second) and job.detect_sample is not None
                   and abs(job.detect_sample - hold - peak) < 8 for job in run.bursts)
    return early, received
