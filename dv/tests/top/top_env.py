"""Top-level testbench environment."""

import logging
import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, First, ReadOnly, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiRam

from common import runner
from model import records

# Simulation time is only a cycle count; the clock period has no meaning here.
CLK_PERIOD_NS = 4
NUM_CH = 128
SAMPLE_CYCLES = 25
INIT_CYCLES = 128
PAGE = 4096
MEM_SIZE = 1 << 24
PAYLOAD_FILL = 0xA5
RESP_SLVERR = 2
RESP_DECERR = 3

# Soonest write response after the address handshake, in the model's fixed latency mode
RESPONSE_AFTER_ADDRESS = 2

# Start of an error that the model's own outcome gives, not the design
STIMULUS = "stimulus: "
ModelOutcomeMiss = runner.ModelOutcomeMiss


class WatchdogExpired(AssertionError):
    pass


def cycles_ns(cycles):
    return cycles * CLK_PERIOD_NS


def now_cycles():
    return int(get_sim_time("ns")) // CLK_PERIOD_NS


class Watchdog:
    """Fails the test when the cycle count passes the armed deadline."""

    def __init__(self, env, cycles, poll_cycles=10_000):
        self.env = env
        self.deadline = now_cycles() + cycles
        self.poll_cycles = poll_cycles
        cocotb.start_soon(self._run())

    def arm(self, cycles):
        self.deadline = now_cycles() + cycles

    async def _run(self):
        while True:
            await Timer(cycles_ns(self.poll_cycles), "ns")
            if now_cycles() > self.deadline:
                raise WatchdogExpired(f"watchdog expired at cycle {now_cycles()} ({self.env.summary()})")


class ChannelizerSource:
    """AXI4-Stream source that interleaves channels like the channelizer.

    In the default cadence each active channel gets one sample per frame of
    128 slots of 25 cycles, in slot c for channel c, which is the real rate of
    100 kS/s per channel against a 320 MHz clock. A shorter frame runs the
    active channels faster than real time. It must stay well above the
    front end's pipeline residency per channel (six stages of 20 cycles),
    otherwise the intake holds samples back and counts overflows. A packed
    frame spreads the active channels evenly over the frame, or step_cycles
    apart from its start when that is given.
    """

    def __init__(self, dut, frame_cycles=NUM_CH * SAMPLE_CYCLES, packed=False, step_cycles=None):
        self.dut = dut
        self.frame_cycles = frame_cycles
        self.packed = packed
        self.step_cycles = step_cycles
        self.queues = {}
        self.sent = {}
        self.stall_cycles = 0
        self.dropped_in_reset = 0
        self.taken_at = {}
        self.taken = Event()
        self.ignored_bits = None
        self.log = logging.getLogger("cocotb.axis")
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0
        self._task = None

    def add(self, ch, i_samples, q_samples):
        queue = self.queues.setdefault(ch, deque())
        for i, q in zip(i_samples, q_samples):
            queue.append((int(i), int(q)))
        self.sent.setdefault(ch, 0)

    def pending(self):
        return sum(len(q) for q in self.queues.values())

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None
        self.dut.s_axis_tvalid.value = 0

    def _slots(self):
        channels = sorted(self.queues)
        if self.packed:
            step = self.step_cycles or self.frame_cycles // max(1, len(channels))
            return [(ch, index * step) for index, ch in enumerate(channels)]
        return [(ch, ch * self.frame_cycles // NUM_CH) for ch in channels]

    async def _wait_cycles(self, cycles):
        if cycles > 1:
            await Timer(cycles_ns(cycles - 1) - CLK_PERIOD_NS // 2, "ns")
        await RisingEdge(self.dut.clk)

    async def _run(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        frame_start = 0
        now = 0
        while True:
            # Walk one frame of slots
            for ch, offset in self._slots():
                target = frame_start + offset
                if target > now:
                    await self._wait_cycles(target - now)
                    now = target
                queue = self.queues.get(ch)
                if not queue:
                    continue
                i, q = queue.popleft()
                word = (i & 0xFFF) | ((q & 0xFFF) << 16)
                if self.ignored_bits is not None:
                    word |= self.ignored_bits() & 0xF000F000
                dut.s_axis_tdata.value = word
                dut.s_axis_tuser.value = ch
                dut.s_axis_tvalid.value = 1

                # Hold the sample until it is taken
                while True:
                    await ReadOnly()
                    taken = dut.s_axis_tready.value == 1
                    await RisingEdge(dut.clk)
                    now += 1
                    if taken:
                        break
                    self.stall_cycles += 1
                dut.s_axis_tvalid.value = 0
                self.sent[ch] += 1
                self.taken_at[ch] = now_cycles()
                self.taken.set()
            frame_start += self.frame_cycles
            if now > frame_start:
                frame_start = now
            if not self.pending():
                await self._wait_cycles(max(1, frame_start - now))
                now = frame_start


class ApbDriver:
    """ApbMaster that sleeps between accesses.

    The master polls the clock in every idle cycle, which would dominate the
    simulation time of long tests, so its loop is stopped whenever no access
    is pending and restarted for the next one.
    """

    def __init__(self, dut):
        self.clock = dut.clk
        self.master = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.master.return_int = True
        self.users = 0
        self.running = True
        self.idle = Event()
        cocotb.start_soon(self._park())

    async def _park(self):
        await RisingEdge(self.clock)
        await RisingEdge(self.clock)
        if self.users == 0 and self.running:
            # A park left over from an earlier access can land in the last
            # cycle of a later one, before the master deasserts PSEL, so
            # deassert it here too.
            self.master._run_coroutine_obj.cancel()
            self.master.bus.psel.value = 0
            self.master.bus.penable.value = 0
            self.running = False
            self.idle.set()

    async def _access(self, coroutine):
        self.users += 1
        self.idle.clear()
        if not self.running:
            self.master._restart()
            self.running = True
        try:
            return await coroutine
        finally:
            self.users -= 1
            if self.users == 0:
                cocotb.start_soon(self._park())

    async def write(self, address, value):
        return await self._access(self.master.write(address, value))

    async def read(self, address):
        return await self._access(self.master.read(address))

    async def wait(self):
        """Wait until no access is pending and the bus is back at rest."""
        while self.users or self.running:
            await self.idle.wait()


class MemoryModel:
    """AXI memory with random stalls, a fixed write response latency and injected SLVERR responses."""

    CHANNELS = ("aw", "w", "b", "ar", "r")

    def __init__(self, dut, size=MEM_SIZE, follow_reset=True):
        self.dut = dut
        self.follow_reset = follow_reset
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.ram = AxiRam(bus, dut.clk, dut.rst_n if follow_reset else None, reset_active_level=False, size=size)
        for interface in (self.ram.write_if, self.ram.read_if):
            interface.log.setLevel(logging.WARNING)
        self.write_error = None
        self.read_error = None
        self.write_listeners = []
        self.read_listeners = []
        self.writes = 0
        self.reads = 0
        self.injected = []
        self.failures = []
        self.error_listeners = []
        self._decerr = {"b": False, "r": False}

        write_plain = self.ram.write_if._write
        read_plain = self.ram.read_if._read

        async def write_hook(address, data):
            self.writes += 1
            verdict = self.write_error is not None and self.write_error(address, len(data))
            if verdict:
                self.injected.append(("write", address, len(data)))
                self._decerr["b"] |= verdict == RESP_DECERR
                for listener in self.error_listeners:
                    self._call(listener, address, bytes(data))
                raise IOError(f"injected write error at {address:#x}")
            await write_plain(address, data)
            for listener in self.write_listeners:
                self._call(listener, address, bytes(data))

        async def read_hook(address, length):
            self.reads += 1
            for listener in self.read_listeners:
                self._call(listener, address, length)
            verdict = self.read_error is not None and self.read_error(address, length)
            if verdict:
                self.injected.append(("read", address, length))
                self._decerr["r"] = verdict == RESP_DECERR
                raise IOError(f"injected read error at {address:#x}")
            return await read_plain(address, length)

        self.ram.write_if._write = write_hook
        self.ram.read_if._read = read_hook

        # Hold write responses below the DECERR rewrite, which must see each response when the RAM sends it
        self.response_latency = None
        self._addresses = deque()
        self._last_beats = deque()
        self._responses = deque()
        self._response_added = Event()
        self._release_task = None
        b_channel = self.ram.write_if.b_channel
        self._send_response_now = b_channel.send
        b_channel.send = self._send_response
        self._answer_decerr(b_channel, "b", "bresp")
        self._answer_decerr(self.ram.read_if.r_channel, "r", "rresp")

    def _answer_decerr(self, channel, key, field):
        """Turn the model's SLVERR into DECERR where an error hook returned RESP_DECERR."""
        send_plain = channel.send

        async def send(transaction):
            if self._decerr[key] and int(getattr(transaction, field)) == RESP_SLVERR:
                setattr(transaction, field, RESP_DECERR)
            self._decerr[key] = False
            await send_plain(transaction)

        channel.send = send

    def _call(self, listener, *args):
        """Run a listener; an exception in it must never turn into an SLVERR."""
        try:
            listener(*args)
        except Exception as exc:
            self.failures.append(f"{type(exc).__name__}: {exc}")
            logging.getLogger("cocotb.memory").exception("listener failed")

    def read(self, address, length):
        return bytes(self.ram.read(address % self.ram.size, length))

    def write(self, address, data):
        self.ram.write(address % self.ram.size, bytes(data))

    def set_backpressure(self, seed, ready_probability=0.6, channels=CHANNELS):
        """Stall the named channels of the memory model at random (all by default)."""
        def pattern(rng):
            while True:
                yield rng.random() > ready_probability

        ports = [
            self.ram.write_if.aw_channel,
            self.ram.write_if.w_channel,
            self.ram.write_if.b_channel,
            self.ram.read_if.ar_channel,
            self.ram.read_if.r_channel,
        ]
        for index, (name, channel) in enumerate(zip(self.CHANNELS, ports)):
            if name in channels:
                channel.set_pause_generator(pattern(random.Random(seed * 16 + index)))

    def set_response_latency(self, cycles):
        """Offer each write response exactly `cycles` cycles after the last data beat of its write.

        A response whose address is taken late comes two cycles after the
        address handshake instead, the soonest the model can answer it.
        Responses keep the order of the writes, and one that finds the
        previous response still waiting for BREADY follows it in the next
        cycle. Write addresses and data are taken as before while responses
        wait. Set it before the first write.
        """
        self.response_latency = cycles
        if self._release_task is None:
            dut = self.dut
            cocotb.start_soon(self._watch_writes(dut.m_axi_awvalid, dut.m_axi_awready, None, self._addresses))
            cocotb.start_soon(self._watch_writes(dut.m_axi_wvalid, dut.m_axi_wready, dut.m_axi_wlast,
                                                 self._last_beats))
            if self.follow_reset:
                cocotb.start_soon(self._forget_writes())
            self._release_task = cocotb.start_soon(self._release_responses())

    async def _watch_writes(self, valid, ready, last, cycles):
        """Record the cycle of every handshake, or of every last beat when `last` is given."""
        dut = self.dut
        while True:
            if valid.value != 1:
                await RisingEdge(valid)
            await ReadOnly()
            if valid.value == 1 and ready.value == 1:
                if dut.rst_n.value == 1 and (last is None or last.value == 1):
                    cycles.append(now_cycles())
            elif valid.value == 1:
                await request_change((valid, ready, dut.rst_n))
                continue
            await RisingEdge(dut.clk)

    async def _forget_writes(self):
        """Drop the responses of writes that a reset abandoned."""
        while True:
            await FallingEdge(self.dut.rst_n)
            for queue in (self._addresses, self._last_beats, self._responses):
                queue.clear()

    async def _send_response(self, transaction):
        if self.response_latency is None:
            await self._send_response_now(transaction)
            return
        if not self._addresses or not self._last_beats:
            self.failures.append("write response with no address or last data beat seen on the port")
            await self._send_response_now(transaction)
            return
        last, address = self._last_beats.popleft(), self._addresses.popleft()
        due = max(last + self.response_latency, address + RESPONSE_AFTER_ADDRESS)
        self._responses.append((due, transaction))
        self._response_added.set()

    async def _release_responses(self):
        while True:
            while not self._responses:
                self._response_added.clear()
                await self._response_added.wait()
            due, transaction = self._responses[0]

            # Queue the response half a cycle before the edge at which the source drives BVALID
            wait_ns = cycles_ns(due - 1) + CLK_PERIOD_NS // 2 - int(get_sim_time("ns"))
            if wait_ns > 0:
                await Timer(wait_ns, "ns")
            if not self._responses or self._responses[0][1] is not transaction:
                continue
            self._responses.popleft()
            await self._send_response_now(transaction)

    def clear_backpressure(self):
        """Stop every stall of the memory model."""
        for channel in (self.ram.write_if.aw_channel, self.ram.write_if.w_channel, self.ram.write_if.b_channel,
                        self.ram.read_if.ar_channel, self.ram.read_if.r_channel):
            channel.set_pause_generator(None)
            channel.pause = False

    def set_edge_stalls(self, address_wait=3):
        """Take every write as late as a bound of n + address_wait cycles for n beats allows.

        AWREADY is low in the first address_wait cycles in which each address
        is offered and high in the next. WREADY is high from the cycle after
        that for the write's data, so the last of n beats is taken n +
        address_wait cycles after the address was first offered when the
        manager sends its beats without a gap. Data offered ahead of its
        address waits the same way. The pattern replaces the ready logic of
        the RAM model's AW and W sinks for the rest of the test, including
        any stall set by set_backpressure.
        """
        async def parked():
            await Event().wait()

        for channel in (self.ram.write_if.aw_channel, self.ram.write_if.w_channel):
            channel.set_pause_generator(None)
            if channel._run_cr is not None:
                channel._run_cr.kill()
                channel._run_cr = None

            # A reset restarts the sink's own loop, so park it for good
            channel._run = parked
        cocotb.start_soon(self._run_edge_stalls(address_wait))

    async def _run_edge_stalls(self, address_wait):
        dut = self.dut
        aw_sink = self.ram.write_if.aw_channel
        w_sink = self.ram.write_if.w_channel
        aw_ready = w_ready = 0
        offered = None
        data_from = deque()
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        while True:
            await ReadOnly()
            cycle = now_cycles()

            # Hold both readies low through a reset
            if self.follow_reset and dut.rst_n.value != 1:
                offered = None
                data_from.clear()
                await RisingEdge(dut.clk)
                aw_ready = w_ready = 0
                dut.m_axi_awready.value = 0
                dut.m_axi_wready.value = 0
                if dut.rst_n.value != 1:
                    await RisingEdge(dut.rst_n)
                continue

            # Sample the transfers of this cycle
            taken = []
            aw_valid = dut.m_axi_awvalid.value == 1
            if aw_valid and aw_ready:
                taken.append((aw_sink, self._sample(aw_sink)))
                offered = None
            elif aw_valid and offered is None:
                offered = cycle
                data_from.append(cycle + address_wait + 1)
            if dut.m_axi_wvalid.value == 1 and w_ready:
                if dut.m_axi_wlast.value == 1 and data_from:
                    data_from.popleft()
                taken.append((w_sink, self._sample(w_sink)))

            # Sleep until the next address while nothing is due
            if offered is None and not data_from and not aw_ready and not w_ready:
                await First(RisingEdge(dut.m_axi_awvalid), FallingEdge(dut.rst_n))
                continue

            # Drive the readies of the next cycle
            next_aw = int(offered is not None and cycle + 1 >= offered + address_wait)
            next_w = int(bool(data_from) and cycle + 1 >= data_from[0])
            await RisingEdge(dut.clk)
            if next_aw != aw_ready:
                dut.m_axi_awready.value = aw_ready = next_aw
            if next_w != w_ready:
                dut.m_axi_wready.value = w_ready = next_w

            # Hand the transfers to the RAM model only now, because its listeners may drive signals
            for sink, transaction in taken:
                sink.queue.put_nowait(transaction)
                sink.active_event.set()

    @staticmethod
    def _sample(sink):
        transaction = sink._transaction_obj()
        sink.bus.sample(transaction)
        return transaction


async def request_change(signals):
    """Wait until one of a waiting request's signals changes.

    A request that waits for READY repeats the same values in every cycle,
    so the monitors check it again only when a value changes. Sampling it in
    every cycle cost several times the simulation itself in tests that hold
    a channel for a long time.
    """
    await First(*(ValueChange(signal) for signal in signals))


class AxiRulesMonitor:
    """Checks every address the manager offers: 4 KB, INCR, 8-byte beats."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.bursts = {"aw": 0, "ar": 0}
        self.read_listeners = []
        for prefix in ("aw", "ar"):
            cocotb.start_soon(self._watch(prefix))

    async def _watch(self, prefix):
        dut = self.dut
        valid = getattr(dut, f"m_axi_{prefix}valid")
        ready = getattr(dut, f"m_axi_{prefix}ready")
        addr = getattr(dut, f"m_axi_{prefix}addr")
        length = getattr(dut, f"m_axi_{prefix}len")
        size = getattr(dut, f"m_axi_{prefix}size")
        burst = getattr(dut, f"m_axi_{prefix}burst")
        cache = getattr(dut, f"m_axi_{prefix}cache")
        prot = getattr(dut, f"m_axi_{prefix}prot")
        request = (valid, ready, addr, length, size, burst, cache, prot, dut.rst_n)
        while True:
            if valid.value != 1:
                await RisingEdge(valid)
            await ReadOnly()
            taken = False
            if valid.value == 1 and dut.rst_n.value == 1:
                if not addr.value.is_resolvable or not length.value.is_resolvable:
                    self.env.error(f"{prefix}: X on address or length while valid")
                else:
                    start = int(addr.value)
                    beats = int(length.value) + 1
                    if (start & (PAGE - 1)) + 8 * beats > PAGE:
                        self.env.error(f"{prefix}: burst at {start:#x} of {beats} beats crosses 4 KB")
                    if start & 7:
                        self.env.error(f"{prefix}: unaligned address {start:#x}")
                    if size.value != 3 or burst.value != 1:
                        self.env.error(f"{prefix}: size {size.value} burst {burst.value}, expected 3 and INCR")
                    if cache.value != 0b0011 or prot.value != 0:
                        self.env.error(f"{prefix}: cache {cache.value} prot {prot.value}, expected 0011 and 000")
                if ready.value == 1:
                    taken = True
                    self.bursts[prefix] += 1
                    if prefix == "ar" and addr.value.is_resolvable:
                        for listener in self.read_listeners:
                            try:
                                listener(int(addr.value))
                            except Exception as exc:
                                self.env.error(f"read listener failed: {type(exc).__name__}: {exc}")

            # Sleep while the request waits
            if valid.value == 1 and not taken:
                await request_change(request)
                continue
            await RisingEdge(dut.clk)


class AxiPortMonitor:
    """Counts the handshakes of every AXI channel.

    It fails the test when a write response or a read beat arrives that no
    request is waiting for, and when a ready or valid of the manager is high
    while i_rst_n is low. Listeners see each handshake as it happens, and
    offer listeners the first cycle of each transfer with its valid high. Each
    channel is sampled only while its valid is high and, while a request
    waits, only when it changes. The reset checks run only while i_rst_n is
    low, to keep long tests fast.
    """

    CHANNELS = ("aw", "w", "b", "ar", "r")

    def __init__(self, env):
        self.env = env
        self.listeners = {name: [] for name in self.CHANNELS}
        self.offer_listeners = {name: [] for name in self.CHANNELS}
        self.clear()
        dut = env.dut
        for name in self.CHANNELS:
            cocotb.start_soon(self._watch(name, getattr(dut, f"m_axi_{name}valid"), getattr(dut, f"m_axi_{name}ready")))
        cocotb.start_soon(self._watch_reset())

    def clear(self):
        self.count = {name: 0 for name in self.CHANNELS}
        self.read_beats = 0

    def outstanding(self):
        """Writes without a response and read beats still to come."""
        return self.count["aw"] - self.count["b"], self.read_beats - self.count["r"]

    async def _watch(self, name, valid, ready):
        dut = self.env.dut
        waiting = False
        while True:
            if valid.value != 1:
                waiting = False
                await RisingEdge(valid)
            await ReadOnly()
            if valid.value == 1 and dut.rst_n.value == 1 and not waiting:
                for listener in self.offer_listeners[name]:
                    self._call(name, listener)
            if valid.value == 1 and ready.value == 1 and dut.rst_n.value == 1:
                waiting = False
                self._handshake(name)
            elif valid.value == 1:
                waiting = True
                await request_change((valid, ready, dut.rst_n))
                continue
            await RisingEdge(dut.clk)

    def _call(self, name, listener, *info):
        try:
            listener(*info)
        except Exception as exc:
            self.env.error(f"{name} listener failed: {type(exc).__name__}: {exc}")

    def _handshake(self, name):
        dut = self.env.dut
        self.count[name] += 1
        if name == "ar":
            self.read_beats += int(dut.m_axi_arlen.value) + 1
            info = (int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value) + 1)
        elif name == "aw":
            info = (int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1)
        elif name == "b":
            info = (int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value))
            if self.count["b"] > self.count["aw"]:
                self.env.error(f"write response {self.count['b']} taken with no write outstanding")
        elif name == "r":
            info = (int(dut.m_axi_rresp.value), int(dut.m_axi_rlast.value))
            if self.count["r"] > self.read_beats:
                self.env.error(f"read beat {self.count['r']} taken with no read outstanding")
        else:
            info = (int(dut.m_axi_wlast.value),)
        for listener in self.listeners[name]:
            self._call(name, listener, *info)

    async def _watch_reset(self):
        dut = self.env.dut
        quiet = [dut.s_axis_tready, dut.apb_pready, dut.m_axi_bready, dut.m_axi_rready,
                 dut.m_axi_awvalid, dut.m_axi_wvalid, dut.m_axi_arvalid]
        while True:
            if dut.rst_n.value == 1:
                await FallingEdge(dut.rst_n)
            cycles = 0
            while True:
                await ReadOnly()
                if dut.rst_n.value == 1:
                    break
                # Readies must be low in every reset cycle, valids from the first edge that sampled it
                cycles += 1
                for signal in quiet if cycles > 1 else quiet[:4]:
                    if signal.value != 0:
                        self.env.error(f"{signal._name} is {signal.value} while i_rst_n is low")
                await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)


class ResponseTimer:
    """Times every write response at the ports against the last data beat of its write.

    Write data follows the order of the write addresses and responses come
    back in that order, so the n-th response answers the n-th address and
    the n-th last beat. The timer also counts the cycles that write
    addresses and data beats wait for their ready, and keeps the ID, address,
    length and first offer of every write.
    """

    def __init__(self, monitor):
        self.dut = monitor.env.dut
        self.addresses = deque()
        self.last_beats = deque()
        self.offered = deque()
        self.responses = []
        self.writes = []
        self.last_beat_cycles = []
        self.waits = {"aw": 0, "w": 0}
        self.transfers = {"aw": 0, "w": 0}
        self._offer_cycle = {}
        monitor.listeners["aw"].append(self._on_address)
        monitor.listeners["w"].append(self._on_beat)
        monitor.offer_listeners["b"].append(self._on_response_offer)
        monitor.listeners["b"].append(self._on_response)
        for name in self.waits:
            monitor.offer_listeners[name].append(lambda name=name: self._on_offer(name))
            monitor.listeners[name].append(lambda *info, name=name: self._on_transfer(name))

    def _on_offer(self, name):
        self._offer_cycle[name] = now_cycles()

    def _on_transfer(self, name):
        self.transfers[name] += 1
        self.waits[name] += now_cycles() - self._offer_cycle[name]

    def _on_address(self, address, beats):
        self.addresses.append(now_cycles())
        self.writes.append({"id": int(self.dut.m_axi_awid.value), "address": address, "beats": beats,
                            "offered": self._offer_cycle["aw"], "accepted": now_cycles()})

    def _on_beat(self, last):
        if last:
            self.last_beats.append(now_cycles())
            self.last_beat_cycles.append((self._offer_cycle["w"], now_cycles()))

    def _on_response_offer(self):
        if not self.addresses or not self.last_beats:
            raise AssertionError("write response offered before its write was complete")
        self.offered.append((self.addresses.popleft(), self.last_beats.popleft(), now_cycles()))

    def _on_response(self, bid, bresp):
        self.responses.append(self.offered.popleft() + (now_cycles(),))

    def latencies(self):
        """Cycles from each write's last data beat to the first cycle of its response."""
        return [offered - last for _, last, offered, _ in self.responses]

    def late_addresses(self, latency):
        """Writes whose address handshake came too late for a response `latency` cycles after the last beat."""
        return sum(address + RESPONSE_AFTER_ADDRESS > last + latency for address, last, _, _ in self.responses)

    def acceptance_mismatches(self, address_wait):
        """Writes not taken exactly as MemoryModel.set_edge_stalls(address_wait) gives.

        Each address must be taken address_wait cycles after it was first
        offered. The last of its n beats must be taken n + address_wait
        cycles after that offer, the latest that a bound of n + address_wait
        cycles allows, or in the first cycle it is offered when the manager
        offers it later than that.
        """
        wrong = []
        if len(self.last_beat_cycles) != len(self.writes):
            wrong.append(f"{len(self.writes)} write addresses and {len(self.last_beat_cycles)} last data beats")
        for index, (write, (beat_offered, last)) in enumerate(zip(self.writes, self.last_beat_cycles)):
            edge = write["offered"] + write["beats"] + address_wait
            if write["accepted"] - write["offered"] != address_wait or last != max(edge, beat_offered):
                wrong.append(f"write {index} (ID {write['id']}, {write['address']:#x}, {write['beats']} beats) "
                             f"offered in cycle {write['offered']}: address taken in cycle {write['accepted']}, "
                             f"last beat offered in cycle {beat_offered} and taken in cycle {last}, expected "
                             f"{write['offered'] + address_wait} and {max(edge, beat_offered)}")
        return wrong

    def late_data(self, address_wait):
        """Writes whose last beat the manager offered after the edge of the bound, as (ID, address, cycles late)."""
        late = []
        for write, (beat_offered, _) in zip(self.writes, self.last_beat_cycles):
            over = beat_offered - (write["offered"] + write["beats"] + address_wait)
            if over > 0:
                late.append((write["id"], write["address"], over))
        return late

    def mismatches(self, latency):
        """Responses offered at another cycle than MemoryModel.set_response_latency(latency) gives."""
        wrong = []
        previous = None
        for index, (address, last, offered, taken) in enumerate(self.responses):
            want = max(last + latency, address + RESPONSE_AFTER_ADDRESS)
            if previous is not None:
                want = max(want, previous + 1)
            if offered != want:
                wrong.append(f"response {index}: address in cycle {address}, last beat in cycle {last}, "
                             f"offered in cycle {offered}, expected {want}")
            previous = taken
        return wrong


def spilled_symbols(profile):
    """S of a profile: N data symbols plus one pilot group after every segment but the last."""
    n = 2 * (profile.k + 20)
    return n + (profile.p * ((n - 1) // profile.d) if profile.p else 0)


class Job:
    """One burst the scoreboard waits for, in channel order."""

    def __init__(self, ch, profile, info=None, spill=None, status=None, require=None, stored=True):
        self.ch = ch
        self.profile = profile
        self.info = info
        self.spill = spill
        self.status = status
        self.require = require
        self.stored = stored
        self.num_syms = spilled_symbols(profile)
        self.ordinal = None
        self.may_abort = False
        self.result = None
        self.source = None
        self.unit = None
        self.snapshot = None
        self.expect = None


class Scoreboard:
    """Compares spilled rings, payloads, status records and completions with the model.

    The spilled ring content of a job is taken when the decoder starts the
    read burst at its header, and compared with the front-end model's header
    and LLRs. The decoder model then runs on the ring content, which equals
    the model's copy when that comparison passes. After a spill mismatch, or
    without a front-end model, this still checks the decoder half bit for bit,
    and the spill mismatch fails the test at its end.
    """

    def __init__(self, env, mem, layout, maxstar):
        self.env = env
        self.mem = mem
        self.layout = layout
        self.maxstar = maxstar
        self.log = logging.getLogger("cocotb.scoreboard")
        self.reset()
        mem.write_listeners.append(self._on_write)
        mem.error_listeners.append(self._on_failed_write)

    def reset(self):
        """Forget every job; the block lost them with i_rst_n."""
        self.pending = {}
        self.to_fetch = {}
        self.ring_unit = {}
        self.bursts = {}
        self.write_errors = {}
        self.count = 0
        self.spill_checked = 0
        self.decode_checked = 0
        self.reads = deque(maxlen=16)

    # Ring geometry
    def ring_base(self, ch):
        return self.layout["ring_base"] + ch * self.layout["ring_size"] * PAGE

    def ring_units(self):
        return self.layout["ring_size"] * PAGE // records.RING_UNIT_BYTES

    def read_ring(self, ch, unit, length):
        """Bytes of channel ch's ring from a unit offset, wrapping at the ring's end."""
        ring_bytes = self.ring_units() * records.RING_UNIT_BYTES
        start = unit * records.RING_UNIT_BYTES
        out = bytearray()
        while len(out) < length:
            offset = (start + len(out)) % ring_bytes
            take = min(length - len(out), ring_bytes - offset)
            out += self.mem.read(self.ring_base(ch) + offset, take)
        return bytes(out)

    def expect(self, job):
        """Add a job in channel order; a stored burst takes the channel's next reservation."""
        self.bursts[job.ch] = self.bursts.get(job.ch, 0) + 1
        job.ordinal = self.bursts[job.ch]
        if job.stored:
            unit = self.ring_unit.get(job.ch, 0)
            size = 1 + -(-job.num_syms // 32)
            job.unit = unit
            self.ring_unit[job.ch] = (unit + size) % self.ring_units()
            if job.status is None:
                self.to_fetch.setdefault(job.ch, deque()).append(job)
        self.pending.setdefault(job.ch, deque()).append(job)
        return job

    def burst_header(self, job):
        """Header fields of a job that is not decoded, for its sequence number.

        The model's spill gives the header. Without it the sequence number is
        the count of the channel's bursts since reset, this one included.
        """
        if job.spill is not None:
            return records.parse_header(bytes(job.spill[0]))
        return {"ch": job.ch, "seq": job.ordinal & 0xFFFF}

    def header_address(self, job):
        return self.ring_base(job.ch) + job.unit * records.RING_UNIT_BYTES

    def outstanding(self):
        return sum(len(q) for q in self.pending.values())

    # Fetch: snapshot, spill check and decoder model
    def on_read_burst(self, address):
        """A read burst starting at a channel's next header is that job's fetch."""
        self.reads.append(address)
        ch = (address - self.layout["ring_base"]) // (self.layout["ring_size"] * PAGE)
        queue = self.to_fetch.get(ch)
        if queue and address == self.header_address(queue[0]):
            self._take_snapshot(queue.popleft())

    def _take_snapshot(self, job):
        ch = job.ch
        job.snapshot = self.read_ring(ch, job.unit, records.HDR_BYTES + job.num_syms)
        header = job.snapshot[: records.HDR_BYTES]
        llrs = records.parse_llrs(job.snapshot[records.HDR_BYTES:], job.num_syms)
        job.source = "ring"
        if job.spill is not None:
            self.spill_checked += 1
            want_header, want_llrs = job.spill
            same = True
            if header != bytes(want_header):
                same = False
                self.env.error(
                    f"ch {ch}: spilled header differs\n got      {records.parse_header(header)}\n"
                    f" expected {records.parse_header(bytes(want_header))}", defer=True)
            bad = [n for n, (a, b) in enumerate(zip(llrs, want_llrs)) if a != int(b)]
            if bad or len(want_llrs) != len(llrs):
                same = False
                first = bad[0] if bad else min(len(llrs), len(want_llrs))
                self.env.error(
                    f"ch {ch}: {len(bad)} of {len(want_llrs)} spilled LLRs differ, first at symbol {first}",
                    defer=True)

            # Keep checking the decoder on the design's own spill after a mismatch
            if same:
                job.source = "model"
            else:
                self.log.warning("ch %d: the decoder model runs on the design's spilled LLRs", ch)
        if job.status is None:
            padded = -(-job.num_syms // 16) * 16
            tail = self.read_ring(ch, job.unit, records.HDR_BYTES + padded)[records.HDR_BYTES + job.num_syms:]
            if any(tail):
                self.env.error(f"ch {ch}: bytes after the last symbol of its half are not 0: {tail.hex()}")
            job.expect = records.expected_job(header, llrs, maxstar_table=self.maxstar, ch=ch)
            self.log.info("ch %d: fetch of unit %d seen, model expects %s after %d iterations", ch,
                          job.unit, records.STATUS_NAMES[job.expect.status],
                          job.expect.status_fields["iterations"])

    # Completion check
    def _on_write(self, address, data):
        base = self.layout["comp_base"]
        slots = 1 << self.layout["comp_log2"]
        end = address + len(data)
        if end <= base or address >= base + slots * records.COMP_BYTES:
            return
        first = (max(address, base) - base) // records.COMP_BYTES
        last = (min(end, base + slots * records.COMP_BYTES) - 1 - base) // records.COMP_BYTES
        for slot in range(first, last + 1):
            self._complete(slot)

    def _on_failed_write(self, address, data):
        """A completion entry that met an error response is still checked, from the data sent."""
        offset = address - self.layout["comp_base"]
        if 0 <= offset < (1 << self.layout["comp_log2"]) * records.COMP_BYTES and len(data) == records.COMP_BYTES:
            self._complete(offset // records.COMP_BYTES, entry=data)

    def _complete(self, slot, entry=None):
        layout = self.layout
        log2 = layout["comp_log2"]
        want_slot = self.count % (1 << log2)
        want_phase = 1 - ((self.count >> log2) & 1)
        self.count += 1
        raw = self.mem.read(layout["comp_base"] + slot * records.COMP_BYTES, records.COMP_BYTES)
        comp = records.parse_comp(raw if entry is None else entry)
        ch = comp["ch"]
        tag = f"completion {self.count - 1} (slot {slot}, ch {ch})"
        if slot != want_slot:
            self.env.error(f"{tag}: written to slot {slot}, expected slot {want_slot}")
        queue = self.pending.get(ch)
        if not queue:
            self.env.error(f"{tag}: no job of channel {ch} is expected: {comp}")
            return
        job = queue.popleft()
        job.result = comp
        if job.may_abort and job.status is None and comp["status"] == records.STATUS_ABORTED:
            job.status = records.STATUS_ABORTED
            fetch = self.to_fetch.get(ch)
            if fetch and job in fetch:
                fetch.remove(job)

        # Build the expected result
        if job.status is not None:
            expect = records.expected_job(self.burst_header(job), [], status=job.status, ch=ch)
        elif job.expect is None:
            if job.stored:
                seen = ", ".join(f"{a:#x}" for a in self.reads)
                self.env.error(f"{tag}: decoded job completed without a fetch of its header at "
                               f"{self.header_address(job):#x} (last read bursts {seen or 'none'})")
            queue = self.to_fetch.get(ch)
            if queue and job in queue:
                queue.remove(job)
            return
        else:
            expect = job.expect
        self.decode_checked += 1
        failed = self.write_errors.get(self.count - 1)
        if failed:
            expect.comp_flags = 1

        # Compare the completion entry
        want = expect.comp_fields(want_slot, want_phase)
        got = {name: comp[name] for name in want}
        if got != want or comp["reserved"] != 0 or comp["reserved_flags"] != expect.comp_flags:
            self.env.error(f"{tag}: completion entry {comp}, expected {want} flags {expect.comp_flags}")

        # Compare the status record
        raw = self.mem.read(layout["status_base"] + slot * records.STATUS_BYTES, records.STATUS_BYTES)
        if failed != "status" and raw != expect.status_record():
            self.env.error(
                f"{tag}: status record\n got      {records.parse_status(raw)}\n"
                f" expected {records.parse_status(expect.status_record())}")

        # Compare the payload of a decoded job
        if expect.payload is not None and failed != "payload":
            raw = self.mem.read(layout["payload_base"] + slot * records.PAYLOAD_SLOT_BYTES,
                                len(expect.payload))
            if raw != expect.payload:
                wrong = sum(bin(a ^ b).count("1") for a, b in zip(raw, expect.payload))
                self.env.error(f"{tag}: payload differs from the model in {wrong} bits")
            rest = self.mem.read(layout["payload_base"] + slot * records.PAYLOAD_SLOT_BYTES + len(expect.payload),
                                 records.PAYLOAD_SLOT_BYTES - len(expect.payload))
            if rest != bytes([PAYLOAD_FILL]) * len(rest):
                self.env.error(f"{tag}: payload slot written past byte {len(expect.payload)}")

        # Check that the test itself is sound
        if job.source != "model":
            pass
        elif job.require is not None and expect.status != job.require:
            self.env.error(f"{STIMULUS}{tag}: the model gives {records.STATUS_NAMES[expect.status]}, "
                           f"the test requires {records.STATUS_NAMES[job.require]}")
        if job.source == "model" and job.require == records.STATUS_OK and job.info is not None \
                and expect.payload is not None:
            if expect.payload != records.payload_bytes(job.info):
                self.env.error(f"{STIMULUS}{tag}: the model's payload is not the transmitted one")
        self.log.info("%s: %s, %d iterations, early stop %d", tag,
                      records.STATUS_NAMES.get(comp["status"], comp["status"]),
                      expect.status_fields.get("iterations", 0),
                      (expect.status_fields.get("flags", 0) >> 1) & 1)
        self.env.progress.set()

    def final_check(self):
        missing = [(ch, job.status) for ch, queue in self.pending.items() for job in queue]
        if missing:
            self.env.error(f"{len(missing)} expected jobs never completed: {missing[:8]}")


# Memory map of the tests, every area inside the model's 16 MB
DEFAULT_LAYOUT = {
    "ring_base": 0x100000,
    "ring_size": 2,
    "payload_base": 0x800000,
    "status_base": 0x900000,
    "comp_base": 0xA00000,
    "comp_log2": 4,
}
DEFAULT_MAXSTAR = [5, 4, 4, 3, 2, 2, 2, 1]
RESET_CYCLES = 16
BRING_UP_CYCLES = 400_000


class ModelUnavailable(AssertionError):
    pass


def front_end_config(**changes):
    """Front-end configuration of the model (cfg_t fields) with its default tables."""
    try:
        from model import frontend
    except Exception as exc:
        raise ModelUnavailable(f"model.frontend does not import: {exc}") from exc
    cfg = frontend.Config(**changes)
    if cfg.mf_coef is None:
        raise ModelUnavailable("model.frontend.Config has no default matched-filter table")
    return cfg


def model_spills(cfg, ch, re_samples, im_samples):
    """Header and LLRs of every burst the front-end model spills for one channel."""
    try:
        from model import frontend
    except Exception as exc:
        raise ModelUnavailable(f"model.frontend does not import: {exc}") from exc
    if not hasattr(frontend, "run_channel"):
        raise ModelUnavailable("model.frontend has no run_channel(ch, samples, cfg)")
    samples = list(zip((int(v) for v in re_samples), (int(v) for v in im_samples)))
    try:
        run = frontend.run_channel(ch, samples, cfg)
    except Exception as exc:
        raise ModelUnavailable(f"model.frontend.run_channel failed: {type(exc).__name__}: {exc}") from exc
    return [(bytes(b.header), [int(v) for v in b.llrs]) for b in run.bursts]


class Env:
    """Clock, reset, bus models, register helper and scoreboard of one test."""

    def __init__(self, dut, seed, layout=None, maxstar=None, frame_cycles=NUM_CH * SAMPLE_CYCLES,
                 packed=False, follow_reset=True, sample_step=None):
        self.dut = dut
        self.seed = seed
        self.log = logging.getLogger("cocotb.env")
        self.errors = []
        self.deferred = []
        self.progress = Event()
        self.layout = dict(DEFAULT_LAYOUT, **(layout or {}))
        self.maxstar_en = int(os.environ.get("FOL_MAXSTAR_EN", "1"))
        self.maxstar_regs = list(DEFAULT_MAXSTAR if maxstar is None else maxstar)
        self.maxstar = self.maxstar_regs if self.maxstar_en else None
        self.rng = random.Random(seed)

        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_NS, unit="ns").start())
        dut.rst_n.value = 0
        self.source = ChannelizerSource(dut, frame_cycles, packed, sample_step)
        self.mem = MemoryModel(dut, follow_reset=follow_reset)
        self.apb = ApbDriver(dut)
        self.regs = None
        self.rules = AxiRulesMonitor(dut, self)
        self.scoreboard = Scoreboard(self, self.mem, self.layout, self.maxstar)
        self.rules.read_listeners.append(self.scoreboard.on_read_burst)
        slots = 1 << self.layout["comp_log2"]
        self.mem.write(self.layout["payload_base"], bytes([PAYLOAD_FILL]) * (slots * records.PAYLOAD_SLOT_BYTES))
        self.completions_seen = 0
        self._tail_task = None
        self.watchdog = Watchdog(self, BRING_UP_CYCLES)

    def error(self, message, defer=False):
        """Record a failure. A deferred one lets the test run on and fails it at the end."""
        self.log.error(message)
        (self.deferred if defer else self.errors).append(message)

    def check(self, final=False):
        """Fail on any error so far, deferred ones too when final.

        A test whose only errors are outcomes of the model that break its
        own requirements (messages that begin with STIMULUS) fails with
        ModelOutcomeMiss, so that its expected failure shows any other
        failure as one.
        """
        errors = self.errors + [f"testbench listener failed: {f}" for f in self.mem.failures]
        errors += self.deferred if final else []
        if not errors:
            return
        mismatches = [message for message in errors if not message.startswith(STIMULUS)]
        listing = "\n  ".join((mismatches or errors)[:12])
        if mismatches:
            raise AssertionError(f"{len(errors)} errors, {len(mismatches)} of them against the model:\n  {listing}")
        raise ModelOutcomeMiss(f"{len(errors)} outcomes of the model miss the test's requirements:\n  {listing}")

    def summary(self):
        sb = self.scoreboard
        return (f"{sb.count} completions, {sb.outstanding()} jobs outstanding, "
                f"{self.source.pending()} samples unsent, {self.mem.writes} writes, {self.mem.reads} reads")

    async def reset(self, cycles=RESET_CYCLES):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def wait_ready(self, max_cycles=4 * INIT_CYCLES):
        """Wait for TREADY after the context initialization."""
        for _ in range(max_cycles):
            await ReadOnly()
            if self.dut.s_axis_tready.value == 1:
                await RisingEdge(self.dut.clk)
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"TREADY still low {max_cycles} cycles after reset")

    async def configure(self, cfg, profiles, channels, ch_profile=None):
        """Program the block the way software would and enable the channels."""
        from regmap import Registers

        self.regs = Registers(self.apb, self.dut)
        self.cfg = cfg
        await self.regs.set_layout(self.layout)
        await self.regs.set_front_end(cfg, self.maxstar_regs)
        for index, profile in profiles.items():
            result = await self.regs.commit_profile(index, profile)
            if result != self.regs.const("COMMIT_DONE"):
                raise AssertionError(f"commit of profile {index} gave result {result}")
            cfg.prof[index] = [profile, profile]
        for ch in channels:
            index = (ch_profile or {}).get(ch, 0)
            await self.regs.set_channel_profile(ch, index)
            cfg.ch_profile[ch] = index
        await self.regs.write("INT_ENABLE", self.regs.const("INT_ALL"))
        await self.regs.set_channels(channels)
        await self.regs.write("CTRL", self.regs.const("CTRL_ENABLE"))
        self.completions_seen = 0
        if self._tail_task is None:
            self._tail_task = cocotb.start_soon(self._software_tail())

    async def _software_tail(self):
        """Hand completion slots back the way software would.

        COMP_TAIL only follows COMP_HEAD. An entry is visible in memory a few
        cycles before COMP_HEAD counts it, and a tail ahead of the head would
        make the ring look full.
        """
        while True:
            await self.progress.wait()
            self.progress.clear()
            for _ in range(100):
                if self.regs is None:
                    break
                head = await self.regs.read("COMP_HEAD")
                if head != self.completions_seen:
                    self.completions_seen = head
                    await self.regs.write("COMP_TAIL", head)
                if head == self.scoreboard.count & 0xFFFF:
                    break
                await Timer(cycles_ns(16), "ns")

    async def wait_jobs(self, max_cycles, poll_cycles=2000):
        """Wait until every expected job has completed, then for stray completions."""
        waited = 0
        while self.scoreboard.outstanding() or self.source.pending():
            self.check()
            if waited >= max_cycles:
                raise WatchdogExpired(f"watchdog expired after {waited} cycles ({self.summary()})")
            await Timer(cycles_ns(poll_cycles), "ns")
            waited += poll_cycles
        await Timer(cycles_ns(4 * poll_cycles), "ns")
        self.scoreboard.final_check()
        self.check(final=True)


# Pytest runs of the top-level testbench


PORTS_ONLY_ARGS = runner.PORTS_ONLY_ARGS

# Macro models of the mapped RAM wrappers
MACRO_MODELS = runner.ROOT / "dv" / "tests" / "ram" / "fol_tb_macros.sv"
MACRO_ARGS = ["-DFOL_ASAP7_MACROS", "-Wno-MULTITOP"]


def run_top(test_module, testcase, lean=False, ports_only=True, macros=False):
    """Build fol_tb_top in the full or the lean build and run one cocotb test of test_module.

    With ports_only only the harness ports are visible to the test, which
    simulates several times faster, in a build folder of its own. With macros
    the RAM wrappers are mapped to the macro models as in synthesis. Those
    runs count no coverage, because a coverage build simulates them several
    times slower and the behavioral runs count the same unit code.
    """
    features = 0 if lean else 1
    build_name = "top/lean" if lean else "top/full"
    sources = runner.rtl_files("fol_lean.f" if lean else "fol.f") + [runner.ROOT / "dv" / "tb" / "fol_tb_top.sv"]
    extra_args = list(PORTS_ONLY_ARGS) if ports_only else []
    if ports_only:
        build_name += "_ports"
    if macros:
        sources.append(MACRO_MODELS)
        extra_args += MACRO_ARGS
        build_name += "_macros"
    runner.run(
        toplevel="fol_tb_top",
        sources=sources,
        test_module=test_module,
        test_dir=Path(__file__).parent,
        build_name=build_name,
        parameters={"FADE_EN": 0, "MAXSTAR_EN": 0} if lean else {},
        testcase=testcase,
        extra_env={"FOL_FADE_EN": str(features), "FOL_MAXSTAR_EN": str(features)},
        extra_args=extra_args or None,
        coverage=not macros,
    )


def top_entries(test_module, testcases, lean_testcases=None, ports_only=True):
    """Pytest functions that run testcases in the full build and lean_testcases (the same by default) in the lean one."""
    import pytest

    @pytest.mark.parametrize("testcase", testcases)
    def full(testcase):
        run_top(test_module, testcase, ports_only=ports_only)

    @pytest.mark.parametrize("testcase", testcases if lean_testcases is None else lean_testcases)
    def lean(testcase):
        run_top(test_module, testcase, lean=True, ports_only=ports_only)

    return full, lean


def macro_entries(test_module, testcases):
    """Pytest function that runs testcases on the macro-mapped default and lean builds."""
    import pytest

    @pytest.mark.parametrize("lean", [False, True], ids=["full", "lean"])
    @pytest.mark.parametrize("testcase", testcases)
    def macros(testcase, lean):
        run_top(test_module, testcase, lean=lean, macros=True)

    return macros
