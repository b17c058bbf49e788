"""Early commits on strong bursts at the minimum guard and after a clean start."""

import multiprocessing
import sys
import time

import numpy as np

import common
from common import burst, channel, frontend

LEVEL = common.LEVEL
EDGE = common.ACQ_FREQ_RANGE

# A commit further than this from the true peak, in samples, is early or late
TOLERANCE = 1.5

SCENARIOS = ("behind", "clean")


def peak_sample(delay):
    """Sample at which reference sample 63 meets the newest sample, for a burst starting at delay."""
    return delay + 63


def trial(args):
    """One strong burst per scenario; returns (scenario, freq sign, verdict) per burst checked."""
    seed, esn0_range, k = args
    rng = np.random.default_rng(seed)
    profile = common.link_profile(k)
    cfg = common.link_config(profile, True, {})
    results = []
    for scenario in SCENARIOS:
        sign = 1 if rng.integers(0, 2) else -1
        freq = sign * EDGE
        esn0 = rng.uniform(*esn0_range)
        lead_in = rng.uniform(*common.LEAD_IN)

        # Place one burst, or two back to back when the second follows at the minimum guard
        bursts = [burst.random_burst(rng, profile)]
        if scenario == "behind":
            bursts.append(burst.random_burst(rng, profile))
        starts = [lead_in]
        for previous in bursts[:-1]:
            starts.append(starts[-1] + 2 * len(previous.alpha))
        total = int(starts[-1]) + 2 * len(bursts[-1].alpha) + 64
        signal = np.zeros(total, dtype=complex)
        for bst, start in zip(bursts, starts):
            impairments = channel.Impairments(delay=start, phase=rng.uniform(-np.pi, np.pi), freq=freq)
            part, _ = channel.receive(bst, total, impairments, rng)
            signal += part
        signal = channel.awgn(signal, esn0, rng)
        i_val, q_val = burst.quantize_iq(signal, LEVEL)
        run = frontend.run_channel(0, list(zip(i_val.tolist(), q_val.tolist())), cfg)

        # Judge the commit of the last burst against its true peak
        peak = peak_sample(starts[-1])
        window = [n - frontend.ACQ_HOLD for n in run.detects
                  if starts[-1] - 64 <= n - frontend.ACQ_HOLD <= peak + 64]
        if not window:
            verdict = "missed"
        else:
            offset = window[0] - peak
            verdict = "early" if offset < -TOLERANCE else "late" if offset > TOLERANCE else "on time"
        results.append((scenario, sign, verdict, round(esn0, 1)))
    return results


def main():
    parser = common.link_parser("Early commits on strong bursts at both edges of the frequency range",
                                build=False, chunk=False)
    parser.add_argument("--trials", type=int, default=1000, help="bursts per scenario")
    parser.add_argument("--k", type=int, default=64, help="information bits per burst")
    parser.add_argument("--esn0", type=float, nargs=2, default=(20.0, 30.0), metavar=("LOW", "HIGH"),
                        help="Es/N0 range in dB")
    args = parser.parse_args()
    print(f"acq-early: {args.trials} trials per scenario, K = {args.k}, Es/N0 {args.esn0[0]} to {args.esn0[1]} dB, "
          f"carrier offsets at +-{EDGE} cycle per symbol, jobs {args.jobs}", flush=True)
    started = time.time()
    counts = {}
    tasks = [([args.seed, n], tuple(args.esn0), args.k) for n in range(args.trials)]
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        for done, results in enumerate(pool.imap_unordered(trial, tasks, chunksize=4), 1):
            for scenario, sign, verdict, esn0 in results:
                key = (scenario, sign)
                counts.setdefault(key, {}).setdefault(verdict, 0)
                counts[key][verdict] += 1
                if verdict == "early":
                    print(f"  early commit: {scenario}, offset {sign * EDGE:+.2f}, Es/N0 {esn0} dB", flush=True)
            if done % 100 == 0:
                print(f"  {done} of {args.trials} trials, {time.time() - started:.0f} s", flush=True)

    failures = 0
    for scenario in SCENARIOS:
        for sign in (-1, 1):
            tally = counts.get((scenario, sign), {})
            bursts = sum(tally.values())
            print(f"{scenario:7s} offset {sign * EDGE:+.2f}: {bursts} bursts, early {tally.get('early', 0)}, "
                  f"on time {tally.get('on time', 0)}, late {tally.get('late', 0)}, missed {tally.get('missed', 0)}",
                  flush=True)
            failures += tally.get("early", 0)
    verdict = "PASS" if failures == 0 else "FAIL"
    print(f"{verdict} acq-early: {failures} early commits, target 0; wall time {time.time() - started:.0f} s", flush=True)
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
