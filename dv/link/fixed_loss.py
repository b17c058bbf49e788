"""Fixed-point loss in AWGN with ideal synchronization."""

import sys
import time

import common

TARGET_DB = 0.3
START = {64: 6.0, 1024: 2.5}
CHUNK = {64: 64, 1024: 8}


def main():
    parser = common.argument_parser("Eb/N0 at BER 1e-4 of the fixed-point and the floating-point receiver")
    common.add_common_arguments(parser)
    parser.add_argument("--k", type=int, action="append", help="information bits per burst (64, 1024)")
    parser.add_argument("--start", type=float, help="first Eb/N0 point in dB")
    parser.add_argument("--step", type=float, default=0.5, help="Eb/N0 step in dB before the secant steps")
    parser.add_argument("--min-bursts", type=int, default=0, help="bursts per point at least")
    parser.add_argument("--max-bursts", type=int, default=1_000_000, help="bursts per point at most")
    args = parser.parse_args()
    common.header("link-fixed", args)
    changes = common.parse_changes(args.set)
    runner = common.Runner(args.jobs, args.seed)
    failures = []
    try:
        for k in args.k or [1024, 64]:
            profile = common.link_profile(k, **common.parse_changes(args.profile))
            start = START.get(k, 4.0) if args.start is None else args.start
            base = dict(profile=profile, config=changes, table=None, fade_en=False)
            print(f"K = {k}: floating-point max-log-MAP receiver", flush=True)
            points, reference = common.sweep(runner, "float", dict(base, receiver="float"), start, args.step,
                                             CHUNK.get(k, 16), args.min_bursts, args.max_bursts)
            failures += common.check_points(points, f"K = {k} float")
            for build in common.builds(args):
                table = common.build_table(build, args)
                print(f"K = {k}: fixed-point receiver, {build} build", flush=True)
                points, fixed = common.sweep(runner, build, dict(base, receiver="fixed", table=table),
                                             start, args.step, CHUNK.get(k, 16), args.min_bursts, args.max_bursts)
                failures += common.check_points(points, f"K = {k} {build}")
                failures += common.judge(f"K = {k}, {build} build: fixed-point loss", fixed, reference,
                                         TARGET_DB)
                print(f"  elapsed {common.elapsed(runner)}", flush=True)
    finally:
        runner.close()
    return common.finish("link-fixed", failures, runner)


if __name__ == "__main__":
    sys.exit(main())
