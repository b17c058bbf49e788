"""Control outputs of a gate-level unit after reset from X."""

import json
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

RESET_CYCLES = 16
CHECK_CYCLES = 8


def unknown_bits(handle):
    return sum(1 for bit in str(handle.value) if bit not in "01")


@cocotb.test()
async def reset_from_x(dut):
    """Hold every data input at zero, reset, then check the 1-bit outputs."""
    with open(os.environ["FOL_GATE_PORTS"]) as fh:
        ports = json.load(fh)

    # Drive the inputs, leaving every flop and macro at X
    for name in ports["input"]:
        if name not in ("i_clk", "i_rst_n"):
            getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    # Reset
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    dut._log.info("reset released after %d cycles", RESET_CYCLES)

    # Check the control outputs on every cycle after reset
    control = [name for name, width in ports["output"].items() if width == 1]
    unknown = {}
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.i_clk)
        for name in control:
            if unknown_bits(getattr(dut, name)):
                unknown.setdefault(name, cycle)
    data = {name: unknown_bits(getattr(dut, name))
            for name, width in ports["output"].items() if width > 1}
    dut._log.info("%d control outputs checked over %d cycles", len(control), CHECK_CYCLES)
    dut._log.info("multi-bit outputs with unknown bits (not judged): %s",
                  {name: count for name, count in data.items() if count} or "none")
    for name, cycle in unknown.items():
        dut._log.error("control output %s unknown in cycle %d after reset", name, cycle)
    assert not unknown, f"{len(unknown)} control outputs unknown after reset"
