"""Synchronization loss and missed bursts with the whole front end in the loop."""

import sys

import common

TARGET_DB = 0.5
MISS_LIMIT = 0.01
MISS_BURSTS = 2000
CHUNK = {64: 32, 1024: 4}


def missed_burst_check(runner, label, base, points, crossing, chunk, bursts):
    """Missed bursts at the point just below the crossing, topped up to the burst count."""
    below = [p for p in points if p.ebn0 <= crossing and p.counts.ber >= common.BER_TARGET]
    if not below:
        print(f"MISS {label}: no point at or below {crossing:.2f} dB for the missed-burst rate", flush=True)
        return [f"{label}: missed-burst rate not measured"]
    point = max(below, key=lambda p: p.ebn0)
    counts = point.counts
    if counts.bursts < bursts:
        chunks = -(-(bursts - counts.bursts) // chunk)
        counts.add(runner.run(dict(base, ebn0=point.ebn0), chunks, chunk))
    rate = counts.miss_rate
    verdict = "PASS" if rate <= MISS_LIMIT and counts.model_errors == 0 else "MISS"
    print(f"{verdict} {label}: missed bursts {counts.missed} of {counts.bursts} ({100 * rate:.2f}%) at Eb/N0 "
          f"{point.ebn0:.2f} dB, {counts.false_jobs} jobs off the first data symbol, target at most "
          f"{100 * MISS_LIMIT:.0f}%", flush=True)
    return [] if verdict == "PASS" else [f"{label}: missed-burst rate {100 * rate:.2f}%"]


def main():
    parser = common.argument_parser("Eb/N0 at BER 1e-4 with acquisition and tracking against ideal synchronization")
    common.add_common_arguments(parser)
    parser.add_argument("--k", type=int, default=1024, help="information bits per burst")
    parser.add_argument("--start", type=float, help="first Eb/N0 point in dB (default: the ideal result)")
    parser.add_argument("--step", type=float, default=0.25, help="Eb/N0 step in dB before the secant steps")
    parser.add_argument("--ideal", type=float, help="take this Eb/N0 as the ideal-sync result and skip its sweep")
    parser.add_argument("--max-freq", type=float, default=common.ACQ_FREQ_RANGE,
                        help="carrier offsets are drawn within plus and minus this, in cycles per symbol")
    parser.add_argument("--miss-bursts", type=int, default=MISS_BURSTS, help="bursts for the missed-burst rate")
    parser.add_argument("--min-bursts", type=int, default=0, help="bursts per point at least")
    parser.add_argument("--max-bursts", type=int, default=1_000_000, help="bursts per point at most")
    args = parser.parse_args()
    common.header("link-sync", args)
    changes = common.parse_changes(args.set)
    profile = common.link_profile(args.k, **common.parse_changes(args.profile))
    chunk = CHUNK.get(args.k, 8)
    runner = common.Runner(args.jobs, args.seed)
    failures = []
    try:
        for build in common.builds(args):
            table = common.build_table(build, args)
            base = dict(profile=profile, config=changes, table=table, fade_en=build == "default",
                        max_freq=args.max_freq)
            ideal = args.ideal
            if ideal is None:
                print(f"K = {args.k}, {build} build: ideal synchronization", flush=True)
                start = 2.5 if args.start is None else args.start
                points, ideal = common.sweep(runner, "ideal", dict(base, receiver="fixed"), start, args.step,
                                             chunk, args.min_bursts, args.max_bursts)
                failures += common.check_points(points, f"{build} ideal")
                if ideal is None:
                    continue
            print(f"K = {args.k}, {build} build: acquisition and tracking, offsets within +-{args.max_freq} "
                  f"cycle per symbol", flush=True)
            start = round(ideal, 1) if args.start is None else args.start
            sync_base = dict(base, receiver="sync")
            points, synced = common.sweep(runner, "sync", sync_base, start, args.step, chunk, args.min_bursts,
                                          args.max_bursts)
            failures += common.check_points(points, f"{build} sync")
            failures += common.judge(f"K = {args.k}, {build} build: synchronization loss", synced, ideal, TARGET_DB)
            if synced is not None:
                failures += missed_burst_check(runner, f"K = {args.k}, {build} build", sync_base, points, synced,
                                               chunk, args.miss_bursts)
            print(f"  elapsed {common.elapsed(runner)}", flush=True)
    finally:
        runner.close()
    return common.finish("link-sync", failures, runner)


if __name__ == "__main__":
    sys.exit(main())
