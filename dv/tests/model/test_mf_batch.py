"""Batch matched filter against the one-burst ideal-synchronization path."""

import numpy as np
import pytest

from link import common
from model import burst, channel, mf_batch

SEED = 7311

# Flat taps overdrive y, which the default taps never reach
HOT_COEF = [2047] * 16

# I samples on the positive rail ahead of the first statistics update, which
# the rotation of that strobe turns into y = -512, so amp and pow saturate
RAIL = 2047
RAIL_SAMPLES = 14

CASES = {
    "k64-pilots": dict(k=64, pilots=4, verify_thr=0, changes={}, points=[-16.0, -6.0, 0.0, 6.0, 30.0], count=8,
                       expected=["unverified", "window", "llr"]),
    "k64-plain": dict(k=64, pilots=0, verify_thr=0x8000, changes={}, points=[-12.0, -3.0, 3.0, 30.0], count=6,
                      expected=["unverified", "window", "llr"]),
    "k64-hot": dict(k=64, pilots=4, verify_thr=0, changes=dict(mf_coef=HOT_COEF, llr_scale_max=0),
                    points=[-14.0, 0.0, 30.0], count=6, rail=True, expected=["window", "y", "amp", "pow", "llr"]),
    "k1024-pilots": dict(k=1024, pilots=4, verify_thr=0, changes={}, points=[-14.0, 0.0, 30.0], count=2,
                         expected=["window", "llr"]),
    "k1024-plain": dict(k=1024, pilots=0, verify_thr=0, changes={}, points=[-8.0, 4.0], count=1, expected=["window"]),
}


def extremes(cfg, profile, i_val, q_val, batch):
    """Counts of the clamps and saturations the bursts reached."""
    first = mf_batch.IDEAL_FIRST
    window = np.concatenate([(4 * i_val[:, first:] + 128) >> 8, (4 * q_val[:, first:] + 128) >> 8])
    known = mf_batch.symbol_plan(profile)
    y = mf_batch.filter_outputs(cfg, profile, i_val, q_val, first, len(known))
    amp, power = mf_batch.statistics(cfg, known, y)
    llrs = batch.llrs[batch.valid]
    return {
        "unverified": int(np.count_nonzero(~batch.valid)),
        "window": int(np.count_nonzero(np.abs(window) > 15)),
        "y": int(np.count_nonzero((y == -512) | (y == 511))),
        "amp": int(np.count_nonzero((amp == -2048) | (amp == 2047))),
        "pow": int(np.count_nonzero(power == mf_batch.POW_MAX)),
        "llr": int(np.count_nonzero(np.abs(llrs) == 31)),
    }


@pytest.mark.parametrize("case", list(CASES))
def test_batch_matches_one_burst_path(case):
    settings = CASES[case]
    k, pilots, count = settings["k"], settings["pilots"], settings["count"]
    profile = common.link_profile(k, p=pilots, verify_thr=settings["verify_thr"])
    cfg = common.link_config(profile, False, settings["changes"])
    rng = np.random.default_rng([SEED, k, pilots, len(settings["changes"])])
    seen = dict.fromkeys(["unverified", "window", "y", "amp", "pow", "llr"], 0)
    for esn0_db in settings["points"]:
        # Draw the bursts of one point
        rows = [common.ideal_samples(burst.random_burst(rng, profile), esn0_db, rng)[1:] for _ in range(count)]
        i_val = np.array([row[0] for row in rows])
        q_val = np.array([row[1] for row in rows])

        # Drive every other burst's first I samples to the rail
        if settings.get("rail"):
            first = mf_batch.IDEAL_FIRST
            i_val[::2, first:first + RAIL_SAMPLES] = RAIL

        # Run both paths
        batch = mf_batch.ideal_fixed_batch(cfg, profile, i_val, q_val)
        single = [common.ideal_fixed_job(cfg, profile, i_row, q_row) for i_row, q_row in zip(i_val, q_val)]
        spilled = batch.spilled()

        # Compare every burst
        kept = 0
        for index, done in enumerate(single):
            assert bool(batch.valid[index]) == (done is not None), f"{case} Es/N0 {esn0_db} burst {index} verdict"
            if done is None:
                assert batch.fields[index] is None
                continue
            assert batch.llrs[index].tolist() == done.llrs, f"{case} Es/N0 {esn0_db} burst {index} LLRs"
            assert batch.fields[index] == done.fields, f"{case} Es/N0 {esn0_db} burst {index} header fields"
            assert spilled[kept].header == done.header
            assert spilled[kept].llrs == done.llrs
            kept += 1
        assert kept == len(spilled)

        found = extremes(cfg, profile, i_val, q_val, batch)
        for name, value in found.items():
            seen[name] += value
        print(f"{case} Es/N0 {esn0_db:6.1f} dB: {kept}/{count} bursts spilled and equal, extremes {found}")

    # Check that the clamps and saturations were reached
    missing = [name for name in settings["expected"] if seen[name] == 0]
    assert not missing, f"{case}: no burst reached {missing}"


def test_ideal_twin_removes_timing_and_carrier():
    rng = np.random.default_rng(SEED + 1)
    profile = common.link_profile(64)
    bst = burst.random_burst(rng, profile)
    impairments = channel.Impairments(delay=211.37, phase=0.9, freq=0.013)
    samples, _ = channel.receive(bst, 240 + 2 * len(bst.alpha), impairments, rng)
    i_twin, q_twin = common.ideal_received(bst, samples, impairments)
    _, i_val, q_val = common.ideal_samples(bst, None, rng)
    error = max(np.max(np.abs(i_twin - i_val)[16:-16]), np.max(np.abs(q_twin - q_val)[16:-16]))
    print(f"largest difference from the ideal samples {error} LSB at a level of 512")
    assert error <= 12
