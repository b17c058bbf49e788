"""Fixed-point loss in AWGN with ideal synchronization."""

import sys

import common

TARGET_DB = 0.3
START = {64: 6.0, 1024: 3.5}
CHUNK = {64: 64, 1024: 16}


def main():
    parser = common.link_parser("Eb/N0 at BER 1e-4 of the fixed-point and the floating-point receiver", sweep=True)
    parser.add_argument("--k", type=int, action="append", help="information bits per burst (64, 1024)")
    parser.add_argument("--start", type=float, help="first Eb/N0 point in dB")
    parser.add_argument("--step", type=float, default=0.5, help="Eb/N0 step in dB before the secant steps")
    parser.add_argument("--receiver", choices=["both", "fixed", "float"], default="both",
                        help="receivers to sweep; a loss needs both")
    parser.add_argument("--min-bursts", type=int, default=0, help="bursts per point at least")
    parser.add_argument("--max-bursts", type=int, default=1_000_000, help="bursts per point at most")
    args = parser.parse_args()
    common.header("link-fixed", args)
    changes = common.parse_changes(args.set)
    tables = common.build_tables(args)
    runner = common.Runner(args.jobs, args.seed)
    failures = []
    try:
        for k in args.k or [1024, 64]:
            profile = common.link_profile(k, **common.parse_changes(args.profile))
            start = START.get(k, 4.0) if args.start is None else args.start
            chunk = args.chunk or CHUNK.get(k, 16)
            base = dict(profile=profile, config=changes, tables=tables)

            # Run the fixed-point receiver first, one front end for both decoder tables, because link-sync
            # reuses its result
            fixed_points, fixed, reference = [], {build: None for build in tables}, None
            if args.receiver != "float":
                print(f"K = {k}: fixed-point receiver, {' and '.join(tables)} build", flush=True)
                fixed_points, fixed = common.sweep(runner, dict(base, receiver="fixed"), list(tables), start,
                                                   args.step, chunk, args.min_bursts, args.max_bursts)
                common.store_ideal(args, k, {name: value for name, value in fixed.items() if value is not None})

            # Run the floating-point receiver
            if args.receiver != "fixed":
                print(f"K = {k}: floating-point max-log-MAP receiver", flush=True)
                points, found = common.sweep(runner, dict(base, receiver="float"), ["float"], start, args.step,
                                             chunk, args.min_bursts, args.max_bursts)
                failures += common.check_points(points, "float", f"K = {k} float")
                reference = found["float"]
                print(f"K = {k}: float receiver at BER 1e-4 {reference} dB", flush=True)

            for build in tables:
                if args.receiver == "float":
                    continue
                print(f"K = {k}: {build} build at BER 1e-4 {fixed[build]} dB", flush=True)
                failures += common.check_points(fixed_points, build, f"K = {k} {build}")
                failures += common.judge(f"K = {k}, {build} build: fixed-point loss", fixed[build], reference,
                                         TARGET_DB)
            print(f"  elapsed {common.elapsed(runner)}", flush=True)
    finally:
        runner.close()
    return common.finish("link-fixed", failures, runner)


if __name__ == "__main__":
    sys.exit(main())
