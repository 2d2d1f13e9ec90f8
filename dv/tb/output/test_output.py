# Bit output and output buffer: traced-symbol blocks in, bits out on m_axis under back-pressure

import os
import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import cw_runner
from cw_runner import BUILD_ROOT

CLOCK_PERIOD_NS = 10
WATCHDOG_CYCLES = 2000

FIFO_DEPTH = 128
COUNTER_MAX = (1 << 32) - 1
REVERSAL_DEPTH = 63
MODE_PCMFM = 2
MODE_ARTM = 3


def run_simulation(test_name, testcase, seed):
    cw_runner.build_and_run("cw_output_tb", BUILD_ROOT / test_name, Path(__file__).stem, testcase,
                            seed, file_lists=["rtl/cw_output.f"],
                            sources=["dv/tb/output/cw_output_tb.sv"])


# Pytest entry points

@pytest.mark.parametrize("seed", [41, 42])
def test_output_random(seed):
    run_simulation(f"test_output_random_{seed}", "output_random", seed)


def test_output_channel_reset():
    run_simulation("test_output_channel_reset", "output_channel_reset", 43)


def test_output_drop_counter():
    run_simulation("test_output_drop_counter", "output_drop_counter", 44)


# Traced symbols and the bits they give

def symbol_bits(symbol):
    """Bits of one symbol as (bit, reliability, locked, trellis first), in transmission order."""
    state = symbol["state"]
    if symbol["mode"] == MODE_ARTM:
        high, low = (state >> 1) & 1, state & 1
        return [
            (high, symbol["margin"], symbol["locked"], symbol["first"]),
            (high ^ low, symbol["margin"], symbol["locked"], 0),
        ]
    if symbol["mode"] == MODE_PCMFM:
        return [((state >> 1) & 1, symbol["margin"], symbol["locked"], symbol["first"])]
    # SOQPSK candidate 0 carries data bit 1
    return [(1 - (symbol["decision"] & 1), symbol["margin"], symbol["locked"], symbol["first"])]


class TracebackSource:
    """Blocks of traced symbols as the survivor memory hands them out, newest first."""

    def __init__(self, rng):
        self.rng = rng
        self.count = 0
        self.queue = deque()

    def new_trellis(self, first=1, normal_blocks=None, final_length=None, mode=None):
        rng = self.rng
        mode = rng.choice([0, 0, 1, 1, MODE_PCMFM, MODE_ARTM]) if mode is None else mode
        if normal_blocks is None:
            normal_blocks = rng.randint(0, 10)
        if final_length is None:
            final_length = rng.choice([rng.randint(23, REVERSAL_DEPTH), REVERSAL_DEPTH, rng.randint(1, 22)])
        lengths = [8] * normal_blocks + [final_length]
        for block_index, length in enumerate(lengths):
            block = []
            for position in range(length):
                block.append({
                    "count": self.count,
                    "state": rng.getrandbits(5),
                    "decision": rng.getrandbits(2) if mode == MODE_ARTM else rng.getrandbits(1),
                    "margin": rng.getrandbits(4),
                    "locked": int(rng.random() < 0.7),
                    "first": first if block_index == 0 and position == 0 else 0,
                    "mode": mode,
                })
                self.count = (self.count + 1) & 0xFFFF
            self.queue.append(block)

    def drop(self):
        self.queue.clear()


# Cycle model of the output buffer

class OutBufferModel:
    """FIFO, slice and drop accounting, one step per rising edge."""

    def __init__(self):
        self.stored = 0
        self.reset()

    def reset(self):
        self.fifo = deque()
        self.slice = None
        self.drop_count = 0
        self.pending = False
        self.overflow = False
        self.reset_previous = False
        self.lost = []

    def step(self, write, tready, chan_reset, clear):
        """write is None or (id, (bit, reliability, locked, discontinuity)). Returns the beat taken."""
        reset_edge = chan_reset and not self.reset_previous
        self.reset_previous = chan_reset
        level = len(self.fifo)
        taken = self.slice if (self.slice is not None and tready) else None
        load = (self.slice is None or tready) and level > 0 and not reset_edge

        increment = 0
        dropped = False
        if reset_edge:
            increment = level + (1 if write is not None else 0)
            self.lost += [identity for identity, _ in self.fifo]
            if write is not None:
                self.lost.append(write[0])
            self.fifo.clear()
            self.pending = True
        if load:
            self.slice = self.fifo.popleft()
        elif taken is not None:
            self.slice = None
        if write is not None and not reset_edge:
            if level == FIFO_DEPTH:
                dropped = True
                increment = 1
                self.lost.append(write[0])
                self.pending = True
            else:
                identity, (bit, reliability, locked, discontinuity) = write
                self.fifo.append((identity, (bit, reliability, locked, int(discontinuity or self.pending))))
                self.stored += 1
                self.pending = False

        if clear:
            self.drop_count = increment
        elif increment:
            self.drop_count = min(self.drop_count + increment, COUNTER_MAX)
        self.overflow = dropped
        return taken


# Bench

class EdgeCounter:
    """Counts rising edges of a gated clock."""

    def __init__(self, signal):
        self.count = 0
        cocotb.start_soon(self._run(signal))

    async def _run(self, signal):
        while True:
            await RisingEdge(signal)
            self.count += 1


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = OutBufferModel()
        self.source = TracebackSource(rng)
        self.send = deque()
        self.expected_writes = deque()
        self.presented = None
        self.symbol_gap = 0.2
        self.tready = lambda: 1
        self.next_id = 0
        self.cycles = 0
        self.stats = {"written": 0, "delivered": 0, "dropped": 0, "discarded": 0, "resets": 0, "artm": 0}
        self.segment_start()

    def segment_start(self):
        self.written = 0
        self.delivered = []
        self.delivered_ids = []
        self.cleared_total = 0
        self.accounting = True
        self.last_delivered_id = None
        self.segment_first_id = self.next_id

    # Inputs of the next cycle
    def present_symbol(self, core_reset):
        dut = self.dut
        if core_reset:
            self.presented = None
            dut.symbol_valid.value = 0
            return
        if self.presented is None and (self.send or self.source.queue) and self.rng.random() >= self.symbol_gap:
            if not self.send:
                block = self.source.queue.popleft()
                for position, symbol in enumerate(reversed(block)):
                    self.send.append((symbol, position == len(block) - 1))
                bits = []
                for symbol in block:
                    bits += symbol_bits(symbol)
                self.expected_writes.extend(bits)
                self.stats["artm"] += int(block[0]["mode"] == MODE_ARTM)
            self.presented = self.send.popleft()
        if self.presented is None:
            dut.symbol_valid.value = 0
            return
        symbol, last = self.presented
        dut.symbol_valid.value = 1
        dut.symbol_count.value = symbol["count"]
        dut.symbol_state.value = symbol["state"]
        dut.symbol_decision.value = symbol["decision"]
        dut.symbol_margin.value = symbol["margin"]
        dut.symbol_locked.value = symbol["locked"]
        dut.symbol_trellis_first.value = symbol["first"]
        dut.symbol_mode.value = symbol["mode"]
        dut.symbol_block_last.value = int(last)
        if int(dut.symbol_ready.value):
            self.presented = None

    def check_outputs(self):
        dut = self.dut
        model = self.model
        valid = int(dut.m_axis_tvalid.value)
        assert valid == int(model.slice is not None), f"cycle {self.cycles}: tvalid {valid}"
        if valid:
            bit, reliability, locked, discontinuity = model.slice[1]
            assert int(dut.m_axis_tdata.value) == (reliability << 4) | bit, (
                f"cycle {self.cycles}: tdata {int(dut.m_axis_tdata.value):#x}, expected {(reliability << 4) | bit:#x}"
            )
            assert int(dut.m_axis_tuser.value) == (locked << 1) | discontinuity, (
                f"cycle {self.cycles}: tuser {int(dut.m_axis_tuser.value)}, expected {(locked << 1) | discontinuity}"
            )
        assert int(dut.drop_count.value) == model.drop_count, (
            f"cycle {self.cycles}: drop count {int(dut.drop_count.value)}, expected {model.drop_count}"
        )
        assert int(dut.overflow.value) == int(model.overflow), f"cycle {self.cycles}: overflow"

    def read_write(self):
        """The bit the bit output writes this cycle, checked against the symbol stream."""
        dut = self.dut
        if not int(dut.write_valid.value):
            return None
        entry = (
            int(dut.write_bit.value),
            int(dut.write_reliability.value),
            int(dut.write_locked.value),
            int(dut.write_discontinuity.value),
        )
        assert self.expected_writes, f"cycle {self.cycles}: write {entry} with no symbol left"
        expected = self.expected_writes.popleft()
        assert entry == expected, f"cycle {self.cycles}: bit output wrote {entry}, expected {expected}"
        return entry

    async def cycle(self, tready=None, chan_reset=0, core_reset=False, clear=0, block_reset=False, preset=None):
        """Check the current cycle, drive the next one and step the model over its rising edge."""
        dut = self.dut
        self.check_outputs()
        entry = self.read_write()

        # The drop counter can be preset through the simulator, which ends the accounting
        if preset is not None:
            dut.u_out_buffer.drop_count_q.value = preset
            self.model.drop_count = preset
            self.accounting = False

        if block_reset:
            dut.rst_n.value = 0
            self.model.reset()
            self.source.drop()
            self.send.clear()
            self.expected_writes.clear()
            self.presented = None
            dut.symbol_valid.value = 0
            dut.m_axis_tready.value = self.rng.getrandbits(1)
            dut.drop_clear.value = self.rng.getrandbits(1)
            dut.chan_reset.value = 0
            dut.chan_rst_n.value = 1
            await FallingEdge(dut.clk)
            self.cycles += 1
            return

        dut.rst_n.value = 1
        dut.chan_rst_n.value = int(not core_reset)
        dut.chan_reset.value = chan_reset
        dut.drop_clear.value = clear
        ready = self.tready() if tready is None else tready
        dut.m_axis_tready.value = ready
        if clear:
            self.cleared_total += int(dut.drop_count.value)

        # A core reset clears the write register at once, so the bit never reaches the FIFO
        write = None
        if core_reset:
            self.send.clear()
            self.expected_writes.clear()
            self.source.drop()
        elif entry is not None:
            write = (self.next_id, entry)
            self.next_id += 1
            self.written += 1
            self.stats["written"] += 1
        self.present_symbol(core_reset)

        lost_before = len(self.model.lost)
        taken = self.model.step(write, ready, chan_reset, clear)
        if len(self.model.lost) > lost_before:
            kind = "discarded" if chan_reset else "dropped"
            self.stats[kind] += len(self.model.lost) - lost_before
        if taken is not None:
            self.deliver(*taken)
        await FallingEdge(dut.clk)
        self.cycles += 1

    def deliver(self, identity, entry):
        """A beat taken at m_axis, checked for order and the discontinuity rule."""
        if self.last_delivered_id is not None:
            assert identity > self.last_delivered_id, "beats out of order"
        previous = self.segment_first_id - 1 if self.last_delivered_id is None else self.last_delivered_id
        gap = identity != previous + 1
        if gap:
            assert entry[3] == 1, f"bit {identity} after a gap has no discontinuity flag"
        self.last_delivered_id = identity
        self.delivered_ids.append(identity)
        self.delivered.append(entry)
        self.stats["delivered"] += 1

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.chan_rst_n.value = 1
        dut.chan_reset.value = 0
        dut.symbol_valid.value = 0
        dut.m_axis_tready.value = 0
        dut.drop_clear.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
        for _ in range(self.rng.randint(2, 4)):
            await FallingEdge(dut.clk)
        self.segment_start()

    async def drain(self):
        """Sink at full rate until every symbol has left, then close the accounting of the segment."""
        idle = 0
        while self.send or self.source.queue or self.presented or self.expected_writes or \
                self.model.fifo or self.model.slice is not None or idle < 8:
            before = self.stats["delivered"] + self.stats["written"]
            await self.cycle(tready=1)
            progress = self.stats["delivered"] + self.stats["written"] != before
            idle = 0 if progress else idle + 1
            assert idle < WATCHDOG_CYCLES, "no progress while draining"
        self.close_segment()

    def close_segment(self, in_buffer=0):
        """Every bit written was delivered once, in order, or counted (or is still buffered)."""
        assert self.delivered_ids == sorted(set(self.delivered_ids))
        if not self.accounting:
            return
        counted = self.cleared_total + int(self.dut.drop_count.value)
        assert self.written == len(self.delivered) + counted + in_buffer, (
            f"{self.written} bits written, {len(self.delivered)} delivered, {counted} counted, "
            f"{in_buffer} in the buffer"
        )

    async def block_reset(self, cycles):
        self.close_segment(in_buffer=len(self.model.fifo) + int(self.model.slice is not None))
        for _ in range(cycles):
            await self.cycle(block_reset=True)
        self.segment_start()


def tready_policy(rng, kind):
    if kind == "free":
        return lambda: int(rng.random() < 0.95)
    if kind == "random":
        return lambda: rng.getrandbits(1)
    if kind == "slow":
        return lambda: int(rng.random() < 0.1)
    return lambda: 0


@cocotb.test()
async def output_random(dut):
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    bench = Bench(dut, rng)
    await bench.start()
    block_reset_at = rng.randint(8, 14)

    for phase in range(28):
        kind = rng.choice(["free", "random", "random", "slow", "stall"])
        if phase in (2, 17):
            kind = "stall"
        bench.tready = tready_policy(rng, kind)
        bench.symbol_gap = rng.choice([0.0, 0.2, 0.6])
        length = rng.randint(150, 700) if kind != "stall" else rng.randint(600, 900)
        for _ in range(3):
            bench.source.new_trellis()
        for step in range(length):
            if len(bench.source.queue) < 2:
                bench.source.new_trellis()
            clear = int(rng.random() < 0.004)
            if rng.random() < 0.0008:
                # Channel reset, as a level or a single-cycle pulse
                bench.stats["resets"] += 1
                hold = rng.randint(1, 6)
                pulse = rng.getrandbits(1)
                for index in range(hold):
                    await bench.cycle(chan_reset=int(index == 0 or not pulse), core_reset=True, clear=clear)
                    clear = 0
                bench.source.new_trellis()
                await bench.cycle(tready=1)
            elif rng.random() < 0.0008:
                # Channel reset pulse alone, landing on whatever the bit output writes
                bench.stats["resets"] += 1
                await bench.cycle(chan_reset=1, clear=clear)
            else:
                await bench.cycle(clear=clear)
        if phase == block_reset_at:
            await bench.block_reset(rng.randint(1, 4))
            bench.source.new_trellis()
            await bench.cycle(tready=1)

    await bench.drain()
    dut._log.info("%s in %d cycles", bench.stats, bench.cycles)
    assert bench.stats["dropped"] > 0 and bench.stats["discarded"] > 0 and bench.stats["artm"] > 0


@cocotb.test()
async def output_channel_reset(dut):
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    bench = Bench(dut, rng)
    await bench.start()
    bench.symbol_gap = 0.0
    bench.control_edges = EdgeCounter(dut.u_out_buffer.control_clk)
    fifo_edges = EdgeCounter(dut.u_out_buffer.fifo_clk)
    stored = bench.model.stored

    for pulse, stalled in ((0, True), (1, True), (0, False), (1, False)):
        # Fill the FIFO behind a presented beat
        bench.tready = lambda: 0
        for _ in range(4):
            bench.source.new_trellis(normal_blocks=3, final_length=40)
        while len(bench.model.fifo) < 100:
            await bench.cycle()
        beat = (int(dut.m_axis_tdata.value), int(dut.m_axis_tuser.value))
        assert int(dut.m_axis_tvalid.value) == 1
        drops_before = int(dut.drop_count.value)
        level = len(bench.model.fifo)
        delivered = bench.stats["delivered"]

        # Reset with the sink stalled or running. A stalled beat stays, and the FIFO is counted.
        # With the sink stalled the output side has work only in the first cycle of the reset.
        hold = rng.randint(10, 20)
        control_edges = bench.control_edges.count
        for index in range(hold):
            await bench.cycle(tready=int(not stalled), chan_reset=int(index == 0 or not pulse), core_reset=True)
            assert int(dut.m_axis_tvalid.value) == int(stalled)
            if stalled:
                assert (int(dut.m_axis_tdata.value), int(dut.m_axis_tuser.value)) == beat
        assert int(dut.drop_count.value) - drops_before == level
        assert len(bench.model.fifo) == 0
        if stalled:
            assert bench.control_edges.count - control_edges <= 2, "output side clocked while idle"

        # TREADY in the first cycle after the reset takes the presented beat
        bench.source.new_trellis(first=0, normal_blocks=1, final_length=30)
        await bench.cycle(tready=1)
        assert bench.stats["delivered"] == delivered + 1

        # The first bit written after the reset carries the flag although its trellis flag is clear
        bench.tready = lambda: 0
        while not bench.model.fifo:
            await bench.cycle()
        assert bench.model.fifo[0][1][3] == 1
        bench.tready = lambda: 1
        while bench.model.fifo or bench.model.slice is not None:
            await bench.cycle()
        assert bench.delivered[delivered + 1][3] == 1

    # Idle with nothing presented: no clock edge on either group
    await bench.drain()
    control_edges = bench.control_edges.count
    for _ in range(50):
        await bench.cycle(tready=rng.getrandbits(1))
    assert bench.control_edges.count == control_edges, "output side clocked while idle"
    assert fifo_edges.count == bench.model.stored - stored, (
        f"{fifo_edges.count} FIFO clock edges for {bench.model.stored - stored} writes"
    )
    dut._log.info("%s in %d cycles", bench.stats, bench.cycles)


@cocotb.test()
async def output_drop_counter(dut):
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    bench = Bench(dut, rng)
    await bench.start()
    bench.symbol_gap = 0.0
    bench.tready = lambda: 0

    # Overflow, then a clear in a cycle that drops a bit
    for _ in range(6):
        bench.source.new_trellis(normal_blocks=4, final_length=REVERSAL_DEPTH)
    while len(bench.model.fifo) < FIFO_DEPTH or not int(dut.write_valid.value):
        await bench.cycle()
    assert int(dut.drop_count.value) == 0
    await bench.cycle(clear=1)
    assert int(dut.drop_count.value) == 1
    assert int(dut.overflow.value) == 1

    # A clear with no drop gives 0, and the count grows again after it
    while int(dut.write_valid.value):
        await bench.cycle()
    await bench.cycle(clear=1)
    assert int(dut.drop_count.value) == 0
    while int(dut.drop_count.value) < 20:
        await bench.cycle()

    # The counter saturates. It is preset through the simulator, with the sink still stalled.
    await bench.cycle(preset=COUNTER_MAX - 5)
    for _ in range(3):
        bench.source.new_trellis(normal_blocks=4, final_length=REVERSAL_DEPTH)
    while bench.stats["dropped"] < 200:
        await bench.cycle()
    assert int(dut.drop_count.value) == COUNTER_MAX

    # A channel reset that meets a clear leaves the number discarded in that cycle
    await bench.cycle(chan_reset=1, core_reset=True, clear=1)
    assert int(dut.drop_count.value) == FIFO_DEPTH
    await bench.cycle()
    bench.tready = lambda: 1
    bench.source.new_trellis()
    await bench.drain()
    dut._log.info("%s in %d cycles", bench.stats, bench.cycles)
