"""fol_div unit test."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from common import runner

NUM_W = 26
DEN_W = 22
QUO_W = 16


async def divide(dut, num, den):
    dut.i_num.value = num
    dut.i_den.value = den
    dut.i_start.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_start.value = 0
    await ClockCycles(dut.i_clk, QUO_W // 2 + 1)
    assert not int(dut.o_busy.value), "divider still busy after QUO_W/2 cycles"
    return int(dut.o_quo.value), int(dut.o_rem.value)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def div_random(dut):
    """Random operands, overflow to all ones and division by 0."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    rng = random.Random(12)
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    dut.i_num.value = 0
    dut.i_den.value = 0
    await ClockCycles(dut.i_clk, 3)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)
    cases = [(0, 1), (1, 1), ((1 << NUM_W) - 1, 1), ((1 << NUM_W) - 1, (1 << DEN_W) - 1),
             (12345, 0), (65535 * 77, 77), (65536 * 77, 77)]
    for _ in range(400):
        den = rng.randrange(1, 1 << rng.randrange(1, DEN_W + 1))
        num = rng.randrange(0, 1 << NUM_W)
        cases.append((num, den))
    overflows = 0
    for num, den in cases:
        quo, rem = await divide(dut, num, den)
        if den == 0 or num // den >= 1 << QUO_W:
            overflows += 1
            assert quo == (1 << QUO_W) - 1, f"{num}/{den}: quotient {quo}, expected saturation"
        else:
            assert (quo, rem) == (num // den, num % den), f"{num}/{den}: got {quo} r {rem}"
    dut._log.info("div_random: %d divisions, %d saturated", len(cases), overflows)
    assert overflows > 10 and overflows < len(cases) - 100, "operand mix too one-sided"


def test_div():
    runner.run(
        toplevel="fol_div",
        sources=[runner.ROOT / "rtl" / "fol_div.sv"],
        test_module="test_div",
        test_dir=Path(__file__).parent,
        build_name="mf/div",
        parameters={"NUM_W": NUM_W, "DEN_W": DEN_W, "QUO_W": QUO_W},
    )
