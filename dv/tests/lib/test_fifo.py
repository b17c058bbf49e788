"""FIFO test."""

import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import runner

DEPTH = 4
WIDTH = 8


@cocotb.test()
async def fifo_random(dut):
    """Push and pop at random and compare the output order."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    rng = random.Random(7)
    dut.i_rst_n.value = 0
    dut.i_push_valid.value = 0
    dut.i_pop_ready.value = 0
    dut.i_push_data.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    expected = deque()
    popped = 0
    for cycle in range(2000):
        push = rng.random() < 0.6
        pop = rng.random() < 0.5
        data = rng.randrange(1 << WIDTH)
        dut.i_push_valid.value = int(push)
        dut.i_push_data.value = data
        dut.i_pop_ready.value = int(pop)
        await ReadOnly()
        push_ok = push and int(dut.o_push_ready.value)
        pop_ok = pop and int(dut.o_pop_valid.value)
        assert int(dut.o_count.value) == len(expected), f"cycle {cycle}: count"
        if pop_ok:
            got = int(dut.o_pop_data.value)
            want = expected.popleft()
            assert got == want, f"cycle {cycle}: popped {got:#x}, expected {want:#x}"
            popped += 1
        if push_ok:
            expected.append(data)
        await RisingEdge(dut.i_clk)
    assert popped > 500, "too few pops to mean anything"
    dut._log.info("fifo_random: %d words checked", popped)


def test_fifo():
    runner.run(
        toplevel="fol_fifo",
        sources=[runner.ROOT / "rtl" / "fol_fifo.sv"],
        test_module="test_fifo",
        test_dir=Path(__file__).parent,
        build_name="lib_fifo",
        parameters={"DEPTH": DEPTH, "WIDTH": WIDTH},
    )
