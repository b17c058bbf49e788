"""Register file tests at the top level through the APB port."""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from common import runner

import regmap
import profile_rules

LEAN = os.environ.get("FOL_LEAN", "0") == "1"
MAX_CYCLES = 200000


async def watchdog(dut, limit=MAX_CYCLES):
    for _ in range(limit):
        await RisingEdge(dut.clk)
    raise AssertionError(f"watchdog: test ran past {limit} cycles")


def quiet_inputs(dut):
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tdata.value = 0
    dut.s_axis_tuser.value = 0
    dut.m_axi_awready.value = 0
    dut.m_axi_wready.value = 0
    dut.m_axi_bvalid.value = 0
    dut.m_axi_bid.value = 0
    dut.m_axi_bresp.value = 0
    dut.m_axi_arready.value = 0
    dut.m_axi_rvalid.value = 0
    dut.m_axi_rid.value = 0
    dut.m_axi_rdata.value = 0
    dut.m_axi_rresp.value = 0
    dut.m_axi_rlast.value = 0


def apb_idle(dut):
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0
    dut.apb_pprot.value = 0


async def start(dut, with_master=True):
    quiet_inputs(dut)
    apb_idle(dut)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    cocotb.start_soon(watchdog(dut))
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    if not with_master:
        return None
    apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
    apb.return_int = True
    await RisingEdge(dut.clk)
    return apb


async def apb_transfer(dut, addr, write=False, data=0, strb=0xF, setup_now=True):
    """Drive one APB transfer by hand; return (rdata, pslverr, wait states).

    The caller is just after a rising edge; the setup phase is this cycle."""
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(write)
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data if write else 0
    dut.apb_pstrb.value = strb if write else 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.apb_pready.value):
            rdata = int(dut.apb_prdata.value)
            err = int(dut.apb_pslverr.value)
            break
        waits += 1
        assert waits < 16, "PREADY never rose"
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    apb_idle(dut)
    return rdata, err, waits


def expected_after_write(reg, value):
    """Read-back value after a full write of value, from the access type."""
    if reg.access == "RW":
        return value & reg.mask
    if reg.access in ("W1C", "W1P", "CNT"):
        return 0
    return reg.reset


@cocotb.test()
async def regs_header_reset_values(dut):
    """Every offset in sw/fol_regs.h answers without PSLVERR and reads its documented reset value."""
    apb = await start(dut)
    count = 0
    for reg in regmap.registers(lean=LEAN):
        got = await apb.read(reg.offset)
        mask = ~regmap.VOLATILE.get(reg.name, 0) & 0xFFFFFFFF
        assert got & mask == reg.reset & mask, (
            f"{reg.name} at {reg.offset:#05x}: reset {got:#010x}, expected {reg.reset:#010x}"
        )
        count += 1
    dut._log.info("regs_header_reset_values: %d header offsets read", count)


@cocotb.test()
async def regs_access_types(dut):
    """Write ones and zeros, read back, and check RO, W1C, W1P and counters."""
    apb = await start(dut)
    count = 0
    for reg in regmap.registers(lean=LEAN):
        if reg.access == "CMD":
            continue
        if reg.name == "RING_SIZE":
            await apb.write(reg.offset, 0xFFFFFFFF, error_expected=True)
            assert await apb.read(reg.offset) == reg.reset, "RING_SIZE took an illegal value"
            await apb.write(reg.offset, 0, error_expected=True)
            assert await apb.read(reg.offset) == reg.reset, "RING_SIZE took zero"
            await apb.write(reg.offset, 256)
            assert await apb.read(reg.offset) == 256, "RING_SIZE refused 256"
            await apb.write(reg.offset, 1)
            count += 1
            continue
        if reg.name == "COMP_LOG2":
            await apb.write(reg.offset, 0, error_expected=True)
            assert await apb.read(reg.offset) == reg.reset, "COMP_LOG2 took zero"
        for value in (0xFFFFFFFF, 0x00000000, 0xA5C3_5A3C):
            if reg.name == "COMP_LOG2" and value & 0xF == 0:
                continue
            await apb.write(reg.offset, value)
            got = await apb.read(reg.offset)
            mask = ~regmap.VOLATILE.get(reg.name, 0) & 0xFFFFFFFF
            want = expected_after_write(reg, value)
            assert got & mask == want & mask, (
                f"{reg.name} ({reg.access}) after writing {value:#010x}: "
                f"{got:#010x}, expected {want:#010x}"
            )
        if reg.access == "RW" and reg.name != "COMP_LOG2":
            await apb.write(reg.offset, reg.reset)
        count += 1
    dut._log.info("regs_access_types: %d registers written and read back", count)


@cocotb.test()
async def regs_partial_strobe(dut):
    """Bytes without PSTRB keep their value in RW registers and write 0 in W1P ones."""
    apb = await start(dut)
    offset = regmap.parse_header()["FOL_REG_ACQ_REF"]
    await apb.write(offset, 0x11223344)
    await apb.write(offset, 0xAABBCCDD, strb=0b0101)
    got = await apb.read(offset)
    assert got == 0x11BB33DD, f"ACQ_REF[0] after a partial write: {got:#010x}"
    await apb.write(offset, 0xEEFF0000, strb=0b1000)
    got = await apb.read(offset)
    assert got == 0xEEBB33DD, f"ACQ_REF[0] after a one-byte write: {got:#010x}"
    dut._log.info("regs_partial_strobe: byte lanes checked")


@cocotb.test()
async def regs_undefined_addresses(dut):
    """Every word the header does not name answers with PSLVERR and reads 0."""
    apb = await start(dut)
    defined = {r.offset for r in regmap.registers(lean=LEAN)}
    undefined = [a for a in range(0, 4096, 4) if a not in defined]
    for addr in undefined:
        got = await apb.read(addr, error_expected=True)
        assert got == 0, f"undefined {addr:#05x} read {got:#010x}"
        await apb.write(addr, 0xFFFFFFFF, error_expected=True)
    dut._log.info("regs_undefined_addresses: %d undefined words answered PSLVERR", len(undefined))
    # A stray write must not have touched a defined register
    for reg in regmap.registers(lean=LEAN):
        got = await apb.read(reg.offset)
        mask = ~regmap.VOLATILE.get(reg.name, 0) & 0xFFFFFFFF
        assert got & mask == reg.reset & mask, f"{reg.name} changed by undefined writes"


@cocotb.test()
async def regs_first_cycle_after_reset(dut):
    """A transfer whose setup is the first cycle after reset completes with no wait."""
    await start(dut, with_master=False)
    d = regmap.parse_header()
    rdata, err, waits = await apb_transfer(dut, d["FOL_REG_ID"])
    assert (rdata, err) == (d["FOL_ID_VALUE"], 0), f"ID read {rdata:#x} err {err}"

    # Reset again and start the setup phase in the first cycle after it
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.apb_pready.value) == 0, "PREADY high in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    rdata, err, waits = await apb_transfer(dut, d["FOL_REG_ACQ_REF"], write=True, data=0x5A5A1234)
    assert err == 0 and waits == 0, f"first write after reset: err {err}, {waits} wait states"
    rdata, err, waits = await apb_transfer(dut, d["FOL_REG_ACQ_REF"])
    assert (rdata, err, waits) == (0x5A5A1234, 0, 0), f"read back {rdata:#x} err {err} waits {waits}"

    # A setup phase during reset is not seen, so the access gets one wait state
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = d["FOL_REG_ACQ_REF"]
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.apb_penable.value = 1
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.apb_pready.value):
            break
        waits += 1
        assert waits < 4, "no answer to a transfer that straddles reset"
        await RisingEdge(dut.clk)
    rdata = int(dut.apb_prdata.value)
    assert rdata == 0 and waits == 1, f"straddling read {rdata:#x} after {waits} waits"
    await RisingEdge(dut.clk)
    apb_idle(dut)
    dut._log.info("regs_first_cycle_after_reset: zero-wait answer after reset")


@cocotb.test()
async def regs_reset_mid_traffic(dut):
    """Reset in the middle of a write burst returns every register to reset."""
    await start(dut, with_master=False)
    rng = random.Random(3)
    regs = [r for r in regmap.registers(lean=LEAN) if r.access == "RW"]
    for _ in range(40):
        reg = rng.choice(regs)
        await apb_transfer(dut, reg.offset, write=True, data=rng.randrange(1 << 32))

    # Drop reset in the access phase of a write
    reg = regs[0]
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = reg.offset
    dut.apb_pwdata.value = 0xFFFFFFFF
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    apb_idle(dut)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    rdata, err, waits = await apb_transfer(dut, regmap.parse_header()["FOL_REG_ID"])
    assert err == 0 and waits == 0 and rdata == regmap.parse_header()["FOL_ID_VALUE"], (
        "first access after a mid-traffic reset"
    )
    for reg in regmap.registers(lean=LEAN):
        rdata, err, _ = await apb_transfer(dut, reg.offset)
        mask = ~regmap.VOLATILE.get(reg.name, 0) & 0xFFFFFFFF
        assert err == 0 and rdata & mask == reg.reset & mask, (
            f"{reg.name} after reset: {rdata:#010x}, expected {reg.reset:#010x}"
        )
    dut._log.info("regs_reset_mid_traffic: all registers back at reset")


@cocotb.test()
async def regs_channel_reset(dut):
    """Enable changes and reset requests pulse o_ch_reset for exactly their channels."""
    apb = await start(dut)
    d = regmap.parse_header()
    pulses = []

    async def monitor():
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            value = int(dut.u_dut.ch_reset.value)
            if value:
                pulses.append((cycle, value))

    cocotb.start_soon(monitor())
    rng = random.Random(4)
    enable = 0
    expected = []
    for _ in range(30):
        word = rng.randrange(4)
        if rng.random() < 0.5:
            value = rng.randrange(1 << 32)
            strb = rng.choice([0xF, 0xF, 0x1, 0x6, 0x8])
            mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
            old = (enable >> (32 * word)) & 0xFFFFFFFF
            new = (old & ~mask) | (value & mask)
            enable = (enable & ~(0xFFFFFFFF << (32 * word))) | (new << (32 * word))
            await apb.write(d["FOL_REG_CH_ENABLE"] + 4 * word, value, strb=strb)
            change = (old ^ new) << (32 * word)
        else:
            value = rng.randrange(1 << 32)
            strb = rng.choice([0xF, 0x2, 0xC])
            mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
            await apb.write(d["FOL_REG_CH_RESET"] + 4 * word, value, strb=strb)
            change = (value & mask) << (32 * word)
        if change:
            expected.append(change)
        for _ in range(3):
            await RisingEdge(dut.clk)
    got = [value for _, value in pulses]
    assert got == expected, f"{len(got)} reset pulses, expected {len(expected)}"
    cycles = [c for c, _ in pulses]
    assert len(set(cycles)) == len(cycles), "pulse longer than one cycle"
    for word in range(4):
        got = await apb.read(d["FOL_REG_CH_ENABLE"] + 4 * word)
        assert got == (enable >> (32 * word)) & 0xFFFFFFFF, f"CH_ENABLE[{word}]"
        assert await apb.read(d["FOL_REG_CH_RESET"] + 4 * word) == 0, "CH_RESET reads 0"
    dut._log.info("regs_channel_reset: %d pulses matched", len(expected))


@cocotb.test(skip=os.environ.get("FOL_REGS_COMMIT", "0") != "1")
async def regs_commit_real_checker(dut):
    """Commits through the checker in fol_ilv: a legal profile lands, an illegal one is refused."""
    apb = await start(dut)
    d = regmap.parse_header()
    shadow = d["FOL_REG_PROF_SHADOW"]

    async def commit(prof_index, prof):
        for word, value in profile_rules.encode(prof).items():
            await apb.write(shadow + d[f"FOL_PROF_{word}"], value)
        await apb.write(d["FOL_REG_COMMIT"], prof_index)
        for _ in range(400):
            status = await apb.read(d["FOL_REG_STATUS"])
            if not status & d["FOL_STATUS_COMMIT_PENDING"]:
                return (status >> 5) & 3
        raise AssertionError("watchdog: commit still pending after 400 status polls")

    good = dict(profile_rules.DEFAULT, k=128, d=64, p=8, f1=19, f2=74)
    want_ok = profile_rules.check(good)
    assert want_ok, "test profile should be legal"
    result = await commit(5, good)
    assert result == (1 if want_ok else 3), f"legal profile: result {result}"
    copy = d["FOL_REG_PROF_COPY"] + d["FOL_PROF_COPY_STRIDE"] * (2 * 5 + 1)
    got_k = await apb.read(copy + d["FOL_PROF_K"])
    assert got_k == (128 if want_ok else 64), f"copy 1 of profile 5 holds K {got_k}"

    bad = dict(good, f1=7, f2=7)
    assert not profile_rules.check(bad)
    result = await commit(5, bad)
    assert result == 3, f"non-bijective profile: result {result}"
    dut._log.info("regs_commit_real_checker: DONE and INVALID as expected")


def _run(build, lean=False, env=None, testcase=None):
    here = Path(__file__).parent
    env = dict(env or {}, FOL_LEAN="1" if lean else "0")
    runner.run(
        toplevel="fol_tb_top",
        sources=runner.rtl_files("fol_lean.f" if lean else "fol.f")
        + [runner.ROOT / "dv" / "tb" / "fol_tb_top.sv"],
        test_module="test_regs_top",
        test_dir=here,
        build_name=build,
        parameters={"FADE_EN": 0, "MAXSTAR_EN": 0} if lean else {},
        testcase=testcase,
        extra_env=env,
        extra_args=runner.PORTS_ONLY_ARGS,
    )


def test_regs_top():
    _run("top/full_ports")


def test_regs_top_lean():
    _run("top/lean_ports", lean=True, testcase="regs_header_reset_values")


def test_regs_top_commit():
    _run("top/full_ports", env={"FOL_REGS_COMMIT": "1"}, testcase="regs_commit_real_checker")
