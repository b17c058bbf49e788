"""Reduced load test: every channel sends 64-bit bursts back to back."""

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "load"))

import check  # noqa: E402
import pytest  # noqa: E402
import run  # noqa: E402


def test_load_ci():
    failures, report = run.run("ci", workers=min(4, os.cpu_count() or 2))
    for line in report:
        print(f"load: {line}", flush=True)
    for line in failures[:20]:
        print(f"load: FAIL {line}", flush=True)
    check.raise_failures(failures)


@pytest.mark.parametrize("case", ["ci", "ci_lean"])
def test_load_ci_macros(case):
    """The reduced load case with the RAM wrappers mapped to the macro models."""
    failures, report = run.run(case, workers=min(4, os.cpu_count() or 2), macros=True)
    for line in report:
        print(f"load: {line}", flush=True)
    for line in failures[:20]:
        print(f"load: FAIL {line}", flush=True)
    check.raise_failures(failures)
