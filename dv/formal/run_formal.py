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


def prove(sby, task, build):
    """Run one task and return its summary line and verdict."""
    name = sby.stem + (f"_{task}" if task else "")
    workdir = build / name
    cmd = ["sby", "-f", "-d", str(workdir), sby.name] + ([task] if task else [])
    print(f"formal: running {sby.relative_to(ROOT)} {task or ''}".rstrip(), flush=True)
    start = time.time()
    try:
        result = subprocess.run(cmd, cwd=sby.parent, capture_output=True, text=True, timeout=900)
        log = result.stdout
    except subprocess.TimeoutExpired:
        log = "DONE (TIMEOUT"
    except FileNotFoundError:
        log = "DONE (NOSBY"
    seconds = time.time() - start
    done = re.search(r"DONE \((\w+)", log)
    verdict = done.group(1) if done else "ERROR"
    mode = option(sby, task, "options", "mode")
    depth = option(sby, task, "options", "depth")
    engine = option(sby, task, "engines", None)
    if verdict == "PASS" and "step" in tags_of(sby, task):
        reach = "one goal of an induction step"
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
    line = f"formal: {name:22s} {verdict:7s} {engine}, {reach}, {seconds:.0f} s"
    return line, verdict == "PASS"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--full", action="store_true",
                        help="run only the full-size proofs (*_full.sby), which CI leaves out")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    files = [sby for sby in sorted(FORMAL.glob("*/*.sby")) if sby.stem.endswith("_full") == args.full]
    jobs = [(sby, task) for sby in files for task in tasks_of(sby)]

    # Start the bounded runs first because they take longest
    jobs.sort(key=lambda job: option(job[0], job[1], "options", "mode") != "bmc")
    if not jobs:
        print("formal: no proof found")
        return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: prove(job[0], job[1], build), jobs))

    for line, _ in results:
        print(line)
    failed = sum(1 for _, ok in results if not ok)
    print(f"formal: {len(results) - failed} of {len(results)} tasks passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
