import os
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

BUILD = Path(os.environ.get("FOL_BUILD_DIR", Path(__file__).resolve().parents[1] / "build")).resolve()

# Share the compiled Verilator runtime between the builds of a run through
# ccache when the machine has it. Every testbench build compiles the same
# runtime sources, about 30 s of a unit build's 40 s.
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros")

# The longest tests, longest first. They start ahead of the rest so that a
# run on a few workers does not end on one of them. The list sets the order
# only; a test missing from it still runs.
LONGEST = [
    "load/test_load.py::test_load_ci",
    "top/test_top.py::test_top[ring_wrap]",
    "top/test_rings.py::test_rings[reset_job_pending]",
    "top/test_rings.py::test_rings_lean[reset_job_pending]",
    "top/test_top.py::test_top[one_channel]",
    "top/test_top.py::test_top_lean[one_channel]",
    "top/test_rings.py::test_rings[ring_full]",
    "top/test_rings.py::test_rings_lean[ring_full]",
    "load/test_load.py::test_load_ci_macros",
    "siso/test_siso.py::test_siso",
    "top/test_resets.py::test_resets_macros",
    "spill/test_spill.py::test_spill",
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
