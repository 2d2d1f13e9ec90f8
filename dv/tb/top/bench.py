"""Clocked drivers, monitors and watchdog of the cw_demod testbench."""

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, Timer

CLOCK_PERIOD_NS = 2
FOREVER = 1 << 62
RESET_EDGES_UNCHECKED = 2


def lane(word, channel, width):
    return (word >> (channel * width)) & ((1 << width) - 1)


# Checking a value bit by bit through cocotb's Logic objects took most of the bench's time per cycle, so a
# value of only 0s and 1s is read from its string and anything else takes the slow path
RESOLVED_BITS = frozenset("01")


def control_value(handle, edge):
    """Value of a control output, which must be 0 or 1 in every bit (a gate-level netlist starts at X)."""
    value = handle.value
    bits = str(value)
    if RESOLVED_BITS.issuperset(bits):
        return int(bits, 2)
    if not value.is_resolvable:
        raise AssertionError(f"{handle._name} is {value} at edge {edge}, X or Z on a control output")
    return int(value)


def data_value(handle, unknown):
    """Value of a data output with X and Z read as 0, the bits that were neither 0 nor 1 kept in unknown."""
    value = handle.value
    bits = str(value)
    if RESOLVED_BITS.issuperset(bits):
        return int(bits, 2)
    if value.is_resolvable:
        return int(value)
    unknown[handle._name] = int(value.binstr.translate(str.maketrans("01xXzZuUwW-", "00111111111")), 2)
    return int(value.resolve("zeros"))


class PortBank:
    """One packed per-channel input port, written once per cycle."""

    def __init__(self, handle, width, channels):
        self.handle = handle
        self.width = width
        self.values = [0] * channels
        self.written = None

    def set(self, channel, value):
        self.values[channel] = value

    def flush(self):
        word = 0
        for channel, value in enumerate(self.values):
            word |= (value & ((1 << self.width) - 1)) << (channel * self.width)
        if word != self.written:
            self.handle.value = word
            self.written = word


@dataclass
class Snapshot:
    """Outputs read in the read-only phase before a rising edge."""

    edge: int
    s_axis_tready: int
    m_axis_tvalid: int
    m_axis_tdata: int
    m_axis_tuser: int
    apb_pready: int
    apb_prdata: int
    apb_pslverr: int
    irq: int
    unknown: dict = field(default_factory=dict)


class Bench:
    """Runs every component once per cycle: inputs change at the falling edge, outputs are sampled in the
    read-only phase after it, so a handshake seen in a snapshot happens at the next rising edge
    (snapshot.edge)."""

    def __init__(self, dut, channels):
        self.dut = dut
        self.channels = channels
        self.components = []
        self.edge = 0
        self.reset_level = 0
        self.reset_written = None
        self.waiters = []
        self.cycle_limit = None
        self.idle_limit = None
        self.fast_forward = False
        self.skipping = False
        self.skipped_edges = 0
        self.last_activity = 0
        self.reset_edges = []
        self.s_axis_tvalid = PortBank(dut.s_axis_tvalid, 1, channels)
        self.s_axis_tdata = PortBank(dut.s_axis_tdata, 32, channels)
        self.m_axis_tready = PortBank(dut.m_axis_tready, 1, channels)
        self.banks = (self.s_axis_tvalid, self.s_axis_tdata, self.m_axis_tready)

    async def start(self):
        # rst_n is low for a few periods before the clock runs, so every flop is reset asynchronously first.
        # It starts high because a random initial 0 would give no falling edge and leave the flops unreset.
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        self.reset_written = 0
        for bank in self.banks:
            bank.flush()
        for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot"):
            getattr(self.dut, name).value = 0
        self.dut.clk.value = 0
        await Timer(3 * CLOCK_PERIOD_NS, unit="ns")
        Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)

        # An internal reset net that starts at a random 0 also has no falling edge, and its flops reset only at
        # a clock edge, so the checks start after two edges in reset
        await ClockCycles(self.dut.clk, RESET_EDGES_UNCHECKED)
        cocotb.start_soon(self._run())

    def add(self, component):
        self.components.append(component)
        return component

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.fast_forward:
                await self._skip_quiet_edges()
            for component in self.components:
                component.drive(self)
            for bank in self.banks:
                bank.flush()
            if self.reset_level != self.reset_written:
                dut.rst_n.value = self.reset_level
                self.reset_written = self.reset_level

            await ReadOnly()
            self.edge += 1
            unknown = {}
            snapshot = Snapshot(
                edge=self.edge,
                s_axis_tready=control_value(dut.s_axis_tready, self.edge),
                m_axis_tvalid=control_value(dut.m_axis_tvalid, self.edge),
                m_axis_tdata=data_value(dut.m_axis_tdata, unknown),
                m_axis_tuser=data_value(dut.m_axis_tuser, unknown),
                apb_pready=control_value(dut.apb_pready, self.edge),
                apb_prdata=data_value(dut.apb_prdata, unknown),
                apb_pslverr=control_value(dut.apb_pslverr, self.edge),
                irq=control_value(dut.irq, self.edge),
                unknown=unknown,
            )
            if not self.reset_level:
                self.reset_edges.append(self.edge)
            for component in self.components:
                component.sample(self, snapshot)
            self._watchdog()

            remaining = []
            for target, event in self.waiters:
                if self.edge >= target:
                    event.set()
                else:
                    remaining.append((target, event))
            self.waiters = remaining

    async def _skip_quiet_edges(self):
        """Lets the clock run without the per-cycle loop while every component drives quiet ports. The last
        quiet edge is sampled as usual."""
        quiet = min([component.quiet_edges(self) for component in self.components]
                    + [target - self.edge for target, _ in self.waiters] + [FOREVER])
        if quiet < 3 or quiet == FOREVER:
            return
        self.skipping = True
        for component in self.components:
            component.drive(self)
        for bank in self.banks:
            bank.flush()
        # Wake up between the last skipped rising edge and the falling edge after it
        skipped = quiet - 1
        await Timer(skipped * CLOCK_PERIOD_NS * 1000 - 250, unit="ps")
        await FallingEdge(self.dut.clk)
        self.skipping = False
        self.edge += skipped
        self.skipped_edges += skipped
        for component in self.components:
            component.skip(skipped)

    def _watchdog(self):
        if self.cycle_limit is not None and self.edge > self.cycle_limit:
            raise AssertionError(f"watchdog: test still running at edge {self.edge}")
        if self.idle_limit is not None and self.edge - self.last_activity > self.idle_limit:
            raise AssertionError(f"watchdog: no transfer on any port for {self.idle_limit} cycles "
                                 f"(edge {self.edge})")

    def activity(self):
        self.last_activity = self.edge

    async def until(self, edge):
        """Returns in the read-only phase of the given edge (at once if it has passed)."""
        if self.edge >= edge:
            return
        event = Event()
        self.waiters.append((edge, event))
        await event.wait()

    async def cycles(self, count):
        await self.until(self.edge + count)

    async def wait_for(self, condition, limit, what):
        start = self.edge
        while not condition():
            if self.edge - start > limit:
                raise AssertionError(f"{what} did not happen within {limit} cycles")
            await self.cycles(1)


# AXI4-Stream source


class AxisSource:
    """Presents words on one channel, with random gaps of gap_min to gap_max cycles between beats from its own
    generator, or the gap that gap_for gives for the index of the next word."""

    def __init__(self, channel, rng, gap_max=10, gap_min=0):
        self.channel = channel
        self.rng = rng
        self.gap_max = gap_max
        self.gap_min = gap_min
        self.gap_for = None
        self.words = deque()
        self.index = 0
        self.current = None
        self.gap = 0
        self.paused = False
        self.accepted = []

    def send(self, words):
        self.words.extend(words)

    def drive(self, bench):
        if bench.skipping:
            bench.s_axis_tvalid.set(self.channel, 0)
            return
        if self.current is None and not self.paused and self.words:
            if self.gap > 0:
                self.gap -= 1
            else:
                self.current = (self.index, self.words.popleft())
                self.index += 1
        valid = self.current is not None
        bench.s_axis_tvalid.set(self.channel, int(valid))
        bench.s_axis_tdata.set(self.channel, self.current[1] if valid else 0)

    def sample(self, bench, snapshot):
        if self.current is None or not lane(snapshot.s_axis_tready, self.channel, 1):
            return
        self.accepted.append((snapshot.edge, self.current[0], self.current[1]))
        self.current = None
        if self.gap_for is not None:
            self.gap = self.gap_for(self.index)
        else:
            self.gap = int(self.rng.integers(self.gap_min, self.gap_max + 1)) if self.gap_max else 0
        bench.activity()

    def quiet_edges(self, bench):
        if self.current is not None:
            return 0
        if self.paused or not self.words:
            return FOREVER
        return self.gap

    def skip(self, edges):
        if self.words and not self.paused:
            self.gap -= edges

    @property
    def done(self):
        return self.current is None and not self.words

    def accepted_words(self, after_edge=0, up_to_edge=None):
        return [word for edge, _, word in self.accepted
                if edge > after_edge and (up_to_edge is None or edge <= up_to_edge)]


class PacedSource(AxisSource):
    """A real-time source: word n is due `period` cycles after word n - 1 was due, and a word that the block
    does not take in time stays presented while the next ones queue behind it."""

    def __init__(self, channel, period):
        super().__init__(channel, None, gap_max=0)
        self.period = period
        self.due = None
        self.lateness = []

    def drive(self, bench):
        upcoming = bench.edge + 1
        if self.current is None and not self.paused and self.words:
            if self.due is None:
                self.due = upcoming
            if upcoming >= self.due:
                self.current = (self.index, self.words.popleft())
                self.index += 1
        valid = self.current is not None
        bench.s_axis_tvalid.set(self.channel, int(valid))
        bench.s_axis_tdata.set(self.channel, self.current[1] if valid else 0)

    def sample(self, bench, snapshot):
        if self.current is None or not lane(snapshot.s_axis_tready, self.channel, 1):
            return
        self.accepted.append((snapshot.edge, self.current[0], self.current[1]))
        self.lateness.append(snapshot.edge - self.due)
        self.current = None
        self.due += self.period
        bench.activity()


# AXI4-Stream sink


@dataclass
class Beat:
    edge: int
    bit: int
    reliability: int
    discontinuity: int
    locked: int
    reserved: int


class AxisSink:
    """Takes beats on one channel with random short stalls and scheduled long ones. Checks that a presented
    beat stays valid and stable until it is taken."""

    def __init__(self, channel, rng, stall_probability=0.3):
        self.channel = channel
        self.rng = rng
        self.stall_probability = stall_probability
        self.stall_when_quiet = False
        self.stalls = []
        self.hold = False
        self.ready = 0
        self.beats = []
        self.presented = None

    def stall(self, first_edge, last_edge):
        """No TREADY at rising edges first_edge to last_edge."""
        self.stalls.append((first_edge, last_edge))

    def drive(self, bench):
        upcoming = bench.edge + 1
        hold = self.hold() if callable(self.hold) else self.hold
        stalled = bench.skipping or hold or any(a <= upcoming <= b for a, b in self.stalls)
        if not stalled and self.stall_probability:
            stalled = self.rng.random() < self.stall_probability
        self.ready = 0 if stalled else 1
        bench.m_axis_tready.set(self.channel, self.ready)

    def sample(self, bench, snapshot):
        valid = lane(snapshot.m_axis_tvalid, self.channel, 1)
        data = lane(snapshot.m_axis_tdata, self.channel, 8)
        user = lane(snapshot.m_axis_tuser, self.channel, 2)
        if valid and (lane(snapshot.unknown.get("m_axis_tdata", 0), self.channel, 8)
                      or lane(snapshot.unknown.get("m_axis_tuser", 0), self.channel, 2)):
            raise AssertionError(f"channel {self.channel}: X or Z in a valid beat at edge {snapshot.edge}")
        if self.presented is not None:
            if not valid or (data, user) != self.presented:
                raise AssertionError(
                    f"channel {self.channel}: beat {self.presented} withdrawn or changed before it was taken "
                    f"(edge {snapshot.edge}, now valid={valid} data={data:#04x} user={user})")
        self.presented = None
        if not valid:
            return
        if self.ready:
            self.beats.append(Beat(snapshot.edge, data & 1, data >> 4, user & 1, (user >> 1) & 1, (data >> 1) & 7))
            bench.activity()
        else:
            self.presented = (data, user)

    def quiet_edges(self, bench):
        return FOREVER if self.stall_when_quiet else 0

    def skip(self, edges):
        pass


class IdleChannels:
    """Channels that must neither take nor present a beat."""

    def __init__(self, channels):
        self.channels = set(channels)

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        for channel in self.channels:
            if lane(snapshot.s_axis_tready, channel, 1) or lane(snapshot.m_axis_tvalid, channel, 1):
                raise AssertionError(f"channel {channel} is OFF but has s_axis_tready="
                                     f"{lane(snapshot.s_axis_tready, channel, 1)} m_axis_tvalid="
                                     f"{lane(snapshot.m_axis_tvalid, channel, 1)} at edge {snapshot.edge}")

    def quiet_edges(self, bench):
        return FOREVER

    def skip(self, edges):
        pass


class ResetWatcher:
    """Every TREADY, TVALID and PREADY must stay low while the block is in reset."""

    def __init__(self, release_edges=2):
        self.release_edges = release_edges
        self.high_edges = 0

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        if not bench.reset_level:
            self.high_edges = 0
        else:
            self.high_edges += 1
        if self.high_edges <= self.release_edges:
            if snapshot.s_axis_tready or snapshot.m_axis_tvalid or snapshot.apb_pready:
                raise AssertionError(f"port active in reset at edge {snapshot.edge}: tready "
                                     f"{snapshot.s_axis_tready:#x} tvalid {snapshot.m_axis_tvalid:#x} "
                                     f"pready {snapshot.apb_pready}")

    def quiet_edges(self, bench):
        return FOREVER if bench.reset_level and self.high_edges > self.release_edges else 0

    def skip(self, edges):
        self.high_edges += edges


# APB4 requester


@dataclass
class ApbTransfer:
    write: bool
    address: int
    data: int = 0
    strobe: int = 0xF
    done: Event = field(default_factory=Event)
    rdata: int = 0
    error: int = 0
    start_edge: int = 0
    completion_edge: int = 0
    access_cycles: int = 0


class ApbRequester:
    def __init__(self, dut):
        self.dut = dut
        self.queue = deque()
        self.transfer = None
        self.phase = "idle"
        self.completed = False
        self.history = []

    def drive(self, bench):
        dut = self.dut
        if self.phase == "access" and self.completed:
            self.transfer.done.set()
            self.history.append(self.transfer)
            self.transfer = None
            self.phase = "idle"
            self.completed = False

        if self.phase == "idle" and self.queue:
            self.transfer = self.queue.popleft()
            self.transfer.start_edge = bench.edge + 1
            self.phase = "setup"
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = int(self.transfer.write)
            dut.apb_paddr.value = self.transfer.address
            dut.apb_pwdata.value = self.transfer.data if self.transfer.write else 0
            dut.apb_pstrb.value = self.transfer.strobe if self.transfer.write else 0
            dut.apb_pprot.value = 0
        elif self.phase == "setup":
            self.phase = "access"
            dut.apb_penable.value = 1
        elif self.phase == "idle":
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0

    def sample(self, bench, snapshot):
        if self.phase != "access":
            return
        self.transfer.access_cycles += 1
        if snapshot.apb_pready and not self.transfer.write and snapshot.unknown.get("apb_prdata"):
            raise AssertionError(f"X or Z in PRDATA of a read of {self.transfer.address:#06x}")
        if snapshot.apb_pready:
            self.transfer.rdata = snapshot.apb_prdata
            self.transfer.error = snapshot.apb_pslverr
            self.transfer.completion_edge = snapshot.edge
            self.completed = True
            bench.activity()

    def quiet_edges(self, bench):
        return FOREVER if self.phase == "idle" and not self.queue else 0

    def skip(self, edges):
        pass

    def post(self, write, address, data=0, strobe=0xF):
        transfer = ApbTransfer(write, address, data, strobe)
        self.queue.append(transfer)
        return transfer

    async def write(self, address, data, strobe=0xF):
        transfer = self.post(True, address, data, strobe)
        await transfer.done.wait()
        return transfer

    async def read(self, address):
        transfer = self.post(False, address)
        await transfer.done.wait()
        return transfer
