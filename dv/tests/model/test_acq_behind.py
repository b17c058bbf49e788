"""Model self-tests: bursts at the minimum guard behind another burst."""

import numpy as np
import pytest

from link import common
from model import frontend


def run_pairs(case, k, offsets, seeds):
    profile = common.link_profile(k)
    cfg = common.link_config(profile, True, {})
    early = lost = 0
    for freq in offsets:
        for seed in range(seeds):
            rng = np.random.default_rng([71, k, seed, int(round(1000 * freq)) + 100])
            items, second, peak = common.behind_pair(rng, case, k, freq)
            run = frontend.run_channel(0, items, cfg)
            is_early, received = common.judge_second(run, second, peak)
            early += is_early
            lost += not received
            print(f"{case}, K = {k}, offset {freq:+.2f}, seed {seed}: early {is_early}, received {received}",
                  flush=True)
    return early, lost


# Two of these seeds commit in the data of the first burst, and one of those
# commits blinds the channel over the second burst's preamble
DATA_COMMITS = pytest.mark.xfail(strict=True, reason="commits in the data of a strong burst that is not received")


@pytest.mark.parametrize("case", [pytest.param("no preamble", marks=DATA_COMMITS), "other lead"])
def test_no_early_commit_behind_an_unreceived_burst(case):
    early, lost = run_pairs(case, 64, (-0.02, 0.02), 12)
    print(f"{case}, K = 64: {early} early commits and {lost} lost of 24")
    assert early <= 1 and lost <= 1


def test_no_early_commit_behind_a_long_unreceived_burst():
    early, lost = run_pairs("no preamble", 1024, (-0.02, 0.02), 3)
    print(f"no preamble, K = 1,024: {early} early commits and {lost} lost of 6")
    assert early == 0 and lost == 0


@pytest.mark.parametrize("case", ["behind 20 dB", "behind 30 dB"])
def test_weak_burst_behind_a_strong_burst(case):
    early, lost = run_pairs(case, 64, (-0.02, 0.0, 0.02), 12)
    print(f"{case}: {early} early commits and {lost} lost of 36 at Es/N0 0.8 dB")
    assert lost <= 4
