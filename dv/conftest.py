"""Pytest setup of the testbenches."""

import os
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

BUILD = Path(os.environ.get("FOL_BUILD_DIR", Path(__file__).resolve().parents[1] / "build")).resolve()

# Share the compiled Verilator runtime between the testbench builds through
# ccache when the machine has it, because every build compiles the same
# runtime sources
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros")

# The longest tests of make test, longest first. They start ahead of the rest
# so that a run does not end on one of them. The list sets the order only, and
# a test missing from it still runs.
LONGEST = [
    "top/test_top.py::test_top_lean[one_channel]",
    "top/test_rings.py::test_rings_lean[reset_job_pending]",
    "load/test_load.py::test_load_ci_macros[ci]",
    "top/test_top.py::test_top[one_channel]",
    "top/test_top.py::test_top[ring_wrap]",
    "top/test_rings.py::test_rings[ring_full]",
    "load/test_load.py::test_load_ci_macros[ci_lean]",
    "top/test_rings.py::test_rings[reset_job_pending]",
    "top/test_rings.py::test_rings_lean[ring_full]",
    "top/test_top.py::test_top_macros[long_burst-full]",
    "top/test_top.py::test_top_macros[long_burst-lean]",
    "load/test_load.py::test_load_ci",
    "top/test_reprofile.py::test_reprofile[reprofile_at_burst_end]",
    "top/test_frontend.py::test_frontend[false_alarm]",
    "top/test_acquisition.py::test_acquisition[false_candidate]",
    "acq/test_acq.py::test_acq",
    "top/test_axi_errors.py::test_axi_errors_lean[axi_error_responses]",
    "top/test_resets.py::test_resets[quiesce_then_block_reset]",
    "top/test_acquisition.py::test_acquisition_lean[weak_burst]",
    "top/test_axi_errors.py::test_axi_errors[axi_error_responses]",
    "spill/test_spill.py::test_spill",
    "siso/test_siso.py::test_siso",
]

TESTS = Path(__file__).resolve().parent / "tests"


def rank(item):
    """Start position of a test: its place in LONGEST, else the top level, the units and the model in turn."""
    path = Path(item.path).resolve()
    name = f"{path.relative_to(TESTS).as_posix()}::{item.name}" if path.is_relative_to(TESTS) else item.name
    for index, entry in enumerate(LONGEST):
        if name == entry or name.startswith(entry + "["):
            return (0, index)
    if name.startswith("top/"):
        return (1, 0)
    if name.startswith("model/"):
        return (3, 0)
    return (2, 0)


def pytest_collection_modifyitems(items):
    # Sort longest first, keeping the collection order within a rank
    items.sort(key=rank)
