"""Reduced load test: every channel sends 64-bit bursts back to back."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "load"))

import check  # noqa: E402
import run  # noqa: E402


@pytest.mark.xfail(strict=True, raises=check.MissedBursts,
                   reason="acquisition misses some bursts that follow the previous one with the minimum guard "
                   "of 8 symbols (2 of 256, model and design agree); any other failure fails the test")
def test_load_ci():
    failures, report = run.run("ci", workers=min(4, os.cpu_count() or 2))
    for line in report:
        print(f"load: {line}", flush=True)
    for line in failures[:20]:
        print(f"load: FAIL {line}", flush=True)
    check.raise_failures(failures)
