"""Missed bursts and slips of the present acquisition against the earlier rules, on the same bursts."""

import importlib.util
import multiprocessing
import subprocess
import sys
import tempfile
import time
from dataclasses import replace
from pathlib import Path

import numpy as np

import common
from common import burst, channel, frontend

# Last revision with the non-coherent statistic and the differential lead check
OLD_RULES = "8723ab880cb197e20125eaaffc11ad45976200ce"

# Operating points: ideal synchronization at BER 1e-4 plus 0.5 dB, K = 1,024
OPERATING_POINT = {"default": 4.48, "lean": 4.54}

OLD = None


def load_old_model(revision):
    """The model package of an earlier revision, imported as old_model."""
    root = Path(__file__).resolve().parents[2]
    folder = Path(tempfile.mkdtemp(prefix="old_model_"))
    archive = subprocess.run(["git", "-C", str(root), "archive", revision, "dv/model"], check=True,
                             capture_output=True).stdout
    subprocess.run(["tar", "-x", "-C", str(folder)], input=archive, check=True)
    package = folder / "dv" / "model"
    spec = importlib.util.spec_from_file_location("old_model", package / "__init__.py",
                                                  submodule_search_locations=[str(package)])
    module = importlib.util.module_from_spec(spec)
    sys.modules["old_model"] = module
    spec.loader.exec_module(module)
    return importlib.import_module("old_model.frontend"), importlib.import_module("old_model.burst")


def old_config(profile, fade_en):
    """The earlier rules' settings: their reset acquisition settings and verification threshold.

    The reference is that of the present default preamble, which both
    receivers see on the same bursts.
    """
    old_frontend, old_burst = OLD
    fields = {name: getattr(profile, name) for name in old_burst.Profile.__dataclass_fields__}
    old_profile = old_burst.Profile(**dict(fields, verify_thr=0x8000))
    return old_frontend.Config(prof=[[old_profile, old_profile] for _ in range(8)], fade_en=fade_en,
                               preamble=burst.DEFAULT_PREAMBLE,
                               acq_ref=old_frontend.default_acq_ref(burst.DEFAULT_PREAMBLE))


def paired_task(task):
    """Both receivers on the same bursts and noise; counts per receiver."""
    rng = np.random.default_rng(task["seed"])
    profile = task["profile"]
    esn0_db = common.esn0_of(task["ebn0"], profile)
    new_cfg = common.link_config(profile, task["fade_en"], {})
    old_frontend, _ = OLD
    rate_max = 2.0 * min(new_cfg.doppler_rate_max, 2047) / 2 ** 32
    tally = {"new": dict(missed=0, false_jobs=0), "old": dict(missed=0, false_jobs=0)}
    infos, spilled, ideal_rows = [], [], []
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        impairments = channel.random_impairments(rng, max_freq=common.ACQ_FREQ_RANGE, max_rate=rate_max,
                                                 delay_range=common.LEAD_IN, esn0_db=esn0_db)
        total = int(impairments.delay) + 2 * len(bst.alpha) + 32
        samples, _ = channel.receive(bst, total, impairments, rng)
        i_val, q_val = burst.quantize_iq(samples, common.LEVEL)
        items = list(zip(i_val.tolist(), q_val.tolist()))
        for name, model, cfg in (("new", frontend, new_cfg), ("old", old_frontend, old_config(profile, task["fade_en"]))):
            run = model.run_channel(0, items, cfg)
            good = [b for b in run.bursts if common.aligned(b, bst)]
            tally[name]["false_jobs"] += len(run.bursts) - len(good)
            if not good:
                tally[name]["missed"] += 1
            elif name == "new":
                infos.append(bst.info)
                spilled.append(good[0])
                ideal_rows.append(common.ideal_received(bst, samples, impairments))

    # Decode the new receiver's jobs and their ideally synchronized twins to count slips
    ideal = []
    if ideal_rows:
        ideal_cfg = common.link_config(replace(profile, verify_thr=0), False, {})
        batch = common.mf_batch.ideal_fixed_batch(ideal_cfg, profile, np.array([r[0] for r in ideal_rows]),
                                                  np.array([r[1] for r in ideal_rows]))
        rows = iter(batch.spilled())
        ideal = [next(rows) if valid else None for valid in batch.valid]
    decoded = common.decode_variants(task, task["count"], tally["new"]["missed"], infos, spilled, ideal=ideal)
    counts = next(iter(decoded.values()))
    tally["new"].update(detected=counts.detected, slips=counts.slips, burst_errors=counts.burst_errors - counts.missed)
    return tally


def main():
    global OLD
    parser = common.link_parser("Paired missed-burst shares of the earlier and present acquisition "
                                "at the K = 1,024 operating point")
    parser.add_argument("--bursts", type=int, default=2000, help="bursts per build")
    parser.add_argument("--old-rules", default=OLD_RULES, help="revision that holds the earlier rules")
    args = parser.parse_args()
    OLD = load_old_model(args.old_rules)
    builds = common.builds(args)
    profile = common.link_profile(1024)
    table = common.maxstar_table()
    print(f"acq-paired: {args.bursts} bursts per build, K = 1,024, earlier rules of {args.old_rules[:12]}, "
          f"jobs {args.jobs}", flush=True)
    started = time.time()
    failures = []
    for build in builds:
        ebn0 = OPERATING_POINT[build]
        base = dict(profile=profile, fade_en=build == "default", ebn0=ebn0,
                    tables={build: table if build == "default" else None})
        chunks = -(-args.bursts // args.chunk)
        tasks = [dict(base, count=args.chunk, seed=[args.seed, 1024, int(round(1000 * ebn0)), n])
                 for n in range(chunks)]
        total = {"new": {}, "old": {}}
        with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
            for done, tally in enumerate(pool.imap_unordered(paired_task, tasks), 1):
                for name in total:
                    for key, value in tally[name].items():
                        total[name][key] = total[name].get(key, 0) + value
                if done % 25 == 0 or done == chunks:
                    print(f"  {build}: {done * args.chunk} bursts, missed new {total['new']['missed']}, "
                          f"old {total['old']['missed']}, {time.time() - started:.0f} s", flush=True)
        bursts = chunks * args.chunk
        new, old = total["new"], total["old"]
        share = new["missed"] / bursts
        slip = new["slips"] / new["detected"] if new["detected"] else float("nan")
        print(f"{build} build, Eb/N0 {ebn0:.2f} dB: missed new {new['missed']} of {bursts} ({100 * share:.2f}%), "
              f"earlier rules {old['missed']} ({100 * old['missed'] / bursts:.2f}%); jobs off the first data symbol "
              f"new {new['false_jobs']}, earlier {old['false_jobs']}", flush=True)
        print(f"{build} build: slips {new['slips']} of {new['detected']} detected bursts ({slip:.2e}), "
              f"decoding failures {new['burst_errors']}", flush=True)
        verdict = "PASS" if share <= 0.01 else "MISS"
        print(f"{verdict} {build} build: missed bursts {100 * share:.2f}%, target at most 1%", flush=True)
        if verdict != "PASS":
            failures.append(build)
    print(f"acq-paired: wall time {time.time() - started:.0f} s, "
          f"{'all targets met' if not failures else 'missed in ' + ', '.join(failures)}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
