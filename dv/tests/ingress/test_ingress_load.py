"""fol_ingress at the full sample rate: channel resets in groups, and bursts on the stream."""

import random
from pathlib import Path

import cocotb
import pytest

from common import runner
from tests.ingress.fol_types import NUM_CH
from tests.ingress.test_ingress import SLOT, SWEEP, start

SAMPLE_CYCLES = 25
FRAME_CYCLES = NUM_CH * SAMPLE_CYCLES
# A request raised in cycle t takes part in picks from cycle t + 2 on
SEEN_AFTER = 2
# The pick of a token is made in cycle 1 of its slot, 18 cycles before the edge
PICK_BEFORE_EDGE = SLOT - 2
# Reset pick latency bounds of the intake specification (Reset requests), in
# cycles from the request: every channel live at 12.8 MS/s in channel order,
# and any stream within the pacing rule
LATENCY_LIVE = 3_300
LATENCY_PACED = 16_200
# Write-back of the last of 128 resets requested under quiesce, in cycles from the request, by front-end stages
QUIESCE_WRITE_BACK = {5: 2_680, 4: 2_660}


def carries_reset(tok):
    return tok["is_reset"] or tok.get("reset_ahead", 0)


def carries_sample(tok):
    return not tok["is_reset"]


class LoadWatch:
    """Record what is sent, what comes out and what is counted as dropped."""

    def __init__(self, bench):
        self.bench = bench
        self.sent = {ch: [] for ch in range(NUM_CH)}
        self.issued = {ch: [] for ch in range(NUM_CH)}
        self.dropped = []
        self.requests = []
        self.worst_latency = 0
        # Sample tokens picked while a reset token of their channel is in flight, by distance in slots
        self.behind = {}
        check_token = bench.check_token
        check_events = bench.check_events

        def token_hook(cycle, want):
            check_token(cycle, want)
            if want["valid"]:
                self.issued[want["ch"]].append((self.offset + cycle, dict(want)))

        def events_hook(cycle, want):
            check_events(cycle, want)
            if int(bench.dut.o_evt_overflow.value):
                self.dropped.append((self.offset + cycle, int(bench.dut.o_evt_overflow_ch.value)))

        bench.check_token = token_hook
        bench.check_events = events_hook
        self.offset = 0

    def check_drops(self, reset_mask, label):
        live = [(cycle, ch) for cycle, ch in self.dropped if not (reset_mask >> ch) & 1]
        self.bench.dut._log.info("%s: %d samples dropped, %d of them on channels not reset", label,
                                 len(self.dropped), len(live))
        assert not live, f"{label}: samples of channels not reset were dropped: {sorted({ch for _, ch in live})}"
        assert not self.dropped, f"{label}: samples of reset channels were dropped: {self.dropped[:8]}"

    def check_samples(self, label):
        for ch in range(NUM_CH):
            got = [(tok["re"] & 0xFFF, tok["im"] & 0xFFF) for _, tok in self.issued[ch] if carries_sample(tok)]
            want = [(re & 0xFFF, im & 0xFFF) for re, im in self.sent[ch]]
            assert got == want[:len(got)], f"{label}: channel {ch} samples out of order or changed"
            # The last few samples may still sit in the FIFO when the run ends
            assert len(want) - len(got) <= 1, f"{label}: channel {ch} issued {len(got)} of {len(want)} samples"

    def check_resets(self, label, bound):
        for cycle, mask in self.requests:
            for ch in range(NUM_CH):
                if not (mask >> ch) & 1:
                    continue
                # A request merged into a set bit in cycle 0 is served by the pick of cycle 1
                resets = [edge for edge, tok in self.issued[ch]
                          if carries_reset(tok) and edge - PICK_BEFORE_EDGE > cycle]
                assert resets, f"{label}: channel {ch} got no reset for the request of cycle {cycle}"
                first = resets[0]
                latency = first - PICK_BEFORE_EDGE - cycle
                self.worst_latency = max(self.worst_latency, latency)
                assert latency <= bound, (f"{label}: channel {ch} reset picked {latency} cycles after the request "
                                          f"of cycle {cycle}, bound {bound}")
                early = [edge for edge, tok in self.issued[ch]
                         if carries_sample(tok) and edge - PICK_BEFORE_EDGE >= cycle + SEEN_AFTER and edge < first]
                assert not early, (f"{label}: channel {ch} issued a sample at cycle {early[0]} ahead of its "
                                   f"reset at cycle {first} (request in cycle {cycle})")
        self.bench.dut._log.info("%s: worst reset pick latency %d cycles, bound %d", label, self.worst_latency, bound)

    def count_behind(self, label):
        """Count samples picked while their channel's reset token is still in flight."""
        flight = self.bench.fe_stages * SLOT
        for ch in range(NUM_CH):
            reset_edges = [edge for edge, tok in self.issued[ch] if tok["is_reset"]]
            for edge, tok in self.issued[ch]:
                if tok["is_reset"]:
                    continue
                distances = [edge - reset_edge for reset_edge in reset_edges if 0 < edge - reset_edge <= flight]
                if distances:
                    slots = min(distances) // SLOT
                    self.behind[slots] = self.behind.get(slots, 0) + 1
        self.bench.dut._log.info("%s: samples behind a reset token in flight, by slots: %s", label,
                                 dict(sorted(self.behind.items())))


def even_stream(rng, watch, phase):
    """One sample every 25 cycles, channels in channelizer order."""
    count = [0]

    def sample(cycle):
        if cycle < SWEEP + phase or (cycle - SWEEP - phase) % SAMPLE_CYCLES:
            return None
        ch = count[0] % NUM_CH
        count[0] += 1
        transfer = (ch, rng.randrange(-2048, 2048), rng.randrange(-2048, 2048))
        watch.sent[ch].append(transfer[1:])
        return transfer

    return sample


async def reset_group_under_load(dut, mask, seed):
    """Raise one CH_RESET request for mask at several stream and slot phases."""
    bench = await start(dut, seed, 400_000)
    rng = random.Random(seed)
    watch = LoadWatch(bench)
    stream = even_stream(rng, watch, phase=7)
    # Stream position (channel) and slot phase of each request
    writes = [(0, 3), (12, 11), (31, 19), (45, 0), (97, 6), (127, 14)]
    times = []
    start_cycle = SWEEP + 2 * FRAME_CYCLES
    for index, (position, slot_phase) in enumerate(writes):
        base = start_cycle + index * 3 * FRAME_CYCLES + position * SAMPLE_CYCLES
        times.append(base + slot_phase)
    end = times[-1] + 3 * FRAME_CYCLES

    def traffic(cycle):
        transfer = stream(cycle)
        if cycle in times:
            watch.requests.append((cycle, mask))
            dut._log.info("cycle %d: reset request for %d channels", cycle, bin(mask).count("1"))
            return transfer, mask
        return transfer, 0

    await bench.run(end, traffic)
    label = f"{bin(mask).count('1')} channels"
    dut._log.info("%s: %s", label, bench.stats)
    watch.check_drops(mask, label)
    watch.check_resets(label, LATENCY_LIVE)
    watch.check_samples(label)


@cocotb.test()
async def reset_32_under_load(dut):
    """One CH_RESET word (channels 0 to 31) at 12.8 MS/s."""
    await reset_group_under_load(dut, (1 << 32) - 1, 31)


@cocotb.test()
async def reset_64_under_load(dut):
    """Two CH_RESET words (channels 0 to 63) at 12.8 MS/s."""
    await reset_group_under_load(dut, (1 << 64) - 1, 32)


@cocotb.test()
async def reset_128_under_load(dut):
    """Every channel reset at once at 12.8 MS/s."""
    await reset_group_under_load(dut, (1 << NUM_CH) - 1, 33)


@cocotb.test()
async def reset_upper_half_under_load(dut):
    """Channels 64 to 127, so the round-robin pointer starts away from the group."""
    await reset_group_under_load(dut, ((1 << 64) - 1) << 64, 34)


async def restart_group(dut, mask, seed, group, closest=None, lengths=(0, 450, 2000, 3300, 5400, 7600), phase=0,
                        behind=True):
    """Disable a group with its reset requests, keep it silent, then enable it again.

    Each change of an enable bit raises the channel's reset request, as fol_regs
    does. The stream runs in groups of back-to-back samples at the average rate.
    """
    bench = await start(dut, seed, 600_000)
    rng = random.Random(seed)
    watch = LoadWatch(bench)
    silent = [None]
    count = [0]
    period = group * SAMPLE_CYCLES
    first = SWEEP + 9
    # Silences of the group, as (start, length)
    windows = []
    begin = SWEEP + FRAME_CYCLES + phase
    for length in lengths:
        windows.append((begin, length))
        begin += length + 2 * FRAME_CYCLES
    end = begin + FRAME_CYCLES
    edges = {}
    for start_cycle, length in windows:
        edges[start_cycle] = "off"
        edges[start_cycle + length + 1] = "on"

    def traffic(cycle):
        request = 0
        if cycle in edges:
            request = mask
            watch.requests.append((cycle, mask))
            if edges[cycle] == "off":
                bench.cfg["ch_enable"] &= ~mask
                silent[0] = mask
            else:
                bench.cfg["ch_enable"] |= mask
                silent[0] = None
        if cycle < first or (cycle - first) % period >= group:
            return None, request
        ch = count[0] % NUM_CH
        count[0] += 1
        if silent[0] is not None and (silent[0] >> ch) & 1:
            return None, request
        transfer = (ch, rng.randrange(-2048, 2048), rng.randrange(-2048, 2048))
        watch.sent[ch].append(transfer[1:])
        return transfer, request

    await bench.run(end, traffic)
    label = f"restart of {bin(mask).count('1')} channels in groups of {group}"
    dut._log.info("%s: %s", label, bench.stats)
    watch.check_drops(0, label)
    watch.check_resets(label, LATENCY_PACED)
    watch.check_samples(label)
    watch.count_behind(label)
    if behind:
        assert watch.behind, f"{label}: no sample followed its channel's reset token in flight"
    if closest is not None:
        assert min(watch.behind) <= closest, f"{label}: no sample within {closest} slots of its reset token"
    return watch


@cocotb.test()
async def restart_group_after_enable(dut):
    """Channels 0 to 63 disabled and enabled again at 12.8 MS/s, evenly spaced."""
    await restart_group(dut, (1 << 64) - 1, 35, 1, closest=1)


@cocotb.test()
async def restart_all_in_groups(dut):
    """Every channel disabled and enabled again, samples in groups of 16."""
    await restart_group(dut, (1 << NUM_CH) - 1, 36, 16)


@cocotb.test()
async def resets_under_quiesce(dut):
    """Every channel reset under quiesce, so that the resets go one per slot with no sample to carry them."""
    bench = await start(dut, 37, 100_000)
    rng = random.Random(37)
    watch = LoadWatch(bench)
    stream = even_stream(rng, watch, phase=3)
    quiesce = SWEEP + FRAME_CYCLES
    # Request in cycle 0 of a slot, the latest that misses the next pick
    request = quiesce + 25 * SLOT
    end = request + 3 * FRAME_CYCLES

    def traffic(cycle):
        if cycle == quiesce:
            bench.cfg["quiesce"] = 1
            dut._log.info("cycle %d: quiesce", cycle)
        if cycle == request:
            watch.requests.append((cycle, (1 << NUM_CH) - 1))
            dut._log.info("cycle %d: reset request for every channel", cycle)
            return None, (1 << NUM_CH) - 1
        return (stream(cycle) if cycle < quiesce else None), 0

    await bench.run(end, traffic)
    label = "128 channels under quiesce"
    watch.check_resets(label, LATENCY_PACED)
    last_pick = max(edge for ch in range(NUM_CH) for edge, tok in watch.issued[ch] if tok["is_reset"])
    write_back = last_pick + bench.fe_stages * SLOT - request
    dut._log.info("%s: last reset written back %d cycles after the request", label, write_back)
    bound = QUIESCE_WRITE_BACK[bench.fe_stages]
    assert write_back <= bound, f"{label}: last reset written back after {write_back} cycles, bound {bound}"


@cocotb.test()
async def restart_merged_in_cycle_0(dut):
    """Every channel disabled in cycle 19 and enabled in cycle 0, so the pick of cycle 1 serves both requests."""
    watch = await restart_group(dut, (1 << NUM_CH) - 1, 38, 1, lengths=(0,), phase=SLOT - 1, behind=False)
    on = watch.requests[1][0]
    served = [ch for ch in range(NUM_CH)
              for edge, tok in watch.issued[ch] if carries_reset(tok) and edge - PICK_BEFORE_EDGE == on + 1]
    dut._log.info("request of cycle %d merged and served in cycle %d for channel %s", on, on + 1, served)
    assert served, f"no reset picked in cycle {on + 1}, the cycle after the merged request"


def scheduled_stream(rng, watch, cycles):
    """Samples at the given cycles, channels in channelizer order."""
    order = {cycle: index for index, cycle in enumerate(sorted(cycles))}

    def sample(cycle):
        if cycle not in order:
            return None
        ch = order[cycle] % NUM_CH
        transfer = (ch, rng.randrange(-2048, 2048), rng.randrange(-2048, 2048))
        watch.sent[ch].append(transfer[1:])
        return transfer

    return sample


async def paced_run(dut, cycles, seed):
    bench = await start(dut, seed, 200_000)
    watch = LoadWatch(bench)
    stream = scheduled_stream(random.Random(seed), watch, cycles)
    await bench.run(max(cycles) + 40 * SLOT, lambda cycle: (stream(cycle), 0))
    dut._log.info("%d samples sent, %d dropped", len(cycles), len(watch.dropped))
    return watch


# The pick of cycle 1 of every slot, and the start of the first group
FIRST_PICK = SWEEP + 1
FIRST_GROUP = SWEEP + 2


@cocotb.test()
async def pacing_sixteen_back_to_back(dut):
    """Groups of 16 at every slot phase, then 16 ahead of a full-rate stream, drop nothing."""
    cycles = []
    # Space the groups 3 cycles more than the average allows, so they walk through the slot
    for group in range(20):
        begin = FIRST_GROUP + group * (16 * SAMPLE_CYCLES + 3)
        cycles += range(begin, begin + 16)
    begin = cycles[-1] + 16 * SAMPLE_CYCLES + 1
    cycles += range(begin, begin + 16)
    cycles += range(begin + 16 * SAMPLE_CYCLES, begin + 16 * SAMPLE_CYCLES + 300 * SAMPLE_CYCLES, SAMPLE_CYCLES)
    watch = await paced_run(dut, cycles, 40)
    watch.check_drops(0, "groups of 16")
    watch.check_samples("groups of 16")


@cocotb.test()
async def pacing_seventeen_back_to_back(dut):
    """Groups of 17 at the average rate lose the 17th sample when no pick falls inside the group."""
    cycles = []
    want = []
    for group in range(16):
        begin = FIRST_GROUP + group * 17 * SAMPLE_CYCLES
        cycles += range(begin, begin + 17)
        # A pop in the cycle of the 17th transfer does not make room
        if not any((cycle - FIRST_PICK) % SLOT == 0 for cycle in range(begin + 1, begin + 16)):
            want.append((begin + 16 + 1, (group * 17 + 16) % NUM_CH))
    watch = await paced_run(dut, cycles, 60)
    assert len(want) >= 4, "too few groups without a pick"
    assert watch.dropped == want, f"overflow pulses {watch.dropped[:4]}, expected {want[:4]}"
    for ch in range(NUM_CH):
        issued = sum(1 for _, tok in watch.issued[ch] if carries_sample(tok))
        dropped = sum(1 for _, dropped_ch in watch.dropped if dropped_ch == ch)
        assert issued + dropped == len(watch.sent[ch]), f"channel {ch}: samples neither issued nor counted"


SOURCES = ["fol_pkg.sv", "fol_ingress_pkg.sv", "fol_ram_sp.sv", "fol_fifo.sv", "fol_ingress.sv"]


@pytest.mark.parametrize("fe_stages", [5, 4])
def test_ingress_reset_load(fe_stages):
    root = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_ingress",
        sources=[root / name for name in SOURCES],
        test_module="test_ingress_load",
        test_dir=Path(__file__).parent,
        build_name=f"ingress/fe{fe_stages}",
        parameters={"FE_STAGES": fe_stages},
        testcase=["reset_32_under_load", "reset_64_under_load", "reset_128_under_load",
                  "reset_upper_half_under_load", "restart_group_after_enable", "restart_all_in_groups",
                  "restart_merged_in_cycle_0", "resets_under_quiesce"],
    )


@pytest.mark.parametrize("fe_stages", [5, 4])
def test_ingress_pacing(fe_stages):
    root = runner.ROOT / "rtl"
    runner.run(
        toplevel="fol_ingress",
        sources=[root / name for name in SOURCES],
        test_module="test_ingress_load",
        test_dir=Path(__file__).parent,
        build_name=f"ingress/fe{fe_stages}",
        parameters={"FE_STAGES": fe_stages},
        testcase=["pacing_sixteen_back_to_back", "pacing_seventeen_back_to_back"],
    )
