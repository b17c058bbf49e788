"""Burst error rate in Clarke fading with and without fade compensation."""

import argparse
import sys

import common

DOPPLER = [0.001, 0.003, 0.01]


def main():
    parser = argparse.ArgumentParser(description="Burst error rate of both builds in Clarke fading")
    common.add_common_arguments(parser)
    parser.add_argument("--k", type=int, default=64, help="information bits per burst")
    parser.add_argument("--ebn0", type=float, default=15.0, help="mean Eb/N0 in dB")
    parser.add_argument("--doppler", type=float, action="append",
                        help="Doppler spread fd*T in cycles per symbol (default 0.001, 0.003, 0.01)")
    parser.add_argument("--bursts", type=int, default=400, help="bursts per build and Doppler spread")
    parser.add_argument("--max-freq", type=float, default=common.ACQ_FREQ_RANGE,
                        help="carrier offsets are drawn within plus and minus this, in cycles per symbol")
    args = parser.parse_args()
    args.build = "both"
    common.header("link-fade", args)
    changes = common.parse_changes(args.set)
    profile = common.link_profile(args.k, **common.parse_changes(args.profile))
    tables = common.build_tables(args)
    chunk = args.chunk or (16 if args.k <= 256 else 4)
    runner = common.Runner(args.jobs, args.seed)
    failures = []
    results = {}
    try:
        print(f"K = {args.k}, Eb/N0 {args.ebn0} dB (Es/N0 {common.esn0_of(args.ebn0, profile):.2f} dB), "
              f"{args.bursts} bursts a point", flush=True)
        for doppler in args.doppler or DOPPLER:
            for build in common.builds(args):
                runner.restart()
                # The channel takes the spread as a fraction of the sample rate
                base = dict(receiver="sync", profile=profile, config=changes, tables={build: tables[build]},
                            fade_en=build == "default", max_freq=args.max_freq, ebn0=args.ebn0,
                            doppler=doppler / 2)
                counts = runner.run(base, -(-args.bursts // chunk), chunk)[build]
                results[doppler, build] = counts
                print(f"  fd*T {doppler:6.4f}  {build:7s}  bursts {counts.bursts:5d}  burst errors "
                      f"{counts.burst_errors:5d}  BLER {counts.bler:8.3e}  missed {counts.missed:4d}  "
                      f"BER {counts.ber:9.3e}", flush=True)
                if counts.model_errors:
                    failures.append(f"fd*T {doppler}, {build} build: the model raised an error")
            better = results[doppler, "default"].bler < results[doppler, "lean"].bler
            verdict = "PASS" if better else "MISS"
            print(f"{verdict} fd*T {doppler}: BLER {results[doppler, 'default'].bler:.3e} with fade compensation "
                  f"against {results[doppler, 'lean'].bler:.3e} without, target lower with it", flush=True)
            if not better:
                failures.append(f"fd*T {doppler}: fade compensation does not lower the burst error rate")
    finally:
        runner.close()
    return common.finish("link-fade", failures, runner)


if __name__ == "__main__":
    sys.exit(main())
