"""fol_ilv unit tests."""

import math
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common import runner

WATCHDOG_CYCLES = 200_000
LEGAL_LEAD = 24
LEGAL_ITER = 6


# ---------------------------------------------------------------------------
# Reference functions, written from the interface specification
# ---------------------------------------------------------------------------


def coded_len(k):
    return 2 * (k + 20)


def qpp(n, f1, f2):
    return [(f1 * j + f2 * j * j) % n for j in range(n)]


def crc16_bits(bits):
    """CRC-16 register after feeding bits in order (0x1021, init 0xFFFF)."""
    c = 0xFFFF
    for u in bits:
        feedback = ((c >> 15) & 1) ^ u
        c = (c << 1) & 0xFFFF
        if feedback:
            c ^= 0x1021
    return c


def with_crc(info):
    c = crc16_bits(info)
    return list(info) + [(c >> (15 - i)) & 1 for i in range(16)]


def profile_ok(k, d, p, lead, f1, f2, iters):
    """Commit check of the specification, evaluated directly."""
    if not (64 <= k <= 1024 and k % 8 == 0):
        return False
    if d < 1 or d < 8 * p or p > 16:
        return False
    if not (24 <= lead <= 32) or iters < 1:
        return False
    n = coded_len(k)
    if f1 >= n or f2 >= n:
        return False
    spilled = n + p * (math.ceil(n / d) - 1)
    if spilled > 2352:
        return False
    return len(set(qpp(n, f1, f2))) == n


def legal_coefficients(k, rng):
    """A random (f1, f2) pair that makes pi a bijection for this K."""
    n = coded_len(k)
    radical = 1
    rest = n
    prime = 2
    while rest > 1:
        if rest % prime == 0:
            radical *= prime
            while rest % prime == 0:
                rest //= prime
        prime += 1
    while True:
        f1 = rng.randrange(1, n)
        f2 = radical * rng.randrange(1, max(2, n // radical))
        if f2 < n and math.gcd(f1, n) == 1 and len(set(qpp(n, f1, f2))) == n:
            return f1, f2


# ---------------------------------------------------------------------------
# Testbench helpers
# ---------------------------------------------------------------------------


class Watchdog:
    """Fails a test that runs past its cycle budget."""

    def __init__(self, limit):
        self.limit = limit
        self.cycles = 0

    def tick(self):
        self.cycles += 1
        assert self.cycles < self.limit, f"watchdog: test still running after {self.cycles} cycles"


watchdog = Watchdog(WATCHDOG_CYCLES)


async def reset(dut):
    dut.i_rst_n.value = 0
    for name in (
        "i_half_start", "i_half_outer", "i_iter", "i_half_done", "i_apri_rd_en",
        "i_apri_rd_idx", "i_ext_wr_en", "i_ext_wr_idx", "i_ext_wr_data", "i_dec_wr_en",
        "i_dec_wr_idx", "i_dec_wr_bit", "i_dec_rd_en", "i_dec_rd_addr", "i_chk_start",
        "i_k", "i_f1", "i_f2", "i_chk_k", "i_chk_d", "i_chk_p", "i_chk_lead_len",
        "i_chk_f1", "i_chk_f2", "i_chk_iter_limit",
    ):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start(start_high=False))
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)
    watchdog.cycles = 0


async def cycle(dut):
    await RisingEdge(dut.i_clk)
    watchdog.tick()


def half_schedule(n, outer, k, rng):
    """Per-cycle engine accesses in the order that the decoder interface guarantees.

    Returns a list of (read index or None, write index or None, decision
    index or None). Reads are consecutive with random gaps, and the reads of
    window w + 3 wait until the writes of window w have started. The writes
    of a window become due once the next window has been read, and go out in
    decreasing index order with random stalls. The last two outer windows
    form one run from N - 1 down. Outer decisions of step k go out with the
    write of coded bit 2k.
    """
    span = 2 * 32 if outer else 32
    windows = [(w, min(w + span, n)) for w in range(0, n, span)]
    if outer and len(windows) > 1:
        windows[-2:] = [(windows[-2][0], n)]
    pending = []
    due_window = 0
    started = 0
    read_next = 0
    schedule = []
    while read_next < n or pending or due_window < len(windows):
        # Release window writes once the next window has been read
        while due_window < len(windows):
            lo, hi = windows[due_window]
            next_hi = windows[due_window + 1][1] if due_window + 1 < len(windows) else hi
            if read_next < next_hi:
                break
            pending.extend((j, due_window, j == hi - 1) for j in range(hi - 1, lo - 1, -1))
            due_window += 1
        rd = None
        if read_next < n and read_next // span < started + 3 and rng.random() < 0.8:
            rd = read_next
            read_next += 1
        wr = None
        dec = None
        if pending and rng.random() < 0.7:
            wr, _, first = pending.pop(0)
            started += int(first)
            if outer and wr % 2 == 0 and wr // 2 < k + 16:
                dec = wr // 2
        schedule.append((rd, wr, dec))
    return schedule


async def run_half(dut, outer, iteration, n, k, read_expect, write_value, decisions, rng):
    """Drive one half as the engine would and check every a priori read.

    read_expect(j) gives the expected read data, write_value(j) the data to
    write, decisions the outer decision bits. Returns (crc_ok, dec_same) of
    an outer half.
    """
    dut.i_half_start.value = 1
    dut.i_half_outer.value = int(outer)
    dut.i_iter.value = iteration
    await cycle(dut)
    dut.i_half_start.value = 0
    pending_read = None
    checked = 0
    for rd, wr, dec in half_schedule(n, outer, k, rng) + [(None, None, None)]:
        dut.i_apri_rd_en.value = int(rd is not None)
        dut.i_apri_rd_idx.value = rd if rd is not None else 0
        dut.i_ext_wr_en.value = int(wr is not None)
        dut.i_ext_wr_idx.value = wr if wr is not None else 0
        dut.i_ext_wr_data.value = write_value(wr) & 0x3F if wr is not None else 0
        dut.i_dec_wr_en.value = int(dec is not None)
        dut.i_dec_wr_idx.value = dec if dec is not None else 0
        dut.i_dec_wr_bit.value = decisions[dec] if dec is not None else 0
        await ReadOnly()
        if pending_read is not None:
            got = int(dut.o_apri_rd_data.value)
            want = read_expect(pending_read) & 0x3F
            assert got == want, (
                f"{'outer' if outer else 'inner'} half {iteration}: read {pending_read} "
                f"returned {got}, expected {want}"
            )
            checked += 1
        pending_read = rd
        await cycle(dut)
    dut.i_apri_rd_en.value = 0
    dut.i_ext_wr_en.value = 0
    dut.i_dec_wr_en.value = 0
    await cycle(dut)
    assert checked == n, f"checked {checked} reads of {n}"
    dut.i_half_done.value = 1
    await cycle(dut)
    dut.i_half_done.value = 0
    if not outer:
        return None
    while True:
        await ReadOnly()
        if int(dut.o_outer_done.value):
            result = (int(dut.o_crc_ok.value), int(dut.o_dec_same.value))
            await cycle(dut)
            return result
        await cycle(dut)


def set_job(dut, k, f1, f2):
    dut.i_k.value = k
    dut.i_f1.value = f1
    dut.i_f2.value = f2


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------


@cocotb.test()
async def interleaver_addressing(dut):
    """Extrinsics pass through the store at pi(j) in both directions."""
    await reset(dut)
    rng = random.Random(11)
    for k in (64, 200, 512, 1024):
        n = coded_len(k)
        f1, f2 = legal_coefficients(k, rng)
        pi = qpp(n, f1, f2)
        inverse = [0] * n
        for j, m in enumerate(pi):
            inverse[m] = j
        set_job(dut, k, f1, f2)
        dut._log.info("K = %d, N = %d, f1 = %d, f2 = %d", k, n, f1, f2)
        inner0 = [rng.randrange(64) for _ in range(n)]
        outer0 = [rng.randrange(64) for _ in range(n)]
        inner1 = [rng.randrange(64) for _ in range(n)]
        outer1 = [rng.randrange(64) for _ in range(n)]
        decisions = [rng.randrange(2) for _ in range(k + 16)]

        # Iteration 0 reads zero, then every half reads what the other wrote
        await run_half(dut, False, 0, n, k, lambda m: 0, lambda m: inner0[m], decisions, rng)
        await run_half(dut, True, 0, n, k, lambda j: inner0[pi[j]], lambda j: outer0[j], decisions, rng)
        await run_half(dut, False, 1, n, k, lambda m: outer0[inverse[m]], lambda m: inner1[m], decisions, rng)
        await run_half(dut, True, 1, n, k, lambda j: inner1[pi[j]], lambda j: outer1[j], decisions, rng)
        await run_half(dut, False, 2, n, k, lambda m: outer1[inverse[m]], lambda m: 0, decisions, rng)
        dut._log.info("K = %d: four half iterations of %d reads checked", k, n)


async def read_payload(dut, k):
    data = []
    for addr in range(k // 8):
        dut.i_dec_rd_en.value = 1
        dut.i_dec_rd_addr.value = addr
        await cycle(dut)
        dut.i_dec_rd_en.value = 0
        await ReadOnly()
        assert int(dut.o_dec_rd_valid.value) == 1, f"no data for payload byte {addr}"
        data.append(int(dut.o_dec_rd_data.value))
        await cycle(dut)
    return data


@cocotb.test()
async def crc_and_repeat_flags(dut):
    """CRC and repeat flags for chosen decision patterns, then payload reads."""
    await reset(dut)
    rng = random.Random(23)
    for k in (64, 1024, 136):
        n = coded_len(k)
        f1, f2 = legal_coefficients(k, rng)
        set_job(dut, k, f1, f2)
        good = with_crc([rng.randrange(2) for _ in range(k)])
        info_flip = list(good)
        info_flip[rng.randrange(k)] ^= 1
        crc_flip = list(good)
        crc_flip[k + rng.randrange(16)] ^= 1
        cases = [
            ("valid", good, 1, None),
            ("valid again", good, 1, 1),
            ("information bit flipped", info_flip, 0, 0),
            ("CRC bit flipped", crc_flip, 0, 0),
            ("CRC bit flipped again", crc_flip, 0, 1),
            ("valid after a change", good, 1, 0),
        ]
        for name, bits, crc_want, same_want in cases:
            crc_got, same_got = await run_outer_any(dut, n, k, bits, rng)
            assert crc_got == crc_want, f"K = {k}, {name}: crc_ok {crc_got}, expected {crc_want}"
            if same_want is not None:
                assert same_got == same_want, f"K = {k}, {name}: dec_same {same_got}, expected {same_want}"
            dut._log.info("K = %d, %s: crc_ok %d, dec_same %d", k, name, crc_got, same_got)

        # Payload of the last half
        data = await read_payload(dut, k)
        for addr, byte in enumerate(data):
            want = sum(good[8 * addr + b] << b for b in range(8))
            assert byte == want, f"K = {k}: payload byte {addr} is {byte:#04x}, expected {want:#04x}"
        dut._log.info("K = %d: %d payload bytes checked", k, len(data))


async def run_outer_any(dut, n, k, bits, rng):
    """Outer half whose a priori data is not checked."""
    dut.i_half_start.value = 1
    dut.i_half_outer.value = 1
    dut.i_iter.value = 1
    await cycle(dut)
    dut.i_half_start.value = 0
    for rd, wr, dec in half_schedule(n, True, k, rng):
        dut.i_apri_rd_en.value = int(rd is not None)
        dut.i_apri_rd_idx.value = rd if rd is not None else 0
        dut.i_ext_wr_en.value = int(wr is not None)
        dut.i_ext_wr_idx.value = wr if wr is not None else 0
        dut.i_ext_wr_data.value = 0
        dut.i_dec_wr_en.value = int(dec is not None)
        dut.i_dec_wr_idx.value = dec if dec is not None else 0
        dut.i_dec_wr_bit.value = bits[dec] if dec is not None else 0
        await cycle(dut)
    dut.i_apri_rd_en.value = 0
    dut.i_ext_wr_en.value = 0
    dut.i_dec_wr_en.value = 0
    await cycle(dut)
    dut.i_half_done.value = 1
    await cycle(dut)
    dut.i_half_done.value = 0
    while True:
        await ReadOnly()
        if int(dut.o_outer_done.value):
            result = (int(dut.o_crc_ok.value), int(dut.o_dec_same.value))
            await cycle(dut)
            return result
        await cycle(dut)


async def run_check(dut, k, d, p, lead, f1, f2, iters):
    dut.i_chk_k.value = k
    dut.i_chk_d.value = d
    dut.i_chk_p.value = p
    dut.i_chk_lead_len.value = lead
    dut.i_chk_f1.value = f1
    dut.i_chk_f2.value = f2
    dut.i_chk_iter_limit.value = iters
    dut.i_chk_start.value = 1
    await cycle(dut)
    dut.i_chk_start.value = 0
    cycles = 1
    while True:
        await ReadOnly()
        if int(dut.o_chk_done.value):
            ok = int(dut.o_chk_ok.value)
            await cycle(dut)
            # Wait one more edge so the bound verdict assertion samples the result first
            await cycle(dut)
            return ok, cycles
        await cycle(dut)
        cycles += 1


@cocotb.test()
async def commit_check(dut):
    """Refusal of each illegal case and acceptance of legal sets."""
    await reset(dut)
    rng = random.Random(5)
    f1_64, f2_64 = legal_coefficients(64, rng)
    f1_1024, f2_1024 = legal_coefficients(1024, rng)

    # Pick a legal pair with f1 + f2 < N, so f1 + N still sweeps a full permutation
    f1_low, f2_low = next(
        (f1, f2) for f1 in range(1, 168) for f2 in range(1, 168 - f1)
        if profile_ok(64, 40, 5, 24, f1, f2, 6)
    )
    cases = [
        ("legal K = 64", 64, 40, 5, 24, f1_64, f2_64, 6),
        ("legal K = 1024", 1024, 128, 16, 32, f1_1024, f2_1024, 15),
        ("legal K = 1024, D = 8, P = 1", 1024, 8, 1, 24, f1_1024, f2_1024, 1),
        ("legal K = 1024, D = 1, no pilots", 1024, 1, 0, 24, f1_1024, f2_1024, 1),
        ("K below 64", 56, 40, 5, 24, 1, 28, 6),
        ("K above 1024", 1032, 40, 5, 24, 1, 2, 6),
        ("K not a multiple of 8", 100, 40, 5, 24, 1, 240, 6),
        ("D = 0", 64, 0, 0, 24, f1_64, f2_64, 6),
        ("D below 8 P", 64, 39, 5, 24, f1_64, f2_64, 6),
        ("P above 16", 1024, 255, 17, 24, f1_1024, f2_1024, 6),
        ("LEAD_LEN below 24", 64, 40, 5, 23, f1_64, f2_64, 6),
        ("LEAD_LEN above 32", 64, 40, 5, 33, f1_64, f2_64, 6),
        ("iteration limit 0", 64, 40, 5, 24, f1_64, f2_64, 0),
        ("f1 = N", 64, 40, 5, 24, 168, f2_64, 6),
        ("f1 = 255, f2 = 84 at N = 168", 64, 40, 5, 24, 255, 84, 6),
        ("f1 above N, a permutation mod N", 64, 40, 5, 24, f1_low + 168, f2_low, 6),
        ("f2 = N", 64, 40, 5, 24, f1_64, 168, 6),
        ("not a bijection, f2 = 0, f1 even", 64, 40, 5, 24, 2, 0, 6),
        ("not a bijection, f2 missing a prime of N", 1024, 128, 16, 24, f1_1024, 2, 6),
        ("not a bijection, f1 = 0", 512, 64, 8, 24, 0, 2 * 3 * 11 * 1, 6),
    ]
    # Random sets, mostly non-bijective
    for _ in range(12):
        k = 8 * rng.randrange(8, 129)
        n = coded_len(k)
        cases.append((f"random K = {k}", k, 64, 8, 16, rng.randrange(n), rng.randrange(n), 4))
    accepted = refused = 0
    for name, k, d, p, lead, f1, f2, iters in cases:
        want = int(profile_ok(k, d, p, lead, f1, f2, iters))
        got, cycles = await run_check(dut, k, d, p, lead, f1, f2, iters)
        assert got == want, f"{name}: check returned {got}, expected {want}"
        n = coded_len(k)
        assert cycles <= 2 * n + 8, f"{name}: check took {cycles} cycles, limit {2 * n + 8}"
        accepted += got
        refused += 1 - got
        dut._log.info("%s: %s in %d cycles", name, "accepted" if got else "refused", cycles)
    assert accepted >= 4 and refused >= 15
    dut._log.info("commit check: %d accepted, %d refused", accepted, refused)


def first_repeat(n, f1, f2, top):
    """First j up to top with pi(j) = pi(i) for an earlier i, as (j, i)."""
    seen = []
    for j in range(min(top, n - 1) + 1):
        position = (f1 * j + f2 * j * j) % n
        if position in seen:
            return j, seen.index(position)
        seen.append(position)
    return None, None


def repeat_sets(k, top, rng):
    """Coefficient sets with their first repeat at j = 1 to top, keyed by
    (j, adjacent), adjacent meaning pi(j) = pi(j - 1)."""
    n = coded_len(k)
    found = {}
    for _ in range(2_000_000):
        f1 = rng.randrange(n)
        f2 = rng.randrange(n)
        j, earlier = first_repeat(n, f1, f2, top)
        if j is not None:
            found.setdefault((j, earlier == j - 1), (f1, f2, earlier))
        if len(found) == 2 * top - 1:
            break
    return found


@cocotb.test()
async def refusal_follows_first_repeat(dut):
    """A set is refused as soon as a position is marked twice."""
    await reset(dut)
    rng = random.Random(53)

    # Sets of one K, D and P differ only in where the first repeat falls
    for k, d, p, top in ((64, 40, 5, 14), (1024, 128, 16, 3)):
        n = coded_len(k)
        sets = repeat_sets(k, top, rng)
        assert len(sets) == 2 * top - 1, f"K = {k}: found {len(sets)} sets for repeats up to {top}"
        cycles_of = {}
        for (j, _), (f1, f2, earlier) in sorted(sets.items()):
            assert not profile_ok(k, d, p, LEGAL_LEAD, f1, f2, LEGAL_ITER)
            got, cycles = await run_check(dut, k, d, p, LEGAL_LEAD, f1, f2, LEGAL_ITER)
            assert got == 0, f"K = {k}, f1 = {f1}, f2 = {f2}: accepted with pi({j}) = pi({earlier})"
            assert cycles <= 2 * n + 8, f"K = {k}, f1 = {f1}, f2 = {f2}: took {cycles} cycles"
            dut._log.info("K = %d, f1 = %d, f2 = %d, pi(%d) = pi(%d): refused in %d cycles",
                          k, f1, f2, j, earlier, cycles)
            cycles_of.setdefault(j, []).append(cycles)

        # Check that the refusal cycle depends on the repeat index alone and grows with it
        for j in sorted(cycles_of):
            assert len(set(cycles_of[j])) == 1, (
                f"K = {k}: sets with their first repeat at j = {j} refused after {cycles_of[j]} cycles"
            )
            if j > 1:
                assert cycles_of[j][0] > cycles_of[j - 1][0], (
                    f"K = {k}: repeat at j = {j} refused after {cycles_of[j][0]} cycles, "
                    f"repeat at j = {j - 1} after {cycles_of[j - 1][0]}"
                )
        dut._log.info("K = %d: %d refusals follow their first repeat for j = 1 to %d", k, len(sets), top)


def test_ilv():
    rtl = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_ilv_tb",
        sources=[
            rtl / "fol_pkg.sv",
            rtl / "fol_ilv_pkg.sv",
            rtl / "fol_ram_1r1w.sv",
            rtl / "fol_ilv_chk.sv",
            rtl / "fol_ilv.sv",
            Path(__file__).parent / "fol_ilv_tb.sv",
        ],
        test_module="test_ilv",
        test_dir=Path(__file__).parent,
        build_name="ilv",
    )
