#!/usr/bin/env python3
"""Run every SymbiYosys task under dv/formal and print one line per task."""

import argparse
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"


# The longest tasks of make formal, longest first. The list sets the start
# order only, and a task missing from it still runs.
LONGEST = [
    "siso_ext_bmc",
    "jobs_once_jobq_bmc",
    "siso_ext_prove",
    "metric_range_inner_warm_pair1",
]


def task_lines(sby):
    """Lines of the tasks section: a task name and its tags."""
    text = sby.read_text()
    match = re.search(r"^\[tasks\]\n(.*?)(?:\n\[|\Z)", text, re.S | re.M)
    if not match:
        return []
    return [line.split() for line in match.group(1).splitlines() if line.strip()]


def tasks_of(sby):
    """Task names of an sby file, or [None] when it has none."""
    return [words[0] for words in task_lines(sby)] or [None]


def tags_of(sby, task):
    """The task's name and its tags."""
    for words in task_lines(sby):
        if words[0] == task:
            return set(words)
    return {task}


def option(sby, task, section, key):
    """Value of a key in a section, honouring task and tag prefixes."""
    text = sby.read_text()
    match = re.search(rf"^\[{section}\]\n(.*?)(?:\n\[|\Z)", text, re.S | re.M)
    tags = tags_of(sby, task)
    found = None
    for line in match.group(1).splitlines():
        line = line.strip()
        prefix, _, rest = line.partition(":")
        if rest and " " not in prefix.strip():
            if prefix.strip() not in tags:
                continue
            line = rest.strip()
        if key is None:
            found = found or line
        elif line.split()[:1] == [key]:
            found = line.split(None, 1)[1]
    return found


def prove(sby, task, build, timeout):
    """Run one task and return its summary line and verdict."""
    name = sby.stem + (f"_{task}" if task else "")
    workdir = build / name
    cmd = ["sby", "-f", "-d", str(workdir), sby.name] + ([task] if task else [])
    print(f"formal: running {sby.relative_to(ROOT)} {task or ''}".rstrip(), flush=True)
    start = time.time()
    try:
        proc = subprocess.Popen(cmd, cwd=sby.parent, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
    except FileNotFoundError:
        proc = None
        log = "DONE (NOSBY"
    if proc:
        try:
            log = proc.communicate(timeout=timeout)[0]
        except subprocess.TimeoutExpired:
            # Stop sby with SIGTERM, because it then stops its engines, which
            # run in process groups of their own and would outlive a SIGKILL
            proc.terminate()
            try:
                proc.communicate(timeout=60)
            except subprocess.TimeoutExpired:
                proc.kill()
                proc.communicate()
            log = "DONE (TIMEOUT"
    seconds = time.time() - start
    done = re.search(r"DONE \((\w+)", log)
    verdict = done.group(1) if done else "ERROR"
    mode = option(sby, task, "options", "mode")
    depth = option(sby, task, "options", "depth")
    engine = option(sby, task, "engines", None)
    tags = tags_of(sby, task)
    if verdict == "PASS" and "step" in tags:
        reach = "one goal of an induction step"
    elif verdict == "PASS" and "base" in tags:
        reach = f"base case of an induction, no failure to depth {depth}"
    elif verdict == "PASS" and mode == "prove":
        reach = f"proved (unbounded, k-induction depth {depth})"
    elif verdict == "PASS" and mode == "bmc":
        reach = f"bounded, no failure to depth {depth}"
    elif verdict == "PASS" and mode == "cover":
        reach = f"every cover reached within depth {depth}"
    elif verdict == "PASS":
        reach = f"{mode}, depth {depth}"
    else:
        reach = f"not proved, see {workdir}"
    line = f"formal: {name:34s} {verdict:7s} {engine}, {reach}, {seconds:.0f} s"
    print(line, flush=True)
    return line, verdict == "PASS", seconds


def kind(sby, task):
    """What a passing task shows, for the summary."""
    tags = tags_of(sby, task)
    if tags & {"base", "step"}:
        return "split"
    return {"prove": "proved", "bmc": "bounded", "cover": "cover"}.get(
        option(sby, task, "options", "mode"), "other")


def induction(sby, task):
    """Name of the split induction that a base or step task belongs to."""
    tags = tags_of(sby, task) - {task, "base", "step", "long"}
    return " ".join([sby.stem] + sorted(tags))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900,
                        help="seconds a task may take before it counts as failed")
    parser.add_argument("--full", action="store_true",
                        help="run only the tasks tagged long, which CI leaves out")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Select the tasks of this target
    jobs = [(sby, task) for sby in sorted(FORMAL.glob("*/*.sby")) for task in tasks_of(sby)
            if ("long" in tags_of(sby, task)) == args.full]
    if not jobs:
        print("formal: no proof found")
        return 1

    # Start the longest tasks first, then the bounded runs, and the short
    # induction steps last, so that no long task starts when the rest are done
    def order(job):
        name = job[0].stem + (f"_{job[1]}" if job[1] else "")
        longest = LONGEST.index(name) if name in LONGEST else len(LONGEST)
        return (longest, kind(*job) == "split" and "step" in tags_of(*job),
                option(job[0], job[1], "options", "mode") != "bmc")

    jobs.sort(key=order)
    start = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: prove(job[0], job[1], build, args.timeout), jobs))
    wall = time.time() - start

    # Repeat the task lines in order, then sum up by what each task shows
    print("formal: summary")
    for line, _, _ in results:
        print(line)
    counts = {}
    for (sby, task), (_, ok, _) in zip(jobs, results):
        if ok:
            counts[kind(sby, task)] = counts.get(kind(sby, task), 0) + 1
    splits = {}
    for (sby, task), (_, ok, _) in zip(jobs, results):
        if kind(sby, task) == "split":
            goals = splits.setdefault(induction(sby, task), [0, 0, 0])
            goals[0 if "base" in tags_of(sby, task) else 1] += 1
            goals[2] += 0 if ok else 1
    for name, (bases, steps, failed) in sorted(splits.items()):
        verdict = "proved" if bases and steps and not failed else "NOT proved"
        print(f"formal: {name}: {verdict}, {bases} base and {steps} step tasks, "
              f"{failed} failed")
    failed = sum(1 for _, ok, _ in results if not ok)
    task_time = sum(seconds for _, _, seconds in results)
    print(f"formal: {counts.get('proved', 0)} proved by k-induction, "
          f"{counts.get('split', 0)} tasks of split inductions, "
          f"{counts.get('bounded', 0)} bounded only, {counts.get('cover', 0)} cover")
    print(f"formal: {len(results) - failed} of {len(results)} tasks passed in {wall:.0f} s "
          f"on {args.jobs} jobs, {task_time:.0f} s of task time")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
