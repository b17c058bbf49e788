"""Top-level tests of AXI error responses on every kind of transfer."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from model import records
from test_top import ACQ_REFILL_GAP, BASE_PROFILE, Traffic, bring_up
from test_resets import collect_errors, drain
from top_env import RESP_DECERR, RESP_SLVERR, cycles_ns, top_entries

FRAME = 200
RESP_NAMES = {RESP_SLVERR: "SLVERR", RESP_DECERR: "DECERR"}


class ErrorPlan:
    """Which transfers fail, found by address, and what the scoreboard must then expect."""

    def __init__(self, env):
        self.env = env
        self.layout = env.layout
        self.read_targets = {}
        self.spill_targets = {}
        self.result_errors = []
        self.hits = []
        self.result_hits = {}
        self.payload_slots = set()
        env.mem.write_error = self.on_write
        env.mem.read_error = self.on_read

    def fail_read(self, address, resp, label):
        self.read_targets[address] = (resp, label)

    def fail_spill(self, address, resp, label):
        self.spill_targets[address] = (resp, label)

    def fail_result(self, area, resp, decoded=None):
        """Fail the next write of an area (payload, status or entry) of a slot not yet hit.

        decoded picks a job with a payload (True), one without (False) or
        either (None). A decoded job writes its payload before its record.
        """
        self.result_errors.append((area, resp, decoded))

    def _area(self, address):
        layout = self.layout
        slots = 1 << layout["comp_log2"]
        for area, base, size in (("payload", layout["payload_base"], records.PAYLOAD_SLOT_BYTES),
                                 ("status", layout["status_base"], records.STATUS_BYTES),
                                 ("entry", layout["comp_base"], records.COMP_BYTES)):
            if base <= address < base + slots * size:
                return area, (address - base) // size
        return None, None

    def on_read(self, address, length):
        target = self.read_targets.get(address)
        if target is None:
            return False
        del self.read_targets[address]
        self.hits.append((target[1], address))
        return target[0]

    def on_write(self, address, length):
        target = self.spill_targets.get(address)
        if target is not None:
            del self.spill_targets[address]
            self.hits.append((target[1], address))
            return target[0]
        area, slot = self._area(address)
        if area is None:
            return False

        # Every beat of a hit record fails, so its burst gets one error response
        key = (area, slot)
        if area == "payload":
            self.payload_slots.add(slot)
        if key in self.result_hits:
            return self.result_hits[key]
        busy = {hit_slot for (_, hit_slot) in self.result_hits}
        for index, (want_area, resp, decoded) in enumerate(self.result_errors):
            if decoded is not None and decoded != (slot in self.payload_slots):
                continue
            if want_area == area and slot not in busy:
                del self.result_errors[index]
                self.result_hits[key] = resp
                self.hits.append((f"{RESP_NAMES[resp]} on the {area} write of slot {slot}", address))
                if area in ("payload", "status"):
                    self.env.scoreboard.write_errors[slot] = area
                return resp
        return False


@cocotb.test()
async def axi_error_responses(dut):
    """SLVERR and DECERR on fetch reads (header and symbol beats), spill writes in mid-burst and of the header,
    and payload, status and completion writes, under random stalls on every channel (R10).

    Every failing transfer is chosen by its address. The bursts that meet a
    read or spill error complete as FETCH_ERROR or SPILL_ERROR with their
    sequence number, and the next burst of the channel decodes bit-exact.
    """
    channels = [4, 20, 36, 52, 68, 84, 100, 116]
    env, cfg = await bring_up(dut, 30, {0: BASE_PROFILE}, channels, frame_cycles=FRAME, backpressure=True)
    plan = ErrorPlan(env)
    collect_errors(env)
    base = env.scoreboard.ring_base
    units = 1 + -(-BASE_PROFILE.num_syms // 32)
    second = 32 * units

    # Read and spill errors on the first burst of some channels and the second of others
    errors = [
        # channel, burst, kind, response, byte offset from the burst's header, what is hit
        (4, 0, "fetch", RESP_SLVERR, 0, "the header beat of a fetch"),
        (20, 0, "fetch", RESP_DECERR, 32 + 64, "a symbol beat of a fetch"),
        (36, 1, "fetch", RESP_DECERR, 0, "the header beat of a fetch"),
        (52, 1, "fetch", RESP_SLVERR, 128 + 8, "a symbol beat of the second fetch burst"),
        (68, 0, "spill", RESP_SLVERR, 32 + 48, "a spill write in mid-burst"),
        (84, 0, "spill", RESP_DECERR, 0, "the header write of a spill"),
        (100, 1, "spill", RESP_DECERR, 32 + 96, "a spill write in mid-burst"),
        (116, 1, "spill", RESP_SLVERR, 0, "the header write of a spill"),
    ]
    failing = {}
    for ch, index, kind, resp, offset, what in errors:
        address = base(ch) + index * second + offset
        label = f"{RESP_NAMES[resp]} on {what} (ch {ch}, burst {index})"
        if kind == "fetch":
            plan.fail_read(address, resp, label)
            failing[(ch, index)] = records.STATUS_FETCH_ERROR
        else:
            plan.fail_spill(address, resp, label)
            failing[(ch, index)] = records.STATUS_SPILL_ERROR

    # Result write errors on whichever jobs reach those writes first
    plan.fail_result("payload", RESP_SLVERR)
    plan.fail_result("payload", RESP_DECERR)
    plan.fail_result("status", RESP_SLVERR, decoded=False)
    plan.fail_result("status", RESP_DECERR, decoded=True)
    plan.fail_result("entry", RESP_SLVERR, decoded=False)
    plan.fail_result("entry", RESP_DECERR, decoded=True)

    traffic = Traffic(env, 30)
    for ch in channels:
        for index in range(2):
            status = failing.get((ch, index))
            traffic.add(ch, BASE_PROFILE, gap=(ACQ_REFILL_GAP, ACQ_REFILL_GAP + 40.0), status=status,
                        require=None if status is not None else records.STATUS_OK)
    traffic.start(cfg)
    await drain(env, max(traffic.sample_count(ch) for ch in channels) * FRAME + 400_000)
    traffic.finish()

    # Every planned error must have been injected
    for label, address in plan.hits:
        dut._log.info("injected %s at %#x", label, address)
    missed = [label for _, label in list(plan.read_targets.values()) + list(plan.spill_targets.values())]
    missed += [f"{RESP_NAMES[resp]} on a {area} write" for area, resp, _ in plan.result_errors]
    if missed:
        env.error(f"planned errors never met their transfer: {missed}")

    # Check counters, interrupts and OUT_ERR_IDX
    regs = env.regs
    await RisingEdge(dut.clk)
    result_slots = sorted({slot for (_, slot) in plan.result_hits})
    # Every spilled burst completes, errors included, so the model's spills give the completion count
    sent = 2 * len(channels)
    spilled = sum(len(traffic.jobs[ch]) for ch in channels)
    if spilled != sent:
        env.error(f"the front-end model spills {spilled} bursts where {sent} were sent")
    want = {"FETCH_ERR": 4, "SPILL_ERR": 4, "OUT_ERR": len(result_slots), "JOB_DONE": spilled}
    for name, value in want.items():
        seen = await regs.counter(name)
        dut._log.info("CNT_%s %d, expected %d", name, seen, value)
        if seen != value:
            env.error(f"CNT_{name} is {seen}, expected {value}")
    index = await regs.read("OUT_ERR_IDX")
    dut._log.info("OUT_ERR_IDX %d, result errors in slots %s", index, result_slots)
    if result_slots and index != result_slots[-1]:
        env.error(f"OUT_ERR_IDX is {index}, the latest job with a result write error is {result_slots[-1]}")
    status = await regs.read("INT_STATUS")
    for name in ("FETCH_ERR", "SPILL_ERR", "OUT_ERR", "JOB_DONE"):
        if not status & regs.const(f"INT_{name}"):
            env.error(f"INT_STATUS.{name} is clear, INT_STATUS {status:#x}")
    if dut.irq.value != 1:
        env.error("o_irq is low with INT_STATUS and INT_ENABLE set")

    # Report the sequence numbers of the jobs that were not decoded; the scoreboard compares them
    for ch in channels:
        for job in traffic.jobs[ch]:
            if job.status is not None and job.result is not None:
                want_seq = records.parse_header(bytes(job.spill[0]))["seq"] if job.spill else None
                dut._log.info("ch %d: %s with sequence number %d (header %s)", ch,
                              records.STATUS_NAMES[job.status], job.result["seq"], want_seq)

    # Clear the interrupt sources
    await regs.write("INT_STATUS", regs.const("INT_ALL"))
    await Timer(cycles_ns(4), "ns")
    status = await regs.read("INT_STATUS")
    if status or dut.irq.value != 0:
        env.error(f"INT_STATUS {status:#x} and o_irq {dut.irq.value} after clearing every source")
    env.check(final=True)


# pytest entry points
TESTS = ["axi_error_responses"]


test_axi_errors, test_axi_errors_lean = top_entries("test_axi_errors", TESTS)
