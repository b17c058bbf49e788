"""Synchronization loss and missed bursts with the whole front end in the loop."""

import sys

import common

TARGET_DB = 0.5
MISS_LIMIT = 0.01
MISS_BURSTS = 2000
CHUNK = {64: 32, 1024: 8}


def missed_burst_check(runner, label, base, ebn0, name, chunk, bursts):
    """Missed bursts at the Eb/N0 where the loss would be exactly the target."""
    counts = runner.run(dict(base, ebn0=ebn0), -(-bursts // chunk), chunk)[name]
    print(f"  {name:8s} Eb/N0 {ebn0:6.2f} dB  missed {counts.missed} of {counts.bursts}  "
          f"jobs off the first data symbol {counts.false_jobs}  BER {counts.ber:9.3e}  "
          f"slips {counts.slips} of {counts.detected} detected", flush=True)
    rate = counts.miss_rate
    verdict = "PASS" if rate <= MISS_LIMIT and counts.model_errors == 0 else "MISS"
    print(f"{verdict} {label}: missed bursts {counts.missed} of {counts.bursts} ({100 * rate:.2f}%) at Eb/N0 "
          f"{ebn0:.2f} dB, ideal synchronization plus {TARGET_DB} dB, target at most {100 * MISS_LIMIT:.0f}%",
          flush=True)
    return [] if verdict == "PASS" else [f"{label}: missed-burst rate {100 * rate:.2f}%"]


def loss_check(label, points, name, found, ideal, span):
    """The synchronization loss, or its lower bound when the sweep stopped at its span."""
    if found is not None:
        return common.judge(f"{label}: synchronization loss", found, ideal, TARGET_DB)
    above = [p.ebn0 for p in points if p.counts[name].ber >= common.BER_TARGET]
    if not above:
        return common.judge(f"{label}: synchronization loss", None, ideal, TARGET_DB)
    top = max(above)
    print(f"MISS {label}: synchronization loss more than {top - ideal:.2f} dB (BER still above 1e-4 at "
          f"{top:.2f} dB, the sweep stops {span} dB above the ideal {ideal:.2f} dB)", flush=True)
    return [f"{label}: synchronization loss more than {top - ideal:.2f} dB"]


def main():
    parser = common.link_parser("Eb/N0 at BER 1e-4 with acquisition and tracking in the loop "
                                "against ideal synchronization", sweep=True)
    parser.add_argument("--k", type=int, default=1024, help="information bits per burst")
    parser.add_argument("--start", type=float, help="first Eb/N0 point in dB (default: the ideal result)")
    parser.add_argument("--step", type=float, default=0.25, help="Eb/N0 step in dB before the secant steps")
    parser.add_argument("--ideal", action="append", metavar="[BUILD=]DB",
                        help="take this Eb/N0 as the ideal-sync result of a build (of every build without BUILD=)")
    parser.add_argument("--max-freq", type=float, default=common.ACQ_FREQ_RANGE,
                        help="carrier offsets are drawn within plus and minus this, in cycles per symbol")
    parser.add_argument("--miss-bursts", type=int, default=MISS_BURSTS,
                        help="bursts for the missed-burst rate (0 skips that check, which then fails the run)")
    parser.add_argument("--span", type=float, default=3.0,
                        help="the sweep stops this many dB above the ideal result")
    parser.add_argument("--max-points", type=int, default=16, help="Eb/N0 points per sweep at most")
    parser.add_argument("--min-bursts", type=int, default=0, help="bursts per point at least")
    parser.add_argument("--max-bursts", type=int, default=1_000_000, help="bursts per point at most")
    args = parser.parse_args()
    common.header("link-sync", args)
    changes = common.parse_changes(args.set)
    profile = common.link_profile(args.k, **common.parse_changes(args.profile))
    tables = common.build_tables(args)
    chunk = args.chunk or CHUNK.get(args.k, 8)
    runner = common.Runner(args.jobs, args.seed)
    failures = []
    try:
        # Take the ideal-sync result from link-fixed when its settings and model match
        ideal = common.stored_ideal(args, args.k)
        for item in args.ideal or []:
            build, _, value = item.rpartition("=")
            ideal.update({name: float(value) for name in tables if build in ("", name)})
        missing = [build for build in tables if build not in ideal]
        if missing:
            print(f"K = {args.k}: ideal synchronization, {' and '.join(missing)} build", flush=True)
            start = 3.0 if args.start is None else args.start
            base = dict(profile=profile, config=changes, tables={b: tables[b] for b in missing}, receiver="fixed")
            points, found = common.sweep(runner, base, missing, start, args.step, chunk, args.min_bursts,
                                         args.max_bursts)
            for build in missing:
                failures += common.check_points(points, build, f"{build} ideal")
            ideal.update(found)
        for build in tables:
            print(f"K = {args.k}, {build} build: ideal synchronization at BER 1e-4 {ideal.get(build)} dB", flush=True)

        for build in tables:
            if ideal.get(build) is None:
                continue
            print(f"K = {args.k}, {build} build: acquisition and tracking, carrier offsets within +-{args.max_freq} "
                  f"cycle per symbol", flush=True)
            label = f"K = {args.k}, {build} build"
            base = dict(receiver="sync", profile=profile, config=changes, tables={build: tables[build]},
                        fade_en=build == "default", max_freq=args.max_freq)

            # Count missed bursts where the loss would just meet its target
            if args.miss_bursts > 0:
                failures += missed_burst_check(runner, label, base, round(ideal[build] + TARGET_DB, 2), build,
                                               chunk, args.miss_bursts)
            else:
                print(f"SKIP {label}: missed-burst check not run (--miss-bursts 0)", flush=True)
                failures.append(f"{label}: missed-burst check not run")

            # Sweep for the crossing, up to span above the ideal result
            start = round(ideal[build] + 0.1, 1) if args.start is None else args.start
            points, found = common.sweep(runner, base, [build], start, args.step, chunk, args.min_bursts,
                                         args.max_bursts, max_points=args.max_points,
                                         max_ebn0=ideal[build] + args.span)
            failures += common.check_points(points, build, f"{build} sync")
            failures += loss_check(label, points, build, found[build], ideal[build], args.span)
            print(f"  elapsed {common.elapsed(runner)}", flush=True)
    finally:
        runner.close()
    return common.finish("link-sync", failures, runner)


if __name__ == "__main__":
    sys.exit(main())
