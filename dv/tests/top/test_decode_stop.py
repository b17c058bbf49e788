"""Top-level tests of early stop and of the iteration limit."""

import cocotb
import numpy as np

from model import burst, channel, records
import test_top
from test_top import BASE_PROFILE, FADE_EN, LEAD_IN, LEVEL, MAX_FREQ, bring_up
from top_env import DEFAULT_MAXSTAR, Job, front_end_config, model_spills, top_entries

FRAME = 240
HIGH_ESN0_DB = 14.0
LOW_ESN0_DB = 2.0
SEARCH_SEEDS = range(200, 400)
SEARCH_LIMIT = 8

EARLY_FLAG = 1 << records.STS_FLAG_EARLY_STOP
CRC_FLAG = 1 << records.STS_FLAG_CRC_OK


def burst_samples(seed, profile, esn0_db, blank_after_lead=False):
    """Noise lead-in, one burst and its guard, as the channelizer delivers them."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, profile.k)
    bst = burst.build_burst(bits, profile)
    delay = (LEAD_IN + 64.0, LEAD_IN + 96.0)
    impairments = channel.random_impairments(rng, max_freq=MAX_FREQ, delay_range=delay, esn0_db=esn0_db)
    start = int(np.ceil(impairments.delay))
    length = start + 2 * len(bst.alpha) + 8
    re_samples, im_samples = channel.received_iq(bst, length, impairments, rng, LEVEL)
    if blank_after_lead:
        cut = start + 2 * (burst.PREAMBLE_LEN + profile.lead_len)
        re_samples[cut:] = 0
        im_samples[cut:] = 0
    return bits, re_samples, im_samples


def model_outcome(cfg, ch, samples, maxstar, limit=None):
    """Spill and decoder result of the model for a one-burst stream, or None if it spills no single burst."""
    spills = model_spills(cfg, ch, samples[1], samples[2])
    if len(spills) != 1:
        return None, None
    header, llrs = spills[0]
    fields = records.parse_header(header)
    if limit is not None:
        fields["iter_state"] = (fields["iter_state"] & 0xF0) | limit
    return spills[0], records.expected_job(records.pack_header(**fields), llrs, maxstar_table=maxstar, ch=ch)


def search_slow_bursts(cfg, maxstar, log):
    """Seeds at low Es/N0 whose model decoding stops early after three or more iterations, and one
    that fails the CRC at the limit with changing decisions."""
    slow = None
    failing = None
    for seed in SEARCH_SEEDS:
        samples = burst_samples(seed, profile_with_limit(SEARCH_LIMIT), LOW_ESN0_DB)
        _, expect = model_outcome(cfg, 0, samples, maxstar)
        if expect is None:
            continue
        fields = expect.status_fields
        log.info("search seed %d: %s after %d iterations, flags %d", seed, records.STATUS_NAMES[expect.status],
                 fields["iterations"], fields["flags"])
        if slow is None and fields["flags"] & EARLY_FLAG and fields["iterations"] >= 3:
            slow = (seed, fields["iterations"])
        if failing is None and expect.status == records.STATUS_CRC_FAIL and fields["iterations"] == SEARCH_LIMIT:
            failing = seed
        if slow and failing:
            break
    return slow, failing


def profile_with_limit(limit):
    return burst.with_profile(BASE_PROFILE, iter_limit=limit)


def _search_config(profiles):
    cfg = settings_config()
    for index, profile in profiles.items():
        cfg.set_profile(index, profile)
    return cfg


def settings_config():
    """The model's configuration with the front-end settings that bring_up loads."""
    return front_end_config(fade_en=FADE_EN, **getattr(test_top, "ACQ_SETTINGS", {}))


@cocotb.test()
async def early_stop_and_limit(dut):
    """Early stop below the limit, early stop on the limit, and runs to the limit where the decisions
    keep changing or the CRC fails, bit-exact with the iteration count (R9, S4)."""
    maxstar = DEFAULT_MAXSTAR if FADE_EN else None
    search_cfg = _search_config({0: profile_with_limit(SEARCH_LIMIT)})
    slow, failing = search_slow_bursts(search_cfg, maxstar, dut._log)
    dut._log.info("slow seed %s, failing seed %s", slow, failing)
    assert slow is not None, "no seed in the search range stops early after three or more iterations"
    assert failing is not None, "no seed in the search range fails the CRC at the iteration limit"
    slow_seed, slow_iterations = slow

    # One burst per channel, each on its own profile
    cases = [
        # channel, profile, seed, Es/N0, blank, required status, iterations, flags
        ("stop below limit", 3, profile_with_limit(6), 31, HIGH_ESN0_DB, False, records.STATUS_OK, None,
         CRC_FLAG | EARLY_FLAG),
        ("stop on limit", 19, profile_with_limit(2), 32, HIGH_ESN0_DB, False, records.STATUS_OK, 2,
         CRC_FLAG | EARLY_FLAG),
        ("late stop below limit", 35, profile_with_limit(SEARCH_LIMIT), slow_seed, LOW_ESN0_DB, False,
         records.STATUS_OK, slow_iterations, CRC_FLAG | EARLY_FLAG),
        ("limit, decisions changing", 51, profile_with_limit(slow_iterations - 1), slow_seed, LOW_ESN0_DB, False,
         None, slow_iterations - 1, None),
        ("limit, CRC fails", 67, profile_with_limit(SEARCH_LIMIT), failing, LOW_ESN0_DB, False,
         records.STATUS_CRC_FAIL, SEARCH_LIMIT, 0),
        ("limit, zero LLRs", 83, profile_with_limit(5), 33, HIGH_ESN0_DB, True, records.STATUS_CRC_FAIL, 5, 0),
    ]
    profiles = {index: case[2] for index, case in enumerate(cases)}
    ch_profile = {case[1]: index for index, case in enumerate(cases)}
    channels = [case[1] for case in cases]
    env, cfg = await bring_up(dut, 40, profiles, channels, frame_cycles=FRAME, ch_profile=ch_profile)

    # Queue every burst with its model result
    jobs = []
    for name, ch, profile, seed, esn0_db, blank, require, iterations, flags in cases:
        samples = burst_samples(seed, profile, esn0_db, blank_after_lead=blank)
        spills = model_spills(cfg, ch, samples[1], samples[2])
        assert len(spills) == 1, f"{name}: the front-end model spills {len(spills)} bursts"
        job = Job(ch, profile, info=samples[0], spill=spills[0], require=require)
        env.scoreboard.expect(job)
        env.source.add(ch, samples[1], samples[2])
        jobs.append((name, job, iterations, flags))
    env.source.start()
    longest = max(len(samples) for samples in env.source.queues.values())
    env.watchdog.arm(longest * FRAME + 300_000)

    await env.wait_jobs(longest * FRAME + 200_000)

    # Check that every case produced the outcome it was built for
    for name, job, iterations, flags in jobs:
        fields = job.expect.status_fields
        dut._log.info("%s: ch %d %s after %d of %d iterations, flags %d", name, job.ch,
                      records.STATUS_NAMES[job.expect.status], fields["iterations"], job.profile.iter_limit,
                      fields["flags"])
        if iterations is not None and fields["iterations"] != iterations:
            env.error(f"{name}: the model ran {fields['iterations']} iterations, the case needs {iterations}")
        if flags is not None and fields["flags"] != flags:
            env.error(f"{name}: the model gives flags {fields['flags']}, the case needs {flags}")
        if fields["flags"] & EARLY_FLAG and fields["iterations"] > job.profile.iter_limit:
            env.error(f"{name}: iterations past the limit")
        if not fields["flags"] & EARLY_FLAG and fields["iterations"] != job.profile.iter_limit:
            env.error(f"{name}: stopped before the limit without the early-stop flag")
    name, job, _, _ = jobs[3]
    if job.expect.status_fields["flags"] & EARLY_FLAG:
        env.error(f"{name}: the model stopped early, so the decisions did not keep changing")

    # Count the early stops and CRC failures
    early = sum(1 for _, job, _, _ in jobs if job.expect.status_fields["flags"] & EARLY_FLAG)
    crc_fail = sum(1 for _, job, _, _ in jobs if job.expect.status == records.STATUS_CRC_FAIL)
    seen_early = await env.regs.counter("EARLY_STOP")
    seen_crc_fail = await env.regs.counter("CRC_FAIL")
    dut._log.info("CNT_EARLY_STOP %d (model %d), CNT_CRC_FAIL %d (model %d)", seen_early, early, seen_crc_fail,
                  crc_fail)
    if (seen_early, seen_crc_fail) != (early, crc_fail):
        env.error(f"counters early stop {seen_early} and CRC fail {seen_crc_fail}, expected {early} and {crc_fail}")
    env.check(final=True)


# pytest entry points
TESTS = ["early_stop_and_limit"]


test_decode_stop, test_decode_stop_lean = top_entries("test_decode_stop", TESTS)
