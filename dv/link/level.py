"""Received bursts against the input amplitude."""

import multiprocessing
import sys
import time

import numpy as np
from scipy import stats

import acq_paired
import common
from common import burst, channel, frontend

# Nominal level and input range of the interface specification
NOMINAL = 512.0
INPUT_RANGE = (32.0, 1024.0)

# Half-octave steps over the input range
AMPLITUDES = (32, 45, 64, 91, 128, 181, 256, 362, 512, 724, 1024)
MISS_LIMIT = 0.01

# Family-wise significance of the paired comparisons with the nominal level
FAMILY_ALPHA = 0.05

# Eb/N0 at BER 1e-4 with ideal synchronization (make link-fixed), by K and build
IDEAL_EBN0 = {(64, "default"): 7.30, (64, "lean"): 7.31, (1024, "default"): 3.98, (1024, "lean"): 4.04}
SYNC_LOSS = 0.5


def full_scale_db(amplitude):
    return 20 * np.log10(amplitude / 2048)


def stage_levels(run, peak):
    """Strong-signal floor and gain at the commit and the median levels of the tracked interpolants."""
    floor = gain = None
    for n in run.detects:
        if abs(n - frontend.ACQ_HOLD - peak) < 8:
            common_part = frontend.rec_common(run.trace[n]["acq"].rec)
            level, noise = common_part["level"], frontend.floor_level(common_part["noise"])
            floor = frontend.ACQ_STRONG / 32 * max(1 - noise * noise / (level * level), 0) if level else 0.0
            table, exponent = frontend.sync_gain(level)
            gain = table * 2.0 ** exponent / 128
            break

    # Take the strobed interpolants of track mode, after fol_sync and after fol_fade
    synced, weighted, zeros = [], [], []
    for stages in run.trace:
        if frontend.rec_common(stages["mf"].rec)["mode"] != frontend.MODE_TRACK:
            continue
        for k in range(stages["sync"].interp_cnt):
            if not (stages["sync"].interp_strobe >> k) & 1:
                continue
            synced.append(np.hypot(*stages["sync"].interp[k]))
            weighted.append(np.hypot(*stages["fade"].interp[k]))
            zeros.append(all(-128 <= part < 128 for part in stages["fade"].interp[k]))
    if not synced:
        return floor, None, None, None, gain
    return floor, float(np.median(synced)), float(np.median(weighted)), float(np.mean(zeros)), gain


def burst_task(task):
    """Outcome of every burst of the task at every amplitude, on the same bursts and noise."""
    rng = np.random.default_rng(task["seed"])
    profile = common.link_profile(task["k"])
    cfg = common.link_config(profile, task["build"] == "default", task["config"])
    table = common.maxstar_table() if task["build"] == "default" else None
    rate_max = 2.0 * min(cfg.doppler_rate_max, 2047) / 2 ** 32
    tally = {amplitude: dict(bursts=0, received=0, no_commit=0, refused=0, failed=0, bit_errors=0,
                             bits=0, false_jobs=0, stages=[], outcomes=[]) for amplitude in task["amplitudes"]}
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        impairments = channel.random_impairments(rng, max_freq=task["max_freq"], max_rate=rate_max,
                                                 delay_range=common.LEAD_IN, esn0_db=task["esn0"])
        total = int(impairments.delay) + 2 * len(bst.alpha) + 32
        samples, _ = channel.receive(bst, total, impairments, rng)
        peak = impairments.delay + 63

        for amplitude in task["amplitudes"]:
            counts = tally[amplitude]
            counts["bursts"] += 1
            counts["bits"] += profile.k

            # Quantize at this amplitude, then apply the gain ahead of the block
            i_val, q_val = burst.quantize_iq(samples, amplitude)
            i_val = np.clip(i_val * task["gain"], -2048, 2047)
            q_val = np.clip(q_val * task["gain"], -2048, 2047)
            run = frontend.run_channel(0, list(zip(i_val.tolist(), q_val.tolist())), cfg, trace=True)
            counts["stages"].append(stage_levels(run, peak))

            # Sort the jobs into the one of this burst and false ones
            own = [job for job in run.bursts if job.detect_sample is not None
                   and abs(job.detect_sample - frontend.ACQ_HOLD - peak) < 8]
            counts["false_jobs"] += len(run.bursts) - len(own)
            if not own:
                commits = [n for n in run.detects if abs(n - frontend.ACQ_HOLD - peak) < 8]
                counts["refused" if commits else "no_commit"] += 1
                counts["bit_errors"] += profile.k
                counts["outcomes"].append(False)
                continue
            decided = common.decode_fixed(profile, own[:1], table)[0]
            errors = int(np.count_nonzero(decided != bst.info))
            counts["bit_errors"] += errors
            counts["received" if errors == 0 else "failed"] += 1
            counts["outcomes"].append(errors == 0)
    return task["build"], task["esn0"], task["seed"], tally


def stage_line(stages):
    """Medians over the bursts of a point, each figure over the bursts that reached its stage."""
    def median(index, scale=1.0):
        values = [row[index] * scale for row in stages if row[index] is not None]
        return f"{np.median(values):.3g}" if values else "none"
    return (f"gain {median(4)}, strong-signal floor at the commit {median(0)}, tracked interpolant {median(1)}, "
            f"after fol_fade {median(2)}, matched-filter entries at 0 {median(3, 100)}%")


def paired_test(nominal, other):
    """One-sided exact McNemar test that a level receives fewer of the same bursts than the nominal level.

    Returns the bursts received only at the nominal level, only at the other
    level, and the p-value of the first count given the discordant pairs.
    """
    lost = sum(1 for a, b in zip(nominal, other) if a and not b)
    gained = sum(1 for a, b in zip(nominal, other) if b and not a)
    if lost + gained == 0:
        return lost, gained, 1.0
    return lost, gained, float(stats.binomtest(lost, lost + gained, 0.5, alternative="greater").pvalue)


def judged(amplitude, args):
    return args.range[0] <= amplitude <= args.range[1]


def main():
    parser = common.link_parser("Received share of bursts per input amplitude on the model")
    parser.add_argument("--k", type=int, default=64, help="information bits per burst")
    parser.add_argument("--bursts", type=int, default=128, help="bursts per Es/N0 and build")
    parser.add_argument("--esn0", type=float, nargs="+", default=[10.0, 0.8], help="Es/N0 points in dB")
    parser.add_argument("--operating-point", action="store_true",
                        help="use the K = 1,024 operating point of each build instead of --esn0")
    parser.add_argument("--amplitudes", type=float, nargs="+", default=list(AMPLITUDES),
                        help="signal amplitudes in LSB of the 12-bit samples")
    parser.add_argument("--range", type=float, nargs=2, default=INPUT_RANGE, metavar=("LOW", "HIGH"),
                        help="amplitudes judged against the nominal level and the targets")
    parser.add_argument("--max-freq", type=float, default=0.0, help="largest carrier offset in cycles per symbol")
    parser.add_argument("--gain", type=int, default=1,
                        help="integer gain on the 12-bit samples, a gain ahead of the block that adds no resolution")
    parser.add_argument("--set", action="append", metavar="FIELD=VALUE",
                        help="change a front-end config field, for example --set noise_shift=4")
    args = parser.parse_args()

    builds = common.builds(args)
    profile = common.link_profile(args.k)
    config = common.parse_changes(args.set)
    points = {build: ([common.esn0_of(acq_paired.OPERATING_POINT[build], profile)] if args.operating_point
                      else list(args.esn0)) for build in builds}
    print(f"link-level: K = {args.k}, {args.bursts} bursts per point, amplitudes "
          f"{', '.join(f'{a:g}' for a in args.amplitudes)} LSB, carrier offsets up to {args.max_freq} cycle per "
          f"symbol, gain {args.gain}, jobs {args.jobs}", flush=True)
    if config:
        print(f"changes: {args.set}", flush=True)
    print(f"judged amplitudes {args.range[0]:g} to {args.range[1]:g} LSB ({full_scale_db(args.range[0]):.1f} to "
          f"{full_scale_db(args.range[1]):.1f} dBFS) against the nominal {NOMINAL:g} LSB on the same bursts and noise",
          flush=True)

    # Split every point into tasks with their own seeds, the same for every amplitude and build
    chunks = -(-args.bursts // args.chunk)
    tasks = [dict(build=build, esn0=esn0, k=args.k, count=args.chunk, amplitudes=args.amplitudes,
                  max_freq=args.max_freq, gain=args.gain, config=config,
                  seed=[args.seed, args.k, int(round(1000 * esn0)), int(round(1e4 * args.max_freq)), n])
             for build in builds for esn0 in points[build] for n in range(chunks)]
    started = time.time()
    totals = {}
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        for done, (build, esn0, _, tally) in enumerate(pool.imap_unordered(burst_task, tasks), 1):
            for amplitude, counts in tally.items():
                total = totals.setdefault((build, esn0, amplitude), {})
                for key, value in counts.items():
                    total[key] = total.get(key, type(value)()) + value
            if done % 8 == 0 or done == len(tasks):
                print(f"  {done} of {len(tasks)} tasks, {time.time() - started:.0f} s", flush=True)

    # Compare every judged amplitude with the nominal level on the same bursts, Bonferroni over all comparisons
    nominal_present = NOMINAL in args.amplitudes
    others = [a for a in args.amplitudes if judged(a, args) and a != NOMINAL]
    comparisons = len(others) * sum(len(points[build]) for build in builds)
    alpha = FAMILY_ALPHA / max(comparisons, 1)
    print(f"test: one-sided exact McNemar test on the bursts received (decoded without a bit error) at an amplitude "
          f"and at {NOMINAL:g} LSB, a miss where p < {FAMILY_ALPHA} / {comparisons} = {alpha:.2e}", flush=True)
    if others and not nominal_present:
        print(f"MISS the nominal amplitude {NOMINAL:g} LSB is not in the run, so nothing can be compared", flush=True)
        return 1

    # Report each point and judge the amplitudes in range
    failures = []
    for build in builds:
        for esn0 in points[build]:
            ebn0 = esn0 - 10 * np.log10(args.k / common.burst_symbols(profile))
            target_judged = ebn0 >= IDEAL_EBN0.get((args.k, build), np.inf) + SYNC_LOSS
            print(f"{build} build, Es/N0 {esn0:.2f} dB (Eb/N0 {ebn0:.2f} dB):", flush=True)
            for amplitude in args.amplitudes:
                c = totals[(build, esn0, amplitude)]
                missed = c["no_commit"] + c["refused"]
                ber = c["bit_errors"] / c["bits"]
                line = (f"amplitude {amplitude:6g} LSB ({full_scale_db(amplitude):6.1f} dBFS): received "
                        f"{c['received']:4d} of {c['bursts']} ({100 * c['received'] / c['bursts']:5.1f}%), missed "
                        f"{missed} ({c['no_commit']} no commit, {c['refused']} refused), failed decoding "
                        f"{c['failed']}, BER {ber:.2e}, false jobs {c['false_jobs']}")
                verdict = "----"
                reasons = []
                if judged(amplitude, args):
                    if amplitude != NOMINAL:
                        lost, gained, p_value = paired_test(totals[(build, esn0, NOMINAL)]["outcomes"], c["outcomes"])
                        line += f", against {NOMINAL:g} LSB lost {lost} gained {gained} p = {p_value:.2e}"
                        if p_value < alpha:
                            reasons.append("fewer received than at the nominal level")
                    if target_judged and missed > MISS_LIMIT * c["bursts"]:
                        reasons.append("missed bursts above 1 %")
                    if target_judged and ber > common.BER_TARGET:
                        reasons.append("BER above 1e-4")
                    verdict = "MISS" if reasons else "PASS"
                    if reasons:
                        failures.append(f"{build} build, Es/N0 {esn0:.2f} dB, amplitude {amplitude:g} LSB: "
                                        f"{', '.join(reasons)}")
                print(f"  {verdict} {line}", flush=True)
                print(f"       {stage_line(c['stages'])}", flush=True)
            if target_judged:
                print("  targets at judged amplitudes: missed bursts at most 1 % and BER at most 1e-4, since Eb/N0 "
                      "is at least 0.5 dB above ideal synchronization", flush=True)
            else:
                print("  Eb/N0 is less than 0.5 dB above ideal synchronization, so only the paired test is judged",
                      flush=True)
    print(f"link-level: wall time {time.time() - started:.0f} s", flush=True)
    for failure in failures:
        print(f"  MISS {failure}", flush=True)
    print(f"link-level: {'FAIL' if failures else 'all judged amplitudes met their targets'}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
