"""Top-level tests of a block reset that falls in the middle of a transfer."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from top_env import RESET_CYCLES, AxiPortMonitor, Env, top_entries

FRAME = 200


@cocotb.test()
async def reset_in_apb_access(dut):
    """i_rst_n falls in the access phase of an APB read, so PREADY must stay low in that cycle."""
    env = Env(dut, 92, frame_cycles=FRAME)
    env.monitor = AxiPortMonitor(env)
    await env.reset()
    await env.wait_ready()
    from regmap import Registers

    regs = Registers(env.apb, dut)
    address = regs.addr("ID")
    await env.apb.wait()

    # Drive the setup phase of a read
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0

    # Enter the access phase in the cycle that reset falls
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    dut.rst_n.value = 0
    await ReadOnly()
    dut._log.info("first reset cycle: PREADY %s, TREADY %s", dut.apb_pready.value, dut.s_axis_tready.value)
    if dut.apb_pready.value != 0:
        env.error("PREADY is high in the access phase that reset interrupts")

    # Hold reset with the bus at rest
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await env.wait_ready()

    # Read the register again after reset
    value = await regs.read("ID")
    dut._log.info("ID after reset: %#x", value)
    if value != regs.const("ID_VALUE"):
        env.error(f"ID reads {value:#x} after reset, expected {regs.const('ID_VALUE'):#x}")
    env.check(final=True)


# pytest entry points
test_reset_edges, test_reset_edges_lean = top_entries("test_reset_edges", ["reset_in_apb_access"])
