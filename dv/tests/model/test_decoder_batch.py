"""Batch decoder against the one-burst decoder model."""

import numpy as np
import pytest

from model import burst, decoder, decoder_batch, float_dec

SEED = 4410
MAXSTAR = [5, 4, 3, 2, 2, 1, 1, 0]
SHORT = burst.DEFAULT_PROFILE
LONG = burst.with_profile(k=1024, d=64, p=8, pilot_pat=0x5A, f1=17, f2=174)


def noisy_bursts(rng, profile, count, amplitude, sigma):
    """Bursts with clipped noisy LLRs around the noiseless matched-filter output."""
    bursts, rows = [], []
    for _ in range(count):
        bst = burst.random_burst(rng, profile)
        p = np.concatenate([bst.p.astype(float), np.ones(2)])
        start, stop = bst.spill_start, bst.spill_start + bst.num_syms
        clean = p[start:stop] - 0.25 * (p[start - 2:stop - 2] + p[start + 2:stop + 2])
        soft = amplitude * clean + rng.normal(0, sigma, bst.num_syms)
        bursts.append(bst)
        rows.append(np.clip(np.round(soft), -31, 31).astype(np.int64))
    return bursts, np.array(rows)


def job_of(bst, isi_w):
    profile = bst.profile
    return decoder.Job(k=profile.k, num_syms=bst.num_syms, d=profile.d, p=profile.p, pilot_pat=profile.pilot_pat,
                       start_state=bst.start_state, gen0=profile.gen0, gen1=profile.gen1, f1=profile.f1,
                       f2=profile.f2, iter_limit=profile.iter_limit, isi_w=isi_w)


def check_batch(profile, count, sigmas, table, seed):
    rng = np.random.default_rng(seed)
    bursts, llrs = noisy_bursts(rng, profile, count, 6.0, 1.0)
    llrs = np.array([np.clip(np.round(row + rng.normal(0, s, len(row))), -31, 31) for row, s in zip(llrs, sigmas)],
                    dtype=np.int64)
    isi_w = rng.integers(0, 4, count)
    result = decoder_batch.decode_batch(job_of(bursts[0], 0), llrs, isi_w=isi_w,
                                        start_state=[b.start_state for b in bursts], maxstar_table=table)
    for index, bst in enumerate(bursts):
        single = decoder.decode_job(job_of(bst, int(isi_w[index])), llrs[index], maxstar_table=table)
        errors = int((single.decisions[: profile.k] != bst.info).sum())
        print(f"K={profile.k} burst {index}: {single.iterations} iterations, crc {single.crc_ok}, "
              f"{errors} bit errors")
        assert np.array_equal(result.decisions[index], single.decisions), f"burst {index} decisions"
        assert result.iterations[index] == single.iterations
        assert result.crc_ok[index] == single.crc_ok
        assert result.early_stop[index] == single.early_stop


@pytest.mark.parametrize("table", [MAXSTAR, None], ids=["maxstar", "lean"])
def test_batch_matches_model_k64(table):
    check_batch(SHORT, 6, [0.0, 2.0, 4.0, 6.0, 8.0, 12.0], table, SEED)


@pytest.mark.parametrize("table", [MAXSTAR, None], ids=["maxstar", "lean"])
def test_batch_matches_model_k1024(table):
    check_batch(LONG, 1, [3.0], table, SEED + 1)


@pytest.mark.parametrize("table", [MAXSTAR, None], ids=["maxstar", "lean"])
def test_batch_halves_match_model(table):
    rng = np.random.default_rng(SEED + 2)
    bursts, llrs = noisy_bursts(rng, SHORT, 3, 5.0, 4.0)
    job = job_of(bursts[0], 2)
    apriori = rng.integers(-31, 32, (3, SHORT.n))
    inner = decoder_batch.inner_half_batch(job, llrs, apriori, np.full(3, 2), np.full(3, job.start_state), 1,
                                           None if table is None else np.array(table))
    outer, decisions = decoder_batch.outer_half_batch(job, apriori, None if table is None else np.array(table))
    for index in range(3):
        single_inner = decoder.inner_half(job, llrs[index], apriori[index], 1, table)
        single_outer = decoder.outer_half(job, apriori[index], table)
        assert np.array_equal(inner[index], single_inner.extrinsic)
        assert np.array_equal(outer[index], single_outer.extrinsic)
        assert np.array_equal(decisions[index], single_outer.decisions)
    print("inner and outer halves match on 3 bursts")


def test_float_batch_matches_float_model():
    rng = np.random.default_rng(SEED + 3)
    bursts, _ = noisy_bursts(rng, SHORT, 4, 0.0, 0.0)
    soft = []
    for bst in bursts:
        p = np.concatenate([bst.p.astype(float), np.ones(2)])
        start, stop = bst.spill_start, bst.spill_start + bst.num_syms
        clean = p[start:stop] - 0.25 * (p[start - 2:stop - 2] + p[start + 2:stop + 2])
        soft.append(2.0 * clean + rng.normal(0, 1.5, bst.num_syms))
    soft = np.array(soft)
    job = job_of(bursts[0], 0)
    weight = np.full(4, 0.4)
    result = decoder_batch.float_decode_batch(job, soft, weight)
    for index, bst in enumerate(bursts):
        single = float_dec.decode(soft[index], 0.4, SHORT.k, SHORT.d, SHORT.p, SHORT.pilot_pat, bst.start_state,
                                  SHORT.f1, SHORT.f2, SHORT.iter_limit)
        print(f"float burst {index}: {single.iterations} iterations, crc {single.crc_ok}")
        assert np.array_equal(result.decisions[index], single.decisions)
        assert result.iterations[index] == single.iterations
