"""Burst formats at the limits of the pilot layout."""

import cocotb

from common import runner
from test_siso import HERE, SOURCES, budget_case, start_clock


@cocotb.test()
async def longest_data_segment(dut):
    """D = 255 with P = 16: the longest data segment and the longest pilot group in one burst."""
    start_clock(dut)
    await budget_case(dut, seed=52, k=256, d=255, p=16, pilot_pat=0x5A3C)


def test_siso_formats():
    runner.run(
        toplevel="fol_siso_tb",
        sources=SOURCES,
        test_module="test_siso_formats",
        test_dir=HERE,
        build_name="siso/default",
        extra_env={"SISO_BUDGET": "0"},
    )
