"""fol_cordic unit test: every angle against the model's cordic_angle."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from common import runner
from model import frontend as fe

IN_W = 16
ITERS = 14
LIMIT = 1 << (IN_W - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


async def angle_of(dut, x, y):
    dut.i_x.value = x
    dut.i_y.value = y
    dut.i_start.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_start.value = 0
    await ClockCycles(dut.i_clk, ITERS + 1)
    assert int(dut.o_done.value), f"({x}, {y}): no done after {ITERS + 1} cycles"
    return signed(int(dut.o_angle.value), IN_W)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def cordic_axes_and_random(dut):
    """Points on both axes, the origin, the range ends and random vectors."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    rng = random.Random(21)
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    dut.i_x.value = 0
    dut.i_y.value = 0
    await ClockCycles(dut.i_clk, 3)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)

    # Build the axis, corner and random cases
    ends = [-LIMIT, -LIMIT + 1, -1, 0, 1, LIMIT - 1]
    cases = [(x, y) for x in ends for y in ends]
    cases += [(0, rng.randrange(-LIMIT, LIMIT)) for _ in range(40)]
    cases += [(rng.randrange(-LIMIT, LIMIT), 0) for _ in range(20)]
    for _ in range(300):
        scale = 1 << rng.randrange(2, IN_W)
        cases.append((rng.randrange(-scale, scale) // 2, rng.randrange(-scale, scale) // 2))

    # Compare every angle with the model
    for count, (x, y) in enumerate(cases, start=1):
        got = await angle_of(dut, x, y)
        want = fe.cordic_angle(x, y)
        assert got == want, f"({x}, {y}): angle {got}, model {want}"
        if count % 100 == 0:
            dut._log.info("cordic: %d of %d angles match the model", count, len(cases))
    dut._log.info("cordic_axes_and_random: %d angles match the model", len(cases))


def test_cordic():
    runner.run(
        toplevel="fol_cordic",
        sources=[runner.ROOT / "rtl" / "fol_cordic.sv"],
        test_module="test_cordic",
        test_dir=Path(__file__).parent,
        build_name="acq/cordic",
        parameters={"IN_W": IN_W, "ITERS": ITERS, "ANGLE_W": IN_W},
    )
