"""Reduced load test: every channel sends 64-bit bursts back to back."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "load"))

import check  # noqa: E402
import run  # noqa: E402


@pytest.mark.xfail(strict=True, raises=check.MissedBursts,
                   reason="acquisition misses a burst that follows the previous one with the minimum guard of "
                   "8 symbols, so the second burst of every channel is lost; any other failure fails the test")
def test_load_ci():
    failures, report = run.run("ci", workers=min(4, os.cpu_count() or 2))
    for line in report:
        print(f"load: {line}", flush=True)
    for line in failures[:20]:
        print(f"load: FAIL {line}", flush=True)
    check.raise_failures(failures)
