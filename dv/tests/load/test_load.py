"""Reduced load test: every channel sends 64-bit bursts back to back."""

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "load"))

import check  # noqa: E402
import run  # noqa: E402


def test_load_ci():
    failures, report = run.run("ci", workers=min(4, os.cpu_count() or 2))
    for line in report:
        print(f"load: {line}", flush=True)
    for line in failures[:20]:
        print(f"load: FAIL {line}", flush=True)
    check.raise_failures(failures)
