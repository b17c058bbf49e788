"""fol_siso unit tests."""

import os
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import runner
from model import decoder

MAXSTAR_TABLE = [6, 5, 4, 3, 3, 2, 1, 0]
MAXSTAR_EN = os.environ.get("SISO_MAXSTAR_EN", "1") == "1"
ENFORCE_BUDGET = os.environ.get("SISO_BUDGET", "1") == "1"
BUDGET = 12.0
HALF_WATCHDOG = 30000
RTL = runner.ROOT / "rtl"
HERE = Path(__file__).parent


@dataclass
class Burst:
    job: decoder.Job
    llrs: np.ndarray
    info: np.ndarray


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def start_clock(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())


def qpp_params(n):
    """Smallest f1 and f2 that make a bijection for this N."""
    primes = [q for q in range(2, n + 1) if n % q == 0 and all(q % r for r in range(2, q))]
    f2 = int(np.prod(primes))
    if f2 >= n:
        f2 = 0
    for f1 in range(3, n, 2):
        if decoder.is_bijection(decoder.qpp_direct(n, f1, f2)):
            return f1, f2
    raise ValueError(f"no QPP found for N = {n}")


def make_burst(seed, k, d, p, pilot_pat, ebn0_db, llr_gain, isi_w, r2=0.06, gens=(0o23, 0o35),
               start_state=None):
    """Encode random bits, map them on the burst and return quantized LLRs."""
    rng = np.random.default_rng(seed)
    n = decoder.coded_length(k)
    num_syms = n + p * (-(-n // d) - 1)
    drawn = int(rng.integers(0, 4))
    start_state = drawn if start_state is None else start_state
    f1, f2 = qpp_params(n)
    job = decoder.Job(k=k, num_syms=num_syms, d=d, p=p, pilot_pat=pilot_pat,
                      start_state=start_state, gen0=gens[0], gen1=gens[1], f1=f1, f2=f2,
                      iter_limit=4, isi_w=isi_w)

    # Information, CRC, tail and the outer code
    info = rng.integers(0, 2, k)
    reg = decoder.crc16_register(info)
    crc = [(reg >> (15 - i)) & 1 for i in range(16)]
    u = np.concatenate([info, crc, np.zeros(4, dtype=np.int64)])
    next_state, c0, c1 = decoder.outer_tables(job.gen0, job.gen1)
    coded = np.zeros(n, dtype=np.int64)
    state = 0
    for i, bit in enumerate(u):
        coded[2 * i] = c0[state, bit]
        coded[2 * i + 1] = c1[state, bit]
        state = next_state[state, bit]
    assert state == 0

    # Interleave onto data positions and run the differential memory
    perm = decoder.qpp_direct(n, f1, f2)
    data_bits = np.zeros(n, dtype=np.int64)
    data_bits[perm] = coded
    plan = decoder.inner_plan(job)
    prev2 = -1 if start_state & 2 else 1
    prev1 = -1 if start_state & 1 else 1
    signs = np.zeros(num_syms + 2, dtype=np.int64)
    for sym in range(num_syms):
        if plan.pilot_sign[sym]:
            signs[sym] = plan.pilot_sign[sym]
        else:
            signs[sym] = prev1 * (1 - 2 * data_bits[plan.data_pos[sym]])
        prev2, prev1 = prev1, signs[sym]

    # One-pulse channel with ISI from both neighbours two symbols away
    padded = np.concatenate([[prev2, prev1], signs])
    y = signs[:num_syms] - r2 * (padded[:num_syms] + signs[2:num_syms + 2])
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (ebn0_db / 10.0)))
    y = y + rng.normal(0.0, sigma, num_syms)
    llrs = np.clip(np.round(llr_gain * y), -32, 31).astype(np.int64)
    return Burst(job, llrs, info)


class Engine:
    """Drives fol_siso_tb with working-bank and extrinsic-store models."""

    def __init__(self, dut, burst, maxstar_en, table=None):
        self.dut = dut
        self.burst = burst
        self.job = burst.job
        self.loaded_table = list(table or MAXSTAR_TABLE)
        self.table = self.loaded_table if maxstar_en else None
        self.perm = decoder.qpp_direct(self.job.n, self.job.f1, self.job.f2)
        self.store = np.zeros(self.job.n, dtype=np.int64)

    def load_job(self):
        """Drive the job fields and the max* table, as fol_jobq holds them."""
        dut = self.dut
        job = self.job
        packed = 0
        for i, entry in enumerate(self.loaded_table):
            packed |= entry << (4 * i)
        dut.i_maxstar.value = packed
        dut.i_job_k.value = job.k
        dut.i_job_num_syms.value = job.num_syms
        dut.i_job_d.value = job.d
        dut.i_job_p.value = job.p
        dut.i_job_pilot_pat.value = job.pilot_pat
        dut.i_job_start_state.value = job.start_state
        dut.i_job_gen0.value = job.gen0
        dut.i_job_gen1.value = job.gen1
        dut.i_job_isi_w.value = job.isi_w & 0xFF

    async def reset(self):
        dut = self.dut
        self.load_job()
        dut.i_half_start.value = 0
        dut.i_half_outer.value = 0
        dut.i_iter.value = 0
        dut.i_llr_rd_data.value = 0
        dut.i_apri_rd_data.value = 0
        dut.i_rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(2):
            await RisingEdge(dut.i_clk)

    def apri_value(self, outer, index):
        position = self.perm[index] if outer else index
        return int(self.store[position])

    async def half(self, outer, iteration, stop_after=None):
        """Run one half and return (extrinsics, decisions, busy cycles, read order).

        With stop_after, return None after that many cycles instead.
        """
        dut = self.dut
        n = self.job.n
        dut.i_half_outer.value = int(outer)
        dut.i_iter.value = iteration
        dut.i_half_start.value = 1
        ext = {}
        dec = {}
        reads = []
        busy = 0
        iter_done = 0
        llr_req = None
        apri_req = None
        for cycle in range(HALF_WATCHDOG):
            if stop_after is not None and cycle == stop_after:
                return None
            await ReadOnly()
            busy += int(dut.o_stat_busy.value)
            done = int(dut.o_half_done.value)
            if int(dut.o_stat_iter_done.value):
                iter_done += 1
                assert int(dut.o_stat_k.value) == self.job.k, "o_stat_k is not K"
            next_llr = int(dut.o_llr_rd_addr.value) if int(dut.o_llr_rd_en.value) else None
            next_apri = int(dut.o_apri_rd_idx.value) if int(dut.o_apri_rd_en.value) else None
            write = None
            if int(dut.o_ext_wr_en.value):
                write = (int(dut.o_ext_wr_idx.value), signed(int(dut.o_ext_wr_data.value), 6))
            if int(dut.o_dec_wr_en.value):
                k = int(dut.o_dec_wr_idx.value)
                assert k not in dec, f"decision {k} written twice"
                dec[k] = int(dut.o_dec_wr_bit.value)
            await RisingEdge(dut.i_clk)

            # Reads return what the store held before this edge's write
            dut.i_half_start.value = 0
            llr_req, apri_req = next_llr, next_apri
            if llr_req is not None:
                assert llr_req < self.job.num_syms, f"LLR read {llr_req} beyond the burst"
                dut.i_llr_rd_data.value = int(self.burst.llrs[llr_req]) & 0x3F
            if apri_req is not None:
                assert apri_req < n, f"a priori read {apri_req} beyond N"
                reads.append(apri_req)
                dut.i_apri_rd_data.value = self.apri_value(outer, apri_req) & 0x3F
            if write is not None:
                index, value = write
                assert 0 <= index < n, f"extrinsic write {index} beyond N"
                assert index not in ext, f"extrinsic {index} written twice"
                ext[index] = value
                position = self.perm[index] if outer else index
                self.store[position] = value
            if done:
                break
        else:
            raise AssertionError(f"watchdog: half did not finish in {HALF_WATCHDOG} cycles")
        assert iter_done == int(outer), f"o_stat_iter_done pulsed {iter_done} times"
        return ext, dec, busy, reads

    async def iterate(self, iterations, label):
        """Run full iterations and compare every half with the model."""
        job = self.job
        log = self.dut._log
        store = np.zeros(job.n, dtype=np.int64)
        costs = []
        decisions = None
        for iteration in range(iterations):
            cycles = 0
            for outer in (False, True):
                view = store[self.perm] if outer else store
                want = decoder.run_half(job, outer, iteration, self.burst.llrs, view, self.table)
                got, dec, busy, reads = await self.half(outer, iteration)
                cycles += busy
                assert reads == list(range(job.n)), "a priori reads are not 0 to N-1 in order"
                assert sorted(got) == list(range(job.n)), "extrinsic writes do not cover N"
                got_vec = np.array([got[i] for i in range(job.n)])
                bad = np.flatnonzero(got_vec != want.extrinsic)
                name = "outer" if outer else "inner"
                assert bad.size == 0, (
                    f"{label} iteration {iteration} {name}: {bad.size} extrinsics differ, "
                    f"first at {bad[0]}: got {got_vec[bad[0]]}, model {want.extrinsic[bad[0]]}")
                if outer:
                    assert sorted(dec) == list(range(job.k + 16)), "decisions do not cover K+16"
                    dec_vec = np.array([dec[i] for i in range(job.k + 16)])
                    bad = np.flatnonzero(dec_vec != want.decisions)
                    assert bad.size == 0, (
                        f"{label} iteration {iteration}: {bad.size} decisions differ, first at "
                        f"{bad[0]}")
                    decisions = dec_vec
                    store = np.zeros(job.n, dtype=np.int64)
                    store[self.perm] = want.extrinsic
                else:
                    store = want.extrinsic.copy()
                log.info("%s iteration %d %s half: %d cycles, outputs match the model",
                         label, iteration, name, busy)
            costs.append(cycles / job.k)
            log.info("%s iteration %d: %d cycles, %.2f cycles per information bit (budget %.0f)",
                     label, iteration, cycles, cycles / job.k, BUDGET)
        return costs, decisions


async def run_burst(dut, label, seed, k, d, p, pilot_pat, ebn0_db, llr_gain, isi_w, iterations,
                    expect_clean=False, gens=(0o23, 0o35), start_state=None):
    burst = make_burst(seed, k, d, p, pilot_pat, ebn0_db, llr_gain, isi_w, gens=gens,
                       start_state=start_state)
    job = burst.job
    dut._log.info("%s: K = %d, D = %d, P = %d, S = %d spilled symbols, N = %d, start state %d",
                  label, k, d, p, job.num_syms, job.n, job.start_state)
    saturated = np.mean((burst.llrs == 31) | (burst.llrs == -32))
    dut._log.info("%s: %.0f%% of channel LLRs at the rails", label, 100 * saturated)
    engine = Engine(dut, burst, MAXSTAR_EN)
    await engine.reset()
    costs, decisions = await engine.iterate(iterations, label)
    errors = int(np.sum(decisions[:k] != burst.info))
    dut._log.info("%s: %d information bit errors after %d iterations", label, errors, iterations)
    if expect_clean:
        assert errors == 0, f"{label}: {errors} bit errors on a clean burst"
    worst = max(costs)
    dut._log.info("%s: worst %.2f cycles per information bit per iteration, budget %.0f, %s",
                  label, worst, BUDGET, "met" if worst <= BUDGET else "MISSED")
    return costs, saturated


def check_budget(costs, label):
    if ENFORCE_BUDGET:
        assert max(costs) <= BUDGET, f"{label} costs {max(costs):.2f} cycles per bit per iteration"


async def budget_case(dut, seed, k, d, p, pilot_pat):
    label = f"K={k} D={d} P={p}"
    costs, _ = await run_burst(dut, label, seed=seed, k=k, d=d, p=p, pilot_pat=pilot_pat,
                               ebn0_db=2.5, llr_gain=8.0, isi_w=2, iterations=2)
    check_budget(costs, label.replace("=", " = "))


@cocotb.test()
async def k64_no_pilots(dut):
    """K = 64 without pilots, the smallest spilled length of the size."""
    start_clock(dut)
    await budget_case(dut, seed=40, k=64, d=64, p=0, pilot_pat=0)


@cocotb.test()
async def short_sizes_most_pilots(dut):
    """K = 72 to 112 at D = 8, P = 1, which gives every length of the last
    outer window (4, 12, 20 and 28 steps)."""
    start_clock(dut)
    for number, k in enumerate((72, 80, 88, 96, 112)):
        await budget_case(dut, seed=50 + number, k=k, d=8, p=1, pilot_pat=0x0001)


@cocotb.test()
async def k256_most_pilots(dut):
    """K = 256 at the largest pilot overhead (D = 8, P = 1)."""
    start_clock(dut)
    await budget_case(dut, seed=41, k=256, d=8, p=1, pilot_pat=0x0001)


@cocotb.test()
async def k256_no_pilots(dut):
    """K = 256 without pilots."""
    start_clock(dut)
    await budget_case(dut, seed=42, k=256, d=64, p=0, pilot_pat=0)


@cocotb.test()
async def k1024_most_pilots(dut):
    """K = 1,024 at the largest pilot overhead, 2,348 spilled symbols."""
    start_clock(dut)
    await budget_case(dut, seed=43, k=1024, d=8, p=1, pilot_pat=0x0000)


@cocotb.test()
async def k1024_no_pilots(dut):
    """K = 1,024 without pilots."""
    start_clock(dut)
    await budget_case(dut, seed=44, k=1024, d=200, p=0, pilot_pat=0)


@cocotb.test()
async def long_burst(dut):
    """K = 1,024 at the full spilled length, three iterations."""
    start_clock(dut)
    costs, _ = await run_burst(dut, "K=1024", seed=11, k=1024, d=128, p=16, pilot_pat=0x5A3C,
                               ebn0_db=2.5, llr_gain=8.0, isi_w=2, iterations=3)
    assert max(costs) <= BUDGET, f"K = 1,024 costs {max(costs):.2f} cycles per bit per iteration"


@cocotb.test()
async def short_burst_pilots(dut):
    """K = 64 with the most pilot groups that D >= 8 P allows (D = 8, P = 1)."""
    start_clock(dut)
    costs, _ = await run_burst(dut, "K=64 D=8 P=1", seed=12, k=64, d=8, p=1, pilot_pat=0x0001,
                               ebn0_db=2.0, llr_gain=8.0, isi_w=2, iterations=3)
    check_budget(costs, "K = 64")


@cocotb.test()
async def short_burst_long_pilots(dut):
    """K = 64 with D = 128, P = 16 and a pilot group ending in -1, -1."""
    start_clock(dut)
    costs, _ = await run_burst(dut, "K=64 D=128 P=16", seed=13, k=64, d=128, p=16,
                               pilot_pat=0xC000, ebn0_db=2.0, llr_gain=8.0, isi_w=2, iterations=3)
    check_budget(costs, "K = 64")


@cocotb.test()
async def saturated_llrs(dut):
    """High SNR: most channel LLRs sit at the rails and the burst decodes clean."""
    start_clock(dut)
    _, saturated = await run_burst(dut, "saturated", seed=14, k=128, d=64, p=8, pilot_pat=0x00FF,
                                   ebn0_db=12.0, llr_gain=40.0, isi_w=5, iterations=2,
                                   expect_clean=True)
    assert saturated > 0.5, f"only {100 * saturated:.0f}% of LLRs saturated"


@cocotb.test()
async def negative_isi_weight(dut):
    """A negative ISI weight and a start state of -1, -1 exercise the signed paths."""
    start_clock(dut)
    costs, _ = await run_burst(dut, "negative w", seed=15, k=96, d=40, p=5, pilot_pat=0x001F,
                               ebn0_db=3.0, llr_gain=6.0, isi_w=-7, iterations=2, start_state=3)
    assert costs


@cocotb.test()
async def long_pilot_period(dut):
    """D + P above 255 (D = 250, P = 16) keeps the pilot positions right."""
    start_clock(dut)
    costs, _ = await run_burst(dut, "D=250 P=16", seed=23, k=256, d=250, p=16, pilot_pat=0x8421,
                               ebn0_db=2.5, llr_gain=8.0, isi_w=2, iterations=2)
    assert costs


@cocotb.test()
async def odd_generators(dut):
    """Equal generators leave some coded-bit groups empty; a generator without
    the current input makes c(2k) independent of u(k)."""
    start_clock(dut)
    for gens in ((0o23, 0o23), (0o07, 0o35)):
        costs, _ = await run_burst(dut, f"generators {gens[0]:o},{gens[1]:o}", seed=19, k=64,
                                   d=64, p=4, pilot_pat=0x0009, ebn0_db=4.0, llr_gain=8.0,
                                   isi_w=2, iterations=2, gens=gens)
        assert costs


@cocotb.test()
async def overlong_header(dut):
    """A spilled-symbol count past the burst format: the extra data steps have
    no store position and are neither read nor written."""
    start_clock(dut)
    burst = make_burst(20, k=64, d=40, p=5, pilot_pat=0x0011, ebn0_db=3.0, llr_gain=8.0, isi_w=2)
    extra = 9
    rng = np.random.default_rng(21)
    burst.job.num_syms += extra
    burst.llrs = np.concatenate([burst.llrs, rng.integers(-32, 32, extra)])
    engine = Engine(dut, burst, MAXSTAR_EN)
    await engine.reset()
    engine.store[:] = rng.integers(-31, 32, burst.job.n)
    view = engine.store.copy()
    want = decoder.run_half(burst.job, False, 1, burst.llrs, view, engine.table)
    got, _, busy, reads = await engine.half(False, 1)
    assert reads == list(range(burst.job.n)), "reads went past N"
    assert sorted(got) == list(range(burst.job.n)), "writes went past N or missed one"
    bad = [i for i in range(burst.job.n) if got[i] != want.extrinsic[i]]
    assert not bad, f"{len(bad)} extrinsics differ, first at {bad[0]}"
    dut._log.info("overlong_header: %d extra symbols, %d cycles, outputs match the model", extra,
                  busy)


def find_profile(rng, want_last):
    """A random legal profile whose spilled length leaves want_last steps in the last window."""
    while True:
        k = 8 * int(rng.integers(8, 33))
        p = int(rng.integers(0, 6))
        d = int(rng.integers(max(8, 8 * p), 97))
        n = decoder.coded_length(k)
        s = n + p * (-(-n // d) - 1)
        if want_last is None or (s - 1) % 32 + 1 == want_last:
            return k, d, p


@cocotb.test()
async def random_profiles(dut):
    """Random K, D, P, patterns, ISI weights and max* tables, including inner
    last windows of 1 and 32 steps and bursts without pilots."""
    start_clock(dut)
    rng = np.random.default_rng(22)
    for case, want_last in enumerate((1, 32, None, None, None, None)):
        k, d, p = find_profile(rng, want_last)
        if case == 2:
            p = 0
        burst = make_burst(100 + case, k, d, p, int(rng.integers(0, 1 << 16)),
                           float(rng.uniform(0.0, 4.0)), float(rng.uniform(4.0, 12.0)),
                           int(rng.integers(-20, 21)))
        table = [int(v) for v in rng.integers(0, 16, 8)]
        engine = Engine(dut, burst, MAXSTAR_EN, table)
        await engine.reset()
        last = (burst.job.num_syms - 1) % 32 + 1
        dut._log.info("random case %d: K = %d, D = %d, P = %d, S = %d (last inner window %d), "
                      "W = %d, table %s", case, k, d, p, burst.job.num_syms, last,
                      burst.job.isi_w, table)
        await engine.iterate(2, f"random case {case}")


@cocotb.test()
async def back_to_back_jobs(dut):
    """Three jobs of different sizes with no reset between them: nothing of one
    job may leak into the next."""
    start_clock(dut)
    jobs = [
        make_burst(30, k=200, d=60, p=6, pilot_pat=0x0025, ebn0_db=2.5, llr_gain=8.0, isi_w=3,
                   start_state=3),
        make_burst(31, k=64, d=16, p=2, pilot_pat=0x0002, ebn0_db=2.5, llr_gain=8.0, isi_w=1,
                   start_state=0),
        make_burst(32, k=200, d=60, p=6, pilot_pat=0x0025, ebn0_db=2.5, llr_gain=8.0, isi_w=3,
                   start_state=1),
    ]
    first = Engine(dut, jobs[0], MAXSTAR_EN)
    await first.reset()
    for number, burst in enumerate(jobs):
        engine = first if number == 0 else Engine(dut, burst, MAXSTAR_EN)
        engine.load_job()
        await engine.iterate(2, f"job {number}")
    dut._log.info("back_to_back_jobs: %d jobs match the model without a reset", len(jobs))


@cocotb.test()
async def own_apriori_excluded(dut):
    """Changing one a priori value never changes the extrinsic of the same index."""
    start_clock(dut)
    burst = make_burst(17, k=64, d=32, p=4, pilot_pat=0x0006, ebn0_db=2.0, llr_gain=8.0, isi_w=2)
    engine = Engine(dut, burst, MAXSTAR_EN)
    await engine.reset()
    rng = np.random.default_rng(18)
    base = rng.integers(-31, 32, burst.job.n)
    checked = 0
    for outer in (False, True):
        for index in rng.choice(burst.job.n, 4, replace=False):
            results = []
            for value in (-31, 31):
                engine.store[:] = base
                position = engine.perm[index] if outer else index
                engine.store[position] = value
                ext, _, _, _ = await engine.half(outer, 1)
                results.append(ext)
            assert results[0][index] == results[1][index], (
                f"{'outer' if outer else 'inner'} extrinsic {index} follows its own a priori")
            changed = sum(results[0][i] != results[1][i] for i in results[0])
            dut._log.info("%s index %d: own extrinsic %d both times, %d others changed",
                          "outer" if outer else "inner", index, results[0][index], changed)
            assert changed > 0, "the a priori change had no effect at all"
            checked += 1
    assert checked == 8


@cocotb.test()
async def reset_mid_half(dut):
    """Reset in the middle of an outer half, then start a half in the first cycle after it."""
    start_clock(dut)
    burst = make_burst(16, k=128, d=64, p=8, pilot_pat=0x0F0F, ebn0_db=3.0, llr_gain=8.0, isi_w=3)
    engine = Engine(dut, burst, MAXSTAR_EN)
    await engine.reset()
    await engine.half(False, 0)
    assert await engine.half(True, 0, stop_after=300) is None
    dut._log.info("reset asserted 300 cycles into the outer half")
    dut.i_rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        for name in ("o_ext_wr_en", "o_dec_wr_en", "o_apri_rd_en", "o_llr_rd_en", "o_half_done",
                     "o_stat_busy", "o_stat_iter_done"):
            assert int(getattr(dut, name).value) == 0, f"{name} active in reset"
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    engine.store[:] = 0
    costs, _ = await engine.iterate(2, "after reset")
    assert costs
    dut._log.info("reset_mid_half: two iterations after reset match the model")


SOURCES = [
    RTL / "fol_pkg.sv",
    RTL / "fol_siso_pkg.sv",
    RTL / "fol_ram_1r1w.sv",
    RTL / "fol_siso_acs.sv",
    RTL / "fol_siso_ctrl.sv",
    RTL / "fol_siso_out.sv",
    RTL / "fol_siso_dp.sv",
    RTL / "fol_siso.sv",
    HERE / "fol_siso_tb.sv",
]


BUDGET_TESTS = {
    64: ["short_burst_pilots", "short_burst_long_pilots", "k64_no_pilots",
         "short_sizes_most_pilots"],
    256: ["k256_most_pilots", "k256_no_pilots"],
    1024: ["k1024_most_pilots", "k1024_no_pilots"],
}


def run_siso(lean, testcase=None, budget=True):
    env = {"SISO_BUDGET": "1" if budget else "0"}
    parameters = {}
    if lean:
        env["SISO_MAXSTAR_EN"] = "0"
        parameters = {"MAXSTAR_EN": 0}
    runner.run(
        toplevel="fol_siso_tb",
        sources=SOURCES,
        test_module="test_siso",
        test_dir=HERE,
        build_name="siso/lean" if lean else "siso/default",
        parameters=parameters,
        testcase=testcase,
        extra_env=env,
    )


def test_siso():
    """Every case bit for bit; the budgets are checked in their own entries."""
    run_siso(lean=False, budget=False)


def test_siso_budget_k64():
    run_siso(lean=False, testcase=BUDGET_TESTS[64])


def test_siso_budget_k256():
    run_siso(lean=False, testcase=BUDGET_TESTS[256])


def test_siso_budget_k1024():
    run_siso(lean=False, testcase=BUDGET_TESTS[1024] + ["long_burst"])


def test_siso_lean():
    """The lean build without the max* table, on the budget sizes and a reset."""
    run_siso(lean=True, testcase=["long_burst", "short_burst_pilots", "reset_mid_half"],
             budget=False)


def test_siso_lean_budget_k64():
    run_siso(lean=True, testcase=BUDGET_TESTS[64])


def test_siso_lean_budget_k256():
    run_siso(lean=True, testcase=BUDGET_TESTS[256])


def test_siso_lean_budget_k1024():
    run_siso(lean=True, testcase=BUDGET_TESTS[1024])
