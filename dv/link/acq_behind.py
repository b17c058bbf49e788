"""Bursts at the minimum guard behind another burst, before and after the floor and level rules."""

import multiprocessing
import sys
import time

import numpy as np

import acq_paired
import common
from common import frontend

# Last revision whose floor level followed every burst and whose level estimate went on from the last burst
BEFORE_RULES = "268c1854174d1e461e723f1100f4846bab62c93b"

RUNS = (
    ("no preamble", 64, (-0.02, 0.02)),
    ("other lead", 64, (-0.02, 0.02)),
    ("no preamble", 1024, (-0.02, 0.02)),
    ("behind 20 dB", 64, (-0.02, 0.0, 0.02)),
    ("behind 30 dB", 64, (-0.02, 0.0, 0.02)),
    ("alone", 64, (-0.02, 0.0, 0.02)),
)

OLD = None


def trial(task):
    """Both receivers on the same pair of bursts; (early, received) per receiver."""
    case, k, freq, seed = task
    rng = np.random.default_rng(seed)
    items, second, peak = common.behind_pair(rng, case, k, freq)
    profile = common.link_profile(k)
    verdicts = {}
    for name, model in (("before", OLD), ("after", frontend)):
        cfg = model.Config(prof=[[profile, profile] for _ in range(8)], fade_en=True)
        run = model.run_channel(0, items, cfg)
        verdicts[name] = common.judge_second(run, second, peak, model.ACQ_HOLD)
    return case, k, freq, verdicts


def main():
    global OLD
    parser = common.link_parser("Early commits and lost bursts behind another burst at the "
                                "minimum guard, on the same bursts before and after",
                                build=False, chunk=False)
    parser.add_argument("--trials", type=int, default=100, help="burst pairs per case and offset at K = 64")
    parser.add_argument("--long-trials", type=int, default=40, help="burst pairs per offset at K = 1,024")
    parser.add_argument("--cases", nargs="+", type=int, default=list(range(len(RUNS))),
                        help="numbers of the runs to make, 0 to 5 in the order reported")
    parser.add_argument("--before-rules", default=BEFORE_RULES, help="revision that holds the earlier rules")
    args = parser.parse_args()
    OLD, _ = acq_paired.load_old_model(args.before_rules)
    runs = [(number, RUNS[number]) for number in args.cases]
    tasks = []
    for number, (case, k, offsets) in runs:
        trials = args.trials if k == 64 else args.long_trials
        tasks += [(case, k, freq, [args.seed, number, n, int(round(1000 * freq)) + 100])
                  for freq in offsets for n in range(trials)]
    print(f"acq-behind: {len(tasks)} burst pairs, earlier rules of {args.before_rules[:12]}, jobs {args.jobs}",
          flush=True)
    started = time.time()
    counts = {}
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        for done, (case, k, freq, verdicts) in enumerate(pool.imap_unordered(trial, tasks, chunksize=2), 1):
            tally = counts.setdefault((case, k, freq), {"pairs": 0})
            tally["pairs"] += 1
            for name, (early, received) in verdicts.items():
                tally[f"{name} early"] = tally.get(f"{name} early", 0) + early
                tally[f"{name} lost"] = tally.get(f"{name} lost", 0) + (not received)
            if done % 100 == 0:
                print(f"  {done} of {len(tasks)} pairs, {time.time() - started:.0f} s", flush=True)

    # Report per case and offset
    worse = 0
    for _, (case, k, offsets) in runs:
        for freq in offsets:
            tally = counts[(case, k, freq)]
            print(f"{case:13s} K = {k:4d}, offset {freq:+.2f}: {tally['pairs']} pairs, early commits "
                  f"{tally['before early']} before, {tally['after early']} after; lost "
                  f"{tally['before lost']} before, {tally['after lost']} after", flush=True)
            worse += tally["after lost"] > tally["before lost"]
    verdict = "PASS" if worse == 0 else "FAIL"
    print(f"{verdict} acq-behind: {worse} case(s) lose more bursts after than before; wall time "
          f"{time.time() - started:.0f} s", flush=True)
    return 0 if worse == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
