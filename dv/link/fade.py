"""Burst error rate in Clarke fading with and without fade compensation."""

import math
import sys

import common
from model import frontend

# Recommended (fade_gain, fade_shift, slope clamp) by Doppler spread fd*T
RECOMMENDED = {
    0.001: (1, 10, 0),
    0.003: (0, 10, 0),
    0.01: (0, 10, 0),
}

RESET = (frontend.FADE_GAIN, frontend.FADE_SHIFT, frontend.FADE_SLOPE_MAX & 0xFF)


def registers(setting):
    gain, shift, clamp = setting
    return dict(fade_shift=shift, fade_slope_max=(gain << 8) | clamp)


def describe(setting):
    fields = registers(setting)
    return f"FADE_SHIFT {fields['fade_shift']:2d}, FADE_SLOPE_MAX 0x{fields['fade_slope_max']:03X}"


def margin(default, lean):
    """Lean minus default burst error rate, and twice the standard deviation of that difference.

    The deviation is that of two independent binomial counts of n bursts at
    their pooled rate. Paired bursts make the true deviation smaller, so the
    test errs toward a miss.
    """
    difference = lean.bler - default.bler
    pooled = (default.burst_errors + lean.burst_errors) / (default.bursts + lean.bursts)
    return difference, 2 * math.sqrt(2 * pooled * (1 - pooled) / default.bursts)


def main():
    parser = common.link_parser("Burst error rate of both builds in Clarke fading", sweep=True)
    parser.add_argument("--k", type=int, default=64, help="information bits per burst")
    parser.add_argument("--ebn0", type=float, default=15.0, help="mean Eb/N0 in dB")
    parser.add_argument("--doppler", type=float, action="append",
                        help="Doppler spread fd*T in cycles per symbol (default 0.001, 0.003, 0.01)")
    parser.add_argument("--bursts", type=int, default=400, help="bursts per build, setting and Doppler spread")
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
    try:
        print(f"K = {args.k}, Eb/N0 {args.ebn0} dB (Es/N0 {common.esn0_of(args.ebn0, profile):.2f} dB), "
              f"{args.bursts} bursts a point", flush=True)
        print("a spread passes when the lean build's burst error rate exceeds the default build's, with its "
              "recommended setting, by more than twice the standard deviation of the difference", flush=True)
        for doppler in args.doppler or list(RECOMMENDED):
            recommended = RECOMMENDED.get(doppler, RESET)
            if doppler not in RECOMMENDED:
                print(f"  fd*T {doppler}: no recommended setting, the reset setting stands in", flush=True)
            runs = [("default", "reset", RESET), ("default", "recommended", recommended), ("lean", "", None)]
            results = {}
            for build, name, setting in runs:

                # Replay the same bursts and noise for every run of a spread
                runner.restart()
                config = dict(changes, **registers(setting)) if setting else changes
                base = dict(receiver="sync", profile=profile, config=config, tables={build: tables[build]},
                            fade_en=build == "default", max_freq=args.max_freq, ebn0=args.ebn0,
                            doppler=doppler / 2)
                counts = runner.run(base, -(-args.bursts // chunk), chunk)[build]
                results[build, name] = counts
                label = f"({describe(setting)})" if setting else "(fade registers unused)"
                print(f"  fd*T {doppler:6.4f}  {build:7s} {name:11s} {label:35s}  bursts {counts.bursts:5d}  "
                      f"burst errors {counts.burst_errors:5d}  BLER {counts.bler:6.3f}  missed {counts.missed:4d}  "
                      f"BER {counts.ber:9.3e}", flush=True)
                if counts.model_errors:
                    failures.append(f"fd*T {doppler}, {build} build {name}: the model raised an error")

            # Judge the recommended setting, and show the reset setting's margin beside it
            lean = results["lean", ""]
            difference, limit = margin(results["default", "reset"], lean)
            print(f"  fd*T {doppler}: lean minus default BLER {difference:+.3f} with the reset setting "
                  f"(2 sigma {limit:.3f})", flush=True)
            difference, limit = margin(results["default", "recommended"], lean)
            clear = difference > limit
            print(f"{'PASS' if clear else 'MISS'} fd*T {doppler}: lean minus default BLER {difference:+.3f} with the "
                  f"recommended setting ({lean.bler:.3f} against {results['default', 'recommended'].bler:.3f}), "
                  f"target above 2 sigma {limit:.3f}", flush=True)
            if not clear:
                failures.append(f"fd*T {doppler}: the default build is not clearly better than the lean build")
    finally:
        runner.close()
    return common.finish("link-fade", failures, runner)


if __name__ == "__main__":
    sys.exit(main())
