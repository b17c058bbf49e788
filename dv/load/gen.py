"""Load test stimulus and expected results."""

import fcntl
import hashlib
import inspect
import json
import pickle
import re
import sys
import time
import tomllib
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path
from unittest import mock

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model import burst, channel, decoder, decoder_batch, frontend, records  # noqa: E402

NUM_CH = 128
SAMPLE_CYCLES = 25
SLOT_CYCLES = 20
LEVEL = 512.0
PAGE = 4096
FILL = 0xA5
CASES = ROOT / "dv" / "tests" / "cases" / "load.toml"

# Memory map of the run: two ring pages per channel hold a burst being stored
# while the previous one waits for its fetch.
RING_BASE = 0x000000
RING_SIZE = 2
RESULT_BASE = RING_BASE + NUM_CH * RING_SIZE * PAGE
MEM_BYTES = 1 << 22


def register_map():
    """Register offsets and constants of the software header, by name without the FOL_ prefix."""
    values = {}
    plain = re.compile(r"^#define\s+FOL_(\w+)\s+(0[xX][0-9a-fA-F]+|\d+)[uU]?$")
    shifted = re.compile(r"^#define\s+FOL_(\w+)\s+\(1[uU]?\s*<<\s*(\d+)[uU]?\)$")
    for line in (ROOT / "sw" / "fol_regs.h").read_text().splitlines():
        match = plain.match(line.strip())
        if match:
            values[match.group(1)] = int(match.group(2), 0)
        match = shifted.match(line.strip())
        if match:
            values[match.group(1)] = 1 << int(match.group(2))
    return values


REGS = register_map()


def counter_address(name):
    return REGS["REG_CNT_EVT"] + 4 * REGS[f"CNT_{name}"]


def load_case(name, path=CASES):
    cases = tomllib.loads(Path(path).read_text())
    if name not in cases:
        raise SystemExit(f"gen: no case [{name}] in {path}")
    return cases[name]


def parse_channels(text):
    channels = []
    for part in str(text).split(","):
        first, _, last = part.partition("-")
        channels += range(int(first), int(last or first) + 1)
    return channels


def group_profile(group, case):
    """The reset profile with the case's changes, the group's K and its interleaver."""
    changes = dict(case.get("profile", {}), k=group["k"])
    if "f1" in group:
        changes.update(f1=group["f1"], f2=group["f2"])
    profile = burst.with_profile(burst.DEFAULT_PROFILE, **changes)
    if not burst.is_bijection(burst.qpp_permutation(profile.n, profile.f1, profile.f2)):
        raise SystemExit(f"gen: f1 = {profile.f1}, f2 = {profile.f2} is no bijection for K = {profile.k}")
    return profile


def plan(case):
    """Profile index, profile and burst count of every channel."""
    profiles = []
    channels = {}
    for group in case["groups"]:
        profile = group_profile(group, case)
        if profile not in profiles:
            profiles.append(profile)
        for ch in parse_channels(group["channels"]):
            if ch in channels:
                raise SystemExit(f"gen: channel {ch} is in two groups")
            channels[ch] = {"profile": profiles.index(profile), "bursts": group["bursts"],
                            "guard": group.get("guard", burst.GUARD_MIN),
                            "lead_in": group.get("lead_in", case["lead_in"])}
    if len(profiles) > 8:
        raise SystemExit("gen: more than eight profiles")
    return profiles, channels


def bad_crc_burst(info, profile, guard):
    """A burst whose CRC bits are inverted, so that its check never passes."""
    crc_bits = burst.crc16_bits
    with mock.patch.object(burst, "crc16_bits", lambda bits: 1 - crc_bits(bits)):
        return burst.build_burst(info, profile, guard_len=guard)


def noise(count, esn0_db, rng):
    signal = channel.awgn(np.zeros(count, dtype=complex), esn0_db, rng)
    return burst.quantize_iq(signal, LEVEL)


def channel_samples(ch, setup, profile, case):
    """I and Q of one channel: noise, then the bursts back to back."""
    rng = np.random.default_rng([case["seed"], ch])
    re_parts, im_parts, ends = [], [], []
    start = 0
    for index in range(setup["bursts"] if setup else 0):
        info = rng.integers(0, 2, profile.k)
        bst = bad_crc_burst(info, profile, setup["guard"])
        lead = setup["lead_in"] if index == 0 else 0
        impairments = channel.random_impairments(rng, max_freq=case["max_freq"], delay_range=(lead, lead + 1.0),
                                                 esn0_db=case["esn0_db"])
        length = int(np.ceil(impairments.delay)) + 2 * len(bst.alpha)
        re_samples, im_samples = channel.received_iq(bst, length, impairments, rng, LEVEL)
        re_parts.append(re_samples)
        im_parts.append(im_samples)
        ends.append(start + int(np.ceil(impairments.delay)) + 2 * (bst.spill_start + bst.num_syms))
        start += length
    if not re_parts:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int64), ends
    return np.concatenate(re_parts), np.concatenate(im_parts), ends


def model_channel(args):
    """Samples of one channel, padded to the common length, and the bursts the front-end model spills."""
    ch, setup, profile, cfg, total, case = args
    re_samples, im_samples, ends = channel_samples(ch, setup, profile, case)
    pad_re, pad_im = noise(total - len(re_samples), case["esn0_db"], np.random.default_rng([case["seed"], ch, 1]))
    re_samples = np.concatenate([re_samples, pad_re]).astype(np.int64)
    im_samples = np.concatenate([im_samples, pad_im]).astype(np.int64)
    if setup is None:
        return {"ch": ch, "re": re_samples, "im": im_samples, "bursts": [], "detects": 0, "false_alarms": 0,
                "sent": 0, "ends": []}

    # Run the front end with a ring that never fills, since the model returns no space
    run = frontend.run_channel(ch, list(zip(re_samples.tolist(), im_samples.tolist())), cfg,
                               spill=frontend.Spill(ring_size_pages=256))
    bursts = [{"ch": ch, "index": index, "header": bytes(spilled.header), "llrs": [int(v) for v in spilled.llrs],
               "end_sample": spilled.last_sample} for index, spilled in enumerate(run.bursts)]
    return {"ch": ch, "re": re_samples, "im": im_samples, "bursts": bursts, "detects": len(run.detects),
            "false_alarms": len(run.false_alarms), "sent": setup["bursts"], "ends": ends}


def job_record(spilled, expect):
    return {"ch": spilled["ch"], "index": spilled["index"], "seq": expect.seq, "status": expect.status,
            "iterations": expect.status_fields.get("iterations", 0),
            "status_record": expect.status_record().hex(),
            "payload": expect.payload.hex() if expect.payload is not None else None,
            "comp_flags": expect.comp_flags, "end_sample": spilled["end_sample"]}


def decode_group(args):
    """Expected results of bursts that share a job format, from the batch decoder.

    With check set, the first burst is also run through the scalar decoder
    model, which is the reference, and any difference stops the generation.
    """
    group, maxstar, check = args
    fields = [records.parse_header(spilled["header"]) for spilled in group]
    jobs = [decoder.Job.from_header(f) for f in fields]
    result = decoder_batch.decode_batch(jobs[0], [spilled["llrs"] for spilled in group],
                                        isi_w=[job.isi_w for job in jobs],
                                        start_state=[job.start_state for job in jobs], maxstar_table=maxstar)
    out = []
    for n, (spilled, header, job) in enumerate(zip(group, fields, jobs)):
        crc_ok = bool(result.crc_ok[n])
        status = records.STATUS_OK if crc_ok else records.STATUS_CRC_FAIL
        flags = (int(crc_ok) << records.STS_FLAG_CRC_OK) | (int(result.early_stop[n]) << records.STS_FLAG_EARLY_STOP)
        sts = {"status": status, "ch": spilled["ch"], "seq": header["seq"], "iterations": int(result.iterations[n]),
               "flags": flags, "k": job.k, "snr": header.get("snr", 0), "freq": header.get("freq", 0),
               "timing": header.get("timing", 0), "num_syms": job.num_syms}
        payload = records.payload_bytes(result.decisions[n][: job.k])
        out.append(job_record(spilled, records.JobExpect(spilled["ch"], header["seq"], status, payload, sts)))

    # Check the batch against the scalar reference
    if not check:
        return out
    first = group[0]
    reference = job_record(first, records.expected_job(first["header"], first["llrs"], maxstar_table=maxstar,
                                                       ch=first["ch"]))
    if reference != out[0]:
        raise RuntimeError(f"batch decoder differs from the decoder model on ch {first['ch']}: "
                           f"{out[0]} against {reference}")
    return out


def decode_all(name, results, maxstar, workers, started):
    """Expected results of every spilled burst, in groups of one job format."""
    formats = {}
    for result in results:
        for spilled in result["bursts"]:
            job = decoder.Job.from_header(spilled["header"])
            key = (job.k, job.num_syms, job.d, job.p, job.pilot_pat, job.gen0, job.gen1, job.f1, job.f2,
                   job.iter_limit)
            formats.setdefault(key, []).append(spilled)
    groups = []
    for bursts in formats.values():
        size = max(1, -(-len(bursts) // (2 * workers)))
        groups += [(bursts[i:i + size], maxstar, i == 0) for i in range(0, len(bursts), size)]
    jobs = []
    with ProcessPoolExecutor(max_workers=workers) as pool:
        for done, out in enumerate(pool.map(decode_group, groups), start=1):
            jobs += out
            print(f"gen: {name}: {done} of {len(groups)} decoder groups done, {time.time() - started:.0f} s",
                  flush=True)
    return sorted(jobs, key=lambda job: (job["ch"], job["index"]))


def front_end_config(case, profiles, channels):
    """The settings the tests load, with the case's changes, and the profiles of the run."""
    cfg = frontend.Config(**case.get("front_end", {}))
    cfg.fade_en = case.get("fade_en", True)
    for index, profile in enumerate(profiles):
        cfg.set_profile(index, profile)
    cfg.ch_enable = [int(ch in channels) for ch in range(NUM_CH)]
    cfg.ch_profile = [channels[ch]["profile"] if ch in channels else 0 for ch in range(NUM_CH)]
    return cfg


def comp_log2(jobs):
    return max(4, int(np.ceil(np.log2(max(jobs, 1) + 1))))


def layout(log2):
    slots = 1 << log2
    payload = RESULT_BASE
    status = payload + slots * records.PAYLOAD_SLOT_BYTES
    comp = status + slots * records.STATUS_BYTES
    end = comp + slots * records.COMP_BYTES
    assert end <= MEM_BYTES, "result areas do not fit the memory model"
    return {"ring_base": RING_BASE, "ring_size": RING_SIZE, "payload_base": payload, "status_base": status,
            "comp_base": comp, "comp_log2": log2, "dump_start": payload, "dump_length": end - payload}


def apb_commands(cfg, profiles, channels, mem, window, settle_cycles, drain_cycles, reset_cycles):
    """Register setup, the busy window, the final counter reads and the dump."""
    lines = []

    def write(address, value):
        lines.append(f"W {address:x} {value & 0xFFFFFFFF:x} 0")

    def read(address):
        lines.append(f"R {address:x} 0 0")

    # Wait for the context initialization
    init = REGS["STATUS_INIT_DONE"]
    lines.append(f"P {REGS['REG_STATUS']:x} {init:x} {init:x}")

    # Load the memory layout
    for name, key in (("RING_BASE", "ring_base"), ("PAYLOAD_BASE", "payload_base"),
                      ("STATUS_BASE", "status_base"), ("COMP_BASE", "comp_base")):
        write(REGS[f"REG_{name}_LO"], mem[key] & 0xFFFFFFFF)
        write(REGS[f"REG_{name}_HI"], mem[key] >> 32)
    write(REGS["REG_RING_SIZE"], mem["ring_size"])
    write(REGS["REG_COMP_LOG2"], mem["comp_log2"])

    # Load the front-end settings and tables
    for address, value in frontend.register_writes(cfg):
        write(address, value)

    # Commit the profiles
    result_mask = REGS["STATUS_COMMIT_PENDING"] | REGS["STATUS_COMMIT_RESULT_MASK"]
    done = REGS["COMMIT_DONE"] << REGS["STATUS_COMMIT_RESULT_SHIFT"]
    for index, profile in enumerate(profiles):
        for offset, word in enumerate(frontend.profile_words(profile)):
            write(REGS["REG_PROF_SHADOW"] + 4 * offset, word)
        write(REGS["REG_COMMIT"], index)
        lines.append(f"P {REGS['REG_STATUS']:x} {result_mask:x} {done:x}")

    # Select the profiles and enable the channels
    for word in range(NUM_CH // 8):
        value = sum(cfg.ch_profile[8 * word + i] << (4 * i) for i in range(8))
        if value:
            write(REGS["REG_CH_PROFILE"] + 4 * word, value)
    for word in range(NUM_CH // 32):
        write(REGS["REG_CH_ENABLE"] + 4 * word, sum(cfg.ch_enable[32 * word + i] << i for i in range(32)))
    write(REGS["REG_CTRL"], REGS["CTRL_ENABLE"])

    # Start the stream once the channel resets of the enable writes are through,
    # because a sample of a channel with a reset pending blocks the intake
    lines.append(f"I {reset_cycles:x} 0 0")

    # Run the stream and measure the engine over one burst period
    lines.append("S 0 0 0")
    if window:
        lines.append(f"G {window[0]:x} 0 0")
        write(REGS["REG_CNT_BUSY_LO"], 0)
        write(REGS["REG_CNT_ITER_BITS_LO"], 0)
        lines.append("T 1 0 0")
        lines.append(f"G {window[1]:x} 0 0")
        lines.append("T 2 0 0")
        for name in ("CNT_BUSY_LO", "CNT_BUSY_HI", "CNT_ITER_BITS_LO", "CNT_ITER_BITS_HI"):
            read(REGS[f"REG_{name}"])

    # Wait for the last completion, then read every counter
    lines.append("F 0 0 0")
    lines.append(f"I {settle_cycles:x} 0 0")
    lines.append(f"Q {counter_address('JOB_CREATED'):x} {counter_address('JOB_DONE'):x} {drain_cycles:x}")
    lines.append(f"I {settle_cycles:x} 0 0")
    lines.append("T 3 0 0")
    for n in range(REGS["CNT_EVT_COUNT"]):
        read(REGS["REG_CNT_EVT"] + 4 * n)
    for name in ("CNT_BUSY_LO", "CNT_BUSY_HI", "CNT_ITER_BITS_LO", "CNT_ITER_BITS_HI", "COMP_HEAD", "INT_STATUS"):
        read(REGS[f"REG_{name}"])
    for word in range(NUM_CH // 32):
        read(REGS["REG_CH_OVERFLOW"] + 4 * word)
    lines.append(f"X {mem['dump_start']:x} {mem['dump_length']:x} 0")
    return "\n".join(lines) + "\n"


def write_stimulus(path, results, marks):
    """One line per sample in slot order: tag (bit 7 marks a burst end, bits 6:0 the channel) and TDATA."""
    length = len(results[0]["re"])
    lines = []
    for index in range(length):
        for ch in range(NUM_CH):
            result = results[ch]
            data = (int(result["re"][index]) & 0xFFF) | ((int(result["im"][index]) & 0xFFF) << 16)
            tag = ch | (0x80 if (ch, index) in marks else 0)
            lines.append(f"{tag:02x} {data:08x}")
    Path(path).write_text("\n".join(lines) + "\n")


def fingerprint(case):
    """Hash of the case, the model and the code here that makes the samples and runs the model."""
    digest = hashlib.sha256(json.dumps(case, sort_keys=True).encode())
    for path in sorted((ROOT / "dv" / "model").glob("*.py")):
        digest.update(path.read_bytes())
    for function in (plan, group_profile, front_end_config, bad_crc_burst, noise, channel_samples, model_channel,
                     job_record, decode_group, decode_all):
        digest.update(inspect.getsource(function).encode())
    return digest.hexdigest()


def model_results(name, case, profiles, channels, cfg, total, out_dir, workers):
    """Samples and expected jobs of every channel, kept beside the run folders until the inputs change.

    Runs of one case on other builds of the bench share the results, and the
    first to start computes them while the others wait on the lock.
    """
    cache_dir = out_dir.parent / "model"
    cache_dir.mkdir(parents=True, exist_ok=True)
    with open(cache_dir / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return cached_model_results(name, case, profiles, channels, cfg, total, cache_dir / f"{name}.pkl", workers)


def cached_model_results(name, case, profiles, channels, cfg, total, cache, workers):
    stamp = fingerprint(case)
    if cache.exists():
        saved = pickle.loads(cache.read_bytes())
        if saved["fingerprint"] == stamp:
            print(f"gen: {name}: model results are up to date in {cache}", flush=True)
            return saved["results"]

    started = time.time()
    print(f"gen: {name}: {len(channels)} channels, {total} samples each, {workers} workers", flush=True)
    tasks = [(ch, channels.get(ch), profiles[channels[ch]["profile"]] if ch in channels else None, cfg, total, case)
             for ch in range(NUM_CH)]
    results = [None] * NUM_CH
    with ProcessPoolExecutor(max_workers=workers) as pool:
        for done, result in enumerate(pool.map(model_channel, tasks), start=1):
            results[result["ch"]] = result
            if done % 16 == 0:
                print(f"gen: {name}: {done} of {NUM_CH} channels modelled, {time.time() - started:.0f} s",
                      flush=True)
    # Decode with the max* table the block leaves reset with
    reset_table = REGS["MAXSTAR_RESET"]
    maxstar = [(reset_table >> (4 * i)) & 0xF for i in range(8)] if case.get("maxstar_en", True) else None
    jobs = decode_all(name, results, maxstar, workers, started)
    for result in results:
        result["jobs"] = [job for job in jobs if job["ch"] == result["ch"]]
        del result["bursts"]
    cache.write_bytes(pickle.dumps({"fingerprint": stamp, "results": results}))
    return results


def generate(name, out_dir, workers=4, case_path=CASES):
    """Write stimulus, register commands and expected results of a case."""
    started = time.time()
    case = load_case(name, case_path)
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    profiles, channels = plan(case)
    cfg = front_end_config(case, profiles, channels)

    # Size every channel's stream to the longest one
    lengths = {}
    for ch, setup in channels.items():
        profile = profiles[setup["profile"]]
        burst_len = 2 * (burst.PREAMBLE_LEN + profile.lead_len + profile.num_syms + setup["guard"])
        lengths[ch] = setup["lead_in"] + 1 + setup["bursts"] * (burst_len + 1)
    total = max(lengths.values()) + case["tail"]
    results = model_results(name, case, profiles, channels, cfg, total, out_dir, workers)

    # Place the burst-end marks and the busy window
    jobs = [job for result in results for job in result["jobs"]]
    marks = {(job["ch"], job["end_sample"]) for job in jobs}
    window = busy_window(results, channels, profiles)
    mem = layout(comp_log2(len(jobs)))
    settle = 20_000
    drain = (len(jobs) + 8) * 80_000

    write_stimulus(out_dir / "stimulus.txt", results, marks)
    (out_dir / "apb.txt").write_text(apb_commands(cfg, profiles, channels, mem, window, settle, drain,
                                                           reset_cycles=2 * NUM_CH * SLOT_CYCLES))
    expected = {
        "case": name,
        "layout": mem,
        "sample_cycles": SAMPLE_CYCLES,
        "samples": total * NUM_CH,
        "window": window,
        "iter_limit": {str(ch): profiles[setup["profile"]].iter_limit for ch, setup in channels.items()},
        "sent": {str(r["ch"]): r["sent"] for r in results if r["ch"] in channels},
        "model_detects": {str(r["ch"]): r["detects"] for r in results if r["ch"] in channels},
        "model_false_alarms": sum(r["false_alarms"] for r in results),
        "jobs": jobs,
        "max_cycles": total * NUM_CH * SAMPLE_CYCLES + 4 * settle + drain + 2_000_000,
    }
    (out_dir / "expected.json").write_text(json.dumps(expected, indent=1))
    print(f"gen: {name}: {len(jobs)} jobs expected, files written in {time.time() - started:.0f} s", flush=True)
    return expected


def busy_window(results, channels, profiles):
    """Stream sample counts at the end of the first transmitted burst of the longest bursts and one period later."""
    longest = max(profiles[setup["profile"]].k for setup in channels.values())
    group = [ch for ch, setup in channels.items()
             if profiles[setup["profile"]].k == longest and setup["bursts"] >= 2]
    if not group:
        return None
    first = max(results[ch]["ends"][0] for ch in group)
    second = max(results[ch]["ends"][1] for ch in group)
    return [(first + 1) * NUM_CH, (second + 1) * NUM_CH]


if __name__ == "__main__":
    import argparse

    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--out", required=True)
    parser.add_argument("--workers", type=int, default=4)
    args = parser.parse_args()
    generate(args.case, args.out, args.workers)
