"""Top-level tests of the bus port bits."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb.constants import APBSlvErr

from model import records
from test_top import FAST_FRAME, ONE_CHANNEL_FRAME, Traffic, bring_up, finish, profile_with, run_cycles
from top_env import MEM_SIZE, PAGE, PAYLOAD_FILL, AxiPortMonitor, Env, top_entries

ADDR_BITS = 40
FULL_SCALE = 2047.0
LLR_LIMIT = 31
LLR_SCALE_CAP = 128

# Seven burst lengths that leave 1 to 7 bytes in the last payload beat, with a QPP for each N
STROBE_PROFILES = {
    1: profile_with(k=72, f1=3, f2=46),
    2: profile_with(k=80, f1=3, f2=10),
    3: profile_with(k=88, f1=5, f2=6),
    4: profile_with(k=96, f1=3, f2=58),
    5: profile_with(k=104, f1=3, f2=62),
    6: profile_with(k=112, f1=5, f2=66),
    7: profile_with(k=120, f1=3, f2=70),
}
LONGEST = profile_with(k=1024, f1=5, f2=174, iter_limit=3)

# Area sizes for a ring of one page per channel and 16 completion slots
AREAS = {
    "ring_base": (12, 128 * PAGE),
    "payload_base": (7, 16 * records.PAYLOAD_SLOT_BYTES),
    "status_base": (5, 16 * records.STATUS_BYTES),
    "comp_base": (3, 16 * records.COMP_BYTES),
}


# APB port


class ApbChecks:
    """APB accesses with chosen byte address, PPROT and PSTRB, and an expected PSLVERR."""

    def __init__(self, env):
        self.env = env
        self.master = env.apb.master

    async def read(self, address, prot=0, error=False):
        try:
            return await self.env.apb._access(self.master.read(address, prot=prot, error_expected=error))
        except APBSlvErr as exc:
            self.env.error(f"read of {address:#05x} with PPROT {prot}: {exc}")
            return None

    async def write(self, address, value, prot=0, strb=0xF, error=False):
        try:
            await self.env.apb._access(self.master.write(address, value, strb=strb, prot=prot, error_expected=error))
        except APBSlvErr as exc:
            self.env.error(f"write of {value:#010x} to {address:#05x} with PPROT {prot}: {exc}")


@cocotb.test()
async def apb_port_bits(dut):
    """Byte addresses, every PPROT value, byte strobes, PSLVERR on unmapped words and every read data bit."""
    env = Env(dut, 40)
    await env.reset()
    await env.wait_ready()
    from regmap import Registers

    regs = Registers(env.apb, dut)
    env.regs = regs
    apb = ApbChecks(env)
    ident = regs.const("ID_VALUE")
    table = regs.addr("ACQ_REF")

    # Read ID at each byte address of its word with every PPROT value
    for prot in range(8):
        for byte in range(4):
            value = await apb.read(regs.addr("ID") + byte, prot=prot)
            if value != ident:
                env.error(f"ID read at byte {byte} with PPROT {prot} gave {value}, expected {ident:#x}")
    dut._log.info("ID reads the same at every byte address and PPROT value")

    # Write ACQ_REF[0] through each byte address and read it back aligned
    patterns = [0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A, 0x0F0F0F0F, 0xF0F0F0F0, 0x3C3CC3C3, 0xC3C33C3C]
    for index, pattern in enumerate(patterns):
        await apb.write(table + index % 4, pattern, prot=7 - index)
        value = await apb.read(table, prot=index)
        if value != pattern:
            env.error(f"ACQ_REF[0] written at byte {index % 4} reads {value}, expected {pattern:#010x}")
    dut._log.info("ACQ_REF[0] written at every byte address reads back, every data bit both ways")

    # Merge byte lanes with every strobe value
    for strb in range(16):
        await apb.write(table, 0x00000000)
        await apb.write(table, 0xFFFFFFFF, strb=strb)
        lanes = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
        value = await apb.read(table)
        if value != lanes:
            env.error(f"ACQ_REF[0] after a write with PSTRB {strb:#x} reads {value}, expected {lanes:#010x}")
    dut._log.info("PSTRB keeps the lanes whose strobe is 0")

    # Access unmapped words, which answer PSLVERR, read 0 and change nothing
    await apb.write(table, 0x12345678)
    unmapped = [0x020, 0x03C, 0x040, 0x15C, 0x41C, 0x600, 0xFFC]
    for index, address in enumerate(unmapped):
        value = await apb.read(address + index % 4, prot=index % 8, error=True)
        if value != 0:
            env.error(f"read of unmapped {address:#05x} returned {value}, expected 0")
        await apb.write(address, 0xFFFFFFFF, prot=(index + 3) % 8, error=True)
    value = await apb.read(table)
    if value != 0x12345678:
        env.error(f"ACQ_REF[0] reads {value:#x} after the writes to unmapped words, expected 0x12345678")
    dut._log.info("%d unmapped words answered PSLVERR", len(unmapped))

    env.check(final=True)


# AXI addresses, lengths and strobes


def fits(layout):
    """Every area below 2^40 and apart from the others in the 16 MB memory model."""
    spans = []
    for name, (_, size) in AREAS.items():
        base = layout[name]
        low = base % MEM_SIZE
        if base + size > 1 << ADDR_BITS or low + size > MEM_SIZE:
            return False
        spans.append((low, low + size))
    spans.sort()
    return all(spans[n][1] <= spans[n + 1][0] for n in range(len(spans) - 1))


def draw_layouts(seed):
    """A random layout within the base alignments and its bitwise complement, both usable."""
    rng = random.Random(seed)
    mask = (1 << ADDR_BITS) - 1
    while True:
        first = {name: rng.getrandbits(ADDR_BITS) & ~((1 << align) - 1) for name, (align, _) in AREAS.items()}
        second = {name: ~value & mask & ~((1 << AREAS[name][0]) - 1) for name, value in first.items()}
        if fits(first) and fits(second):
            return first, second


class StrobeWatch:
    """Every WSTRB value of the write data beats, and the longest bursts on each address channel."""

    def __init__(self, env):
        self.strobes = set()
        self.longest = {"aw": 0, "ar": 0}
        self.monitor = AxiPortMonitor(env)
        self.monitor.listeners["aw"].append(lambda address, beats: self._burst("aw", beats))
        self.monitor.listeners["ar"].append(lambda address, beats: self._burst("ar", beats))
        self.monitor.listeners["w"].append(self._beat)
        self.dut = env.dut

    def _burst(self, channel, beats):
        self.longest[channel] = max(self.longest[channel], beats)

    def _beat(self, last):
        self.strobes.add(int(self.dut.m_axi_wstrb.value))


async def move_layout(env, layout):
    """Quiesce, wait for idle, point the block at new areas and resume."""
    regs = env.regs
    enable = regs.const("CTRL_ENABLE")
    await regs.write("CTRL", enable | regs.const("CTRL_QUIESCE"))
    await RisingEdge(env.dut.clk)
    for _ in range(200):
        if await regs.read("STATUS") & regs.const("STATUS_IDLE"):
            break
        await ClockCycles(env.dut.clk, 100)
    else:
        env.error("STATUS.IDLE never set before the layout change")
    layout = dict(env.layout, **layout)
    await regs.set_layout(layout)
    env.layout.update(layout)
    env.mem.write(layout["payload_base"], bytes([PAYLOAD_FILL]) * (16 * records.PAYLOAD_SLOT_BYTES))
    await regs.write("CTRL", enable)
    env.dut._log.info("areas moved: %s", ", ".join(f"{name} {value:#012x}" for name, value in layout.items()
                                                   if name.endswith("base")))


@cocotb.test()
async def axi_layouts_and_strobes(dut):
    """Random area bases, their complement and the first again, with seven payload lengths that leave
    1 to 7 bytes in the last beat.

    Each layout is used by fresh channels, so that every address bit above
    the base alignments changes both ways on both address channels. The
    scoreboard checks every payload, record and entry, and the strobe watch
    checks that only the last payload beat has partial strobes.
    """
    first, second = draw_layouts(41)
    profiles = dict(STROBE_PROFILES)
    profiles[0] = profile_with()
    phases = [
        (first, {3: 1, 40: 2, 77: 3}),
        (second, {20: 4, 64: 5, 101: 6}),
        (first, {51: 7, 126: 0}),
    ]
    channels = [ch for _, plan in phases for ch in plan]
    ch_profile = {ch: index for _, plan in phases for ch, index in plan.items()}
    layout = dict(first, ring_size=1, comp_log2=4)
    env, cfg = await bring_up(dut, 41, profiles, channels, frame_cycles=FAST_FRAME, layout=layout,
                              ch_profile=ch_profile)
    watch = StrobeWatch(env)

    # Send one burst on each channel of a phase, then move the areas
    for number, (areas, plan) in enumerate(phases):
        if number:
            await move_layout(env, areas)
        traffic = Traffic(env, 41 + number)
        for ch, index in plan.items():
            traffic.add(ch, profiles[index])
        traffic.start(cfg)
        await finish(env, traffic, run_cycles(traffic, env))
        dut._log.info("layout %d: %d results compared", number + 1, env.scoreboard.decode_checked)

    # Compare the strobe values with the payload rule
    partial = {(1 << (profile.k // 8 % 8)) - 1 for profile in profiles.values() if profile.k // 8 % 8}
    want = partial | {0xFF}
    dut._log.info("write strobes seen: %s", " ".join(f"{value:#04x}" for value in sorted(watch.strobes)))
    if watch.strobes != want:
        env.error(f"write strobes {sorted(watch.strobes)}, expected {sorted(want)}")
    env.check(final=True)


@cocotb.test()
async def longest_bursts(dut):
    """A K = 1,024 burst, whose payload is one 16-beat write and whose fetch reads 16-beat bursts."""
    env, cfg = await bring_up(dut, 42, {2: LONGEST}, [33], frame_cycles=ONE_CHANNEL_FRAME, ch_profile={33: 2})
    watch = StrobeWatch(env)
    traffic = Traffic(env, 42)
    traffic.add(33, LONGEST)
    traffic.start(cfg)
    await finish(env, traffic, run_cycles(traffic, env))
    dut._log.info("longest write burst %d beats, longest read burst %d beats", watch.longest["aw"],
                  watch.longest["ar"])
    if watch.longest != {"aw": 16, "ar": 16}:
        env.error(f"longest bursts {watch.longest}, expected 16 beats on both address channels")
    env.check(final=True)


@cocotb.test()
async def full_scale_samples(dut):
    """Full-scale I and Q with random values in the ignored TDATA bits, spilled LLRs at both limits."""
    profile = profile_with()
    channels = [6, 71]
    env, cfg = await bring_up(dut, 43, {0: profile}, channels)

    # Raise the LLR scale cap, which at the reset value keeps every LLR within 28
    cfg.llr_scale_max = LLR_SCALE_CAP
    await env.regs.write("LLR_SCALE_MAX", LLR_SCALE_CAP)
    rng = random.Random(43)
    env.source.ignored_bits = lambda: rng.getrandbits(32)
    traffic = Traffic(env, 43)
    for ch in channels:
        traffic.add(ch, profile, level=FULL_SCALE)
    traffic.start(cfg)

    # The model must reach both LLR limits, or the test misses its point
    llrs = [value for ch in channels for job in traffic.jobs[ch] if job.spill for value in job.spill[1]]
    top = max(llrs, default=0)
    bottom = min(llrs, default=0)
    dut._log.info("model LLRs from %d to %d over %d symbols", bottom, top, len(llrs))
    if top < LLR_LIMIT or bottom > -LLR_LIMIT:
        env.error(f"the model's LLRs span {bottom} to {top}, which does not reach -{LLR_LIMIT} and {LLR_LIMIT}")
    await finish(env, traffic, run_cycles(traffic, env))
    env.check(final=True)


# pytest entry points
TESTS = ["apb_port_bits", "axi_layouts_and_strobes", "longest_bursts", "full_scale_samples"]

test_ports, test_ports_lean = top_entries("test_ports", TESTS)
