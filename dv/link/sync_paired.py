"""Slips and missed bursts of the present loops against the earlier loops, on the same bursts."""

import multiprocessing
import sys
import time
from dataclasses import replace

import numpy as np

import acq_paired
import common
from common import burst, channel, frontend

# Loops of the two-stage acquisition, before any change to the loops
OLD_LOOPS = "75ab7581f46ad04306838078101c5794e31ac8cb"

OPERATING_POINT = acq_paired.OPERATING_POINT
SLIP_LIMIT = 1e-4
MISS_LIMIT = 0.01


def old_loop_config(profile, fade_en):
    """The earlier model's settings for the same profile, reset loop gains included."""
    old_frontend, _ = acq_paired.OLD
    return old_frontend.Config(prof=[[profile, profile] for _ in range(8)], fade_en=fade_en)


def ideal_twins(profile, rows):
    """Ideally synchronized spill of every burst in rows (or None where it fails verification)."""
    if not rows:
        return []
    cfg = common.link_config(replace(profile, verify_thr=0), False, {})
    batch = common.mf_batch.ideal_fixed_batch(cfg, profile, np.array([r[0] for r in rows]),
                                              np.array([r[1] for r in rows]))
    spilled = iter(batch.spilled())
    return [next(spilled) if valid else None for valid in batch.valid]


def paired_task(task):
    """Both loop versions on the same bursts and noise; counts per version."""
    rng = np.random.default_rng(task["seed"])
    profile = task["profile"]
    esn0_db = common.esn0_of(task["ebn0"], profile)
    new_cfg = common.link_config(profile, task["fade_en"], {})
    old_frontend, _ = acq_paired.OLD
    old_cfg = old_loop_config(profile, task["fade_en"])
    rate_max = 2.0 * min(new_cfg.doppler_rate_max, 2047) / 2 ** 32
    names = ("new", "old")
    tally = {name: dict(missed=0, false_jobs=0, detected=0, slips=0, failures=0) for name in names}
    jobs = {name: [] for name in names}
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        impairments = channel.random_impairments(rng, max_freq=common.ACQ_FREQ_RANGE, max_rate=rate_max,
                                                 delay_range=common.LEAD_IN, esn0_db=esn0_db)
        total = int(impairments.delay) + 2 * len(bst.alpha) + 32
        samples, _ = channel.receive(bst, total, impairments, rng)
        i_val, q_val = burst.quantize_iq(samples, common.LEVEL)
        items = list(zip(i_val.tolist(), q_val.tolist()))
        twin = None
        for name, model, cfg in (("new", frontend, new_cfg), ("old", old_frontend, old_cfg)):
            run = model.run_channel(0, items, cfg)
            good = [b for b in run.bursts if common.aligned(b, bst)]
            tally[name]["false_jobs"] += len(run.bursts) - len(good)
            if not good:
                tally[name]["missed"] += 1
                continue
            twin = twin or common.ideal_received(bst, samples, impairments)
            jobs[name].append((bst.info, good[0], twin))

    # Decode every job and, where it fails, its ideally synchronized twin
    table = task["table"]
    for name in names:
        if not jobs[name]:
            continue
        infos = [job[0] for job in jobs[name]]
        decided = common.decode_fixed(profile, [job[1] for job in jobs[name]], table)
        failed = [n for n, info in enumerate(infos) if np.any(decided[n] != info)]
        twins = ideal_twins(profile, [jobs[name][n][2] for n in failed])
        usable = [(n, spill) for n, spill in zip(failed, twins) if spill is not None]
        again = common.decode_fixed(profile, [spill for _, spill in usable], table)
        tally[name]["detected"] += len(infos)
        tally[name]["failures"] += len(failed)
        tally[name]["slips"] += sum(int(not np.any(bits != infos[n])) for (n, _), bits in zip(usable, again))
    return tally


def main():
    parser = common.link_parser("Paired slips of the earlier and present loops at the K = 1,024 "
                                "operating point")
    parser.add_argument("--bursts", type=int, default=800, help="bursts per build")
    parser.add_argument("--old-loops", default=OLD_LOOPS, help="revision that holds the earlier loops")
    args = parser.parse_args()
    acq_paired.OLD = acq_paired.load_old_model(args.old_loops)
    builds = common.builds(args)
    profile = common.link_profile(1024)
    print(f"sync-paired: {args.bursts} bursts per build, K = 1,024, earlier loops of {args.old_loops[:12]}, "
          f"jobs {args.jobs}", flush=True)
    started = time.time()
    failures = []
    for build in builds:
        ebn0 = OPERATING_POINT[build]
        base = dict(profile=profile, fade_en=build == "default", ebn0=ebn0,
                    table=common.maxstar_table() if build == "default" else None)
        chunks = -(-args.bursts // args.chunk)
        tasks = [dict(base, count=args.chunk, seed=[args.seed, 1024, int(round(1000 * ebn0)), n])
                 for n in range(chunks)]
        total = {"new": {}, "old": {}}
        pool = multiprocessing.get_context("fork").Pool(args.jobs)
        with pool:
            for done, tally in enumerate(pool.imap_unordered(paired_task, tasks), 1):
                for name in total:
                    for key, value in tally[name].items():
                        total[name][key] = total[name].get(key, 0) + value
                if done % 10 == 0 or done == chunks:
                    print(f"  {build}: {done * args.chunk} bursts, slips new {total['new']['slips']}, "
                          f"old {total['old']['slips']}, missed new {total['new']['missed']}, "
                          f"old {total['old']['missed']}, {time.time() - started:.0f} s", flush=True)
        bursts = chunks * args.chunk
        for name, label in (("new", "present loops"), ("old", "earlier loops")):
            counts = total[name]
            share = counts["slips"] / counts["detected"] if counts["detected"] else float("nan")
            print(f"{build} build, Eb/N0 {ebn0:.2f} dB, {label}: slips {counts['slips']} of {counts['detected']} "
                  f"detected ({share:.2e}), decoding failures {counts['failures']}, missed {counts['missed']} of "
                  f"{bursts}, jobs off the first data symbol {counts['false_jobs']}", flush=True)
        new, old = total["new"], total["old"]
        share = new["slips"] / new["detected"] if new["detected"] else float("nan")
        verdict = "PASS" if share <= SLIP_LIMIT else "MISS"
        print(f"{verdict} {build} build: slips {share:.2e} of detected bursts, target at most {SLIP_LIMIT:.0e}",
              flush=True)
        if verdict != "PASS":
            failures.append(f"{build} slips")
        verdict = "PASS" if new["missed"] <= old["missed"] else "MISS"
        print(f"{verdict} {build} build: missed bursts {new['missed']} against {old['missed']} with the earlier "
              f"loops, target no rise", flush=True)
        if verdict != "PASS":
            failures.append(f"{build} missed bursts")
    print(f"sync-paired: wall time {time.time() - started:.0f} s, "
          f"{'all targets met' if not failures else 'missed: ' + ', '.join(failures)}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
