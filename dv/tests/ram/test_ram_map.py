"""Mapped RAM wrapper tests."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from common import runner

sys.path.insert(0, str(runner.ROOT / "syn"))
import ram_report  # noqa: E402

# Wrapper sizes of the design, plus a power-of-two packing
CASES = {
    "ext": ("fol_ram_1r1w", 2088, 6),
    "alpha": ("fol_ram_1r1w", 64, 80),
    "fold8": ("fol_ram_1r1w", 1024, 8),
    "queue": ("fol_ram_sp", 64, 40),
    "bank": ("fol_ram_sp", 294, 48),
    "ring": ("fol_ram_sp", 128, 80),
    "stage": ("fol_ram_sp", 256, 96),
    "ctx": ("fol_ram_sp", 128, 512),
}

CYCLES = 6000


def expected_mapping(kind, depth, width):
    if kind == "fol_ram_sp":
        _, name, rows, cols, fold, tail = ram_report.sp_tiling(depth, width)
    else:
        _, name, rows, cols, fold, tail = ram_report.rf_tiling(depth, width)
    return name, rows, cols, fold, tail


def check_tiles(dut, name, rows, cols):
    """Look up the macro generate block in every tile the report expects."""
    found = 0
    for r in range(rows):
        for c in range(cols):
            tile = dut.g_macro.g_tile_row[r].g_tile_col[c]
            getattr(tile, f"g_{name}")
            found += 1
    assert found == rows * cols


@cocotb.test()
async def ram_random(dut):
    """Random reads and writes, read data checked on every cycle."""
    kind, depth, width = CASES[os.environ["FOL_RAM_CASE"]]
    name, rows, cols, fold, tail = expected_mapping(kind, depth, width)
    dut._log.info("%s %d x %d: %d x %s, %d words a row, %d bits in flops", kind, depth, width,
                  rows * cols, name, fold, tail)
    check_tiles(dut, name, rows, cols)
    if tail:
        getattr(dut.g_macro, "g_tail")

    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    rng = random.Random(depth * 1000 + width)
    mask = (1 << width) - 1
    single = kind == "fol_ram_sp"

    # Fill every word once
    memory = {}
    await FallingEdge(dut.i_clk)
    for addr in range(depth):
        data = rng.getrandbits(width)
        if single:
            dut.i_en.value = 1
            dut.i_we.value = 1
            dut.i_addr.value = addr
            dut.i_wdata.value = data
        else:
            dut.i_rd_en.value = 0
            dut.i_rd_addr.value = 0
            dut.i_wr_en.value = 1
            dut.i_wr_addr.value = addr
            dut.i_wr_data.value = data
        memory[addr] = data
        await FallingEdge(dut.i_clk)
    dut._log.info("ram_random: %d words written", depth)

    # Mix reads and writes. Read data is valid only in the cycle after a read.
    held = None
    reads = 0
    idle = 0
    idle_held = 0
    for cycle in range(CYCLES):
        read = rng.random() < 0.6
        write = rng.random() < 0.5
        rd_addr = rng.randrange(depth)
        wr_addr = rng.randrange(depth)
        data = rng.getrandbits(width) & mask
        if single:
            write = write and not read
            dut.i_en.value = int(read or write)
            dut.i_we.value = int(write)
            dut.i_addr.value = wr_addr if write else rd_addr
            dut.i_wdata.value = data
        else:
            # Same-cycle read of the written word is not defined by the macro
            if read and write and rd_addr == wr_addr:
                write = False
            dut.i_rd_en.value = int(read)
            dut.i_rd_addr.value = rd_addr
            dut.i_wr_en.value = int(write)
            dut.i_wr_addr.value = wr_addr
            dut.i_wr_data.value = data
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        got = int((dut.o_rdata if single else dut.o_rd_data).value)
        if read:
            held = memory[rd_addr]
            reads += 1
            assert got == held, f"cycle {cycle}: read {got:#x}, expected {held:#x}"
        elif held is not None:
            idle += 1
            idle_held += got == held
        if write:
            memory[wr_addr] = data
    assert reads > CYCLES // 3, "too few reads to mean anything"
    dut._log.info("ram_random: %d reads checked over %d cycles", reads, CYCLES)

    # Check that the output did not hold the last read word between reads
    dut._log.info("ram_random: output equal to the last read word in %d of %d other cycles", idle_held, idle)
    assert idle > CYCLES // 10, "too few cycles without a read to mean anything"
    assert idle_held * 8 < idle, f"output held the last read word in {idle_held} of {idle} cycles"


@pytest.mark.parametrize("case", sorted(CASES))
def test_ram_map(case):
    kind, depth, width = CASES[case]
    here = Path(__file__).parent
    runner.run(
        toplevel=kind,
        sources=[runner.ROOT / "rtl" / f"{kind}.sv", here / "fol_tb_macros.sv"],
        test_module="test_ram_map",
        test_dir=here,
        build_name=f"ram_map_{case}",
        parameters={"DEPTH": depth, "WIDTH": width},
        extra_env={"FOL_RAM_CASE": case},
        extra_args=["-DFOL_ASAP7_MACROS", "-Wno-MULTITOP"],
    )
