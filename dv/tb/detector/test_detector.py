# Detector group testbench: branch metrics, ACS and survivor memory against a Python Viterbi

import math
import random
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from cwmodel import fixed_artm, fixed_pcmfm

import cw_runner
from cw_runner import BUILD_ROOT, REPO_ROOT

UNIT_LISTS = ["rtl/cw_branch_metric.f", "rtl/cw_acs.f", "rtl/cw_survivor.f"]
CLOCK_PERIOD_NS = 2

MIL, TG, PCMFM, ARTM = 0, 1, 2, 3
DEPTHS = (16, 24, 32, 40, 48)
PM_BITS = 24
LOCK_DISTANCE_MAX = (1 << 20) - 1
PHASE_BITS = 16
QUARTER_TURN = 1 << 14
CLASS_FLOOR = 1 << 18
BLOCK = 8
RESERVED = 4


# Fixed-point helpers

def wrap(value, bits):
    return value & ((1 << bits) - 1)


def to_signed(value, bits):
    value = wrap(value, bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def rsh(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def beats(a, b):
    return to_signed(a - b, PM_BITS) > 0


# Branch metrics and zero-delay decision, SOQPSK

def hypotheses(y0, y1):
    """H(alpha) as (i, q) for alpha -1, 0, +1."""
    k_i = rsh(y1[0] * 23170, 15)
    k_q = rsh(y1[1] * 23170, 15)
    return {
        -1: (-y0[1] + k_i - k_q, y0[0] + k_i + k_q),
        0: (y0[0] + k_i, y0[1] + k_q),
        1: (y0[1] + k_i + k_q, -y0[0] + k_q - k_i),
    }


# Carrier phase: record m is turned by R(m) = Theta(m - 3), by 0 for the first three records after reset,
# with cos and sin of the NCO table at R[31:22]. PCM/FM adds r = R[31:16] to its phases instead.
THETA_DELAY = 3
SINE = [int(math.floor(16383 * math.sin(2 * math.pi * (a + 0.5) / 1024) + 0.5)) for a in range(256)]


def turn(pair, theta):
    p = (theta >> 22) & 0x3FF
    low, high = SINE[p & 0xFF], SINE[255 - (p & 0xFF)]
    cos, sin = [(high, low), (-low, high), (-high, -low), (low, -high)][p >> 8]
    i, q = pair
    return (saturate(rsh(i * cos + q * sin, 14), 16), saturate(rsh(q * cos - i * sin, 14), 16))


def derotate(value, phase):
    """exp(-j * phase) * value, phase a whole number of quarter turns in 2^-16 turn."""
    i, q = value
    return [(i, q), (q, -i), (-i, -q), (-q, i)][(phase >> 14) & 3]


# Trellis shapes of doc/numerics.rst. SOQPSK is written out here, PCM/FM and ARTM run the bit-exact
# models. The harness leaves the ARTM energy gain and every PCM/FM table at zero.

def state_count(mode):
    return {MIL: 4, TG: 4, PCMFM: 4, ARTM: 32}.get(mode, 2)


def lanes(mode, state, parity):
    """Predecessor and alpha (None outside SOQPSK) of every candidate of an ending state."""
    if mode == PCMFM:
        return [(2 * (state & 1) + lane, None) for lane in range(2)]
    if mode == ARTM:
        before = 5 - parity
        return [(4 * (((state >> 2) - before * lane) % 8) + lane, None) for lane in range(4)]
    # SOQPSK state 2k + s, both candidates in class k
    base, sign = state & 2, state & 1
    return [(base + sign, 1 if sign == 0 else -1), (base + 1 - sign, 0)]


def start_phases(count):
    return [QUARTER_TURN * (((state >> 1) + state) & 1) for state in range(count)]


def clamp_depth(depth):
    return min(48, max(16, depth & ~7))


@dataclass
class Symbol:
    count: int
    parity: int
    epoch: int
    flush: int
    sample_index: int
    y0: tuple
    y1: tuple
    y2: tuple
    el: tuple
    mode: int
    depth: int
    margin_shift: int
    parity_offset: int
    acquisition: int = 0


class Trellis:
    def __init__(self, mode, depth):
        self.mode = mode
        self.depth = clamp_depth(depth)
        self.symbols = []
        self.released = 0


class SurvivorModel:
    """Block traceback every 8 symbols and the final traceback at a flush."""

    def __init__(self, locked):
        self.locked = locked
        self.trellis = None
        self.traced = []

    def add(self, symbol, decisions, margins, best_state):
        if symbol.flush or self.trellis is None:
            if self.trellis is not None:
                last = len(self.trellis.symbols) - 1
                self.traceback(last, last - self.trellis.released + 1, last)
            self.trellis = Trellis(symbol.mode, symbol.depth)
        trellis = self.trellis
        trellis.symbols.append((decisions, margins, best_state, symbol.parity, symbol.count))
        r = len(trellis.symbols) - 1
        if r % BLOCK == BLOCK - 1 and r >= trellis.depth + BLOCK - 1:
            self.traceback(r, trellis.depth + BLOCK, r - trellis.depth)
            trellis.released = r - trellis.depth + 1

    def traceback(self, start, steps, newest_out):
        trellis = self.trellis
        state = trellis.symbols[start][2]
        oldest = start - steps + 1
        for r in range(start, oldest - 1, -1):
            decisions, margins, _, parity, count = trellis.symbols[r]
            decision = decisions[state]
            if r <= newest_out:
                self.traced.append((count, state, decision, margins[state], self.locked(count),
                                    int(r == 0), trellis.mode, int(r == oldest)))
            state = lanes(trellis.mode, state, parity)[decision][0]


class DetectorModel:
    """Bit-exact branch metrics and ACS feeding the survivor model. SOQPSK is written from
    doc/numerics.rst, PCM/FM and ARTM step the models of cwmodel with the harness settings."""

    def __init__(self, locked):
        self.metrics = None
        self.phases = None
        self.best_metric = 0
        self.loops = []
        self.survivor = SurvivorModel(locked)
        self.traced = self.survivor.traced
        self.artm = fixed_artm.ArtmTrellis(0)
        self.pcmfm = fixed_pcmfm.PcmfmTrellis(fixed_pcmfm.PcmfmRegisters(
            np.zeros(7, dtype=np.int64), np.zeros((8, 2), dtype=np.int64), np.zeros(8, dtype=np.int64), 0))

    def step(self, symbol, theta, gear=(0, 0)):
        if symbol.mode in (PCMFM, ARTM):
            self.step_model(symbol, theta, gear)
            return
        n = state_count(symbol.mode)
        if symbol.flush or self.metrics is None:
            self.metrics = [0] * n
            self.phases = start_phases(n)
            self.best_metric = 0
        table = hypotheses(turn(symbol.y0, theta), turn(symbol.y1, theta))

        floor = wrap(self.best_metric - CLASS_FLOOR, PM_BITS)
        floored = [floor if to_signed(metric - floor, PM_BITS) < 0 else metric for metric in self.metrics]

        metrics, phases, decisions, margins = [], [], [], []
        best = None
        for state in range(n):
            candidates = []
            for lane, (predecessor, alpha) in enumerate(lanes(symbol.mode, state, symbol.parity)):
                branch = derotate(table[alpha], self.phases[predecessor])[0]
                candidates.append((wrap(floored[predecessor] + branch, PM_BITS), lane,
                                   predecessor, alpha))
            winner = candidates[0]
            for candidate in candidates[1:]:
                if beats(candidate[0], winner[0]):
                    winner = candidate
            others = [candidate for candidate in candidates if candidate is not winner]
            runner = others[0]
            for candidate in others[1:]:
                if beats(candidate[0], runner[0]):
                    runner = candidate
            difference = wrap(winner[0] - runner[0], PM_BITS)
            metrics.append(winner[0])
            phases.append(wrap(self.phases[winner[2]] + winner[3] * QUARTER_TURN, PHASE_BITS))
            decisions.append(winner[1])
            margins.append(min(15, difference >> symbol.margin_shift))
            if best is None or beats(winner[0], best[0]):
                best = (winner[0], state, winner)

        _, best_state, (_, lane, predecessor, alpha) = best
        turn_value = theta
        theta = self.phases[predecessor]
        correlation = derotate(table[alpha], theta)
        timing = derotate(turn(symbol.el, turn_value), wrap(theta + alpha * QUARTER_TURN, PHASE_BITS))[0]
        self.loops.append((symbol.sample_index, symbol.count, symbol.parity, symbol.epoch,
                           symbol.flush, best_state, lane, correlation[0], correlation[1], timing, 0, 0))
        self.metrics, self.phases = metrics, phases
        self.best_metric = best[0]
        self.survivor.add(symbol, decisions, margins, best_state)

    def step_model(self, symbol, theta, gear):
        """PCM/FM keeps its delay lines across trellises and epochs, as the unit does until reset. An ARTM
        record of an epoch with the acquisition on runs the fine phase with the gear sent with Theta(n - 3),
        and every other record drops that gear."""
        self.metrics = None
        psp_on, psp_rate = gear if (symbol.mode == ARTM and symbol.acquisition) else (0, 0)
        if symbol.mode == ARTM:
            if symbol.flush:
                self.artm.flush()
            records = np.array([turn(pair, theta) for pair in (symbol.y0, symbol.y1, symbol.y2, symbol.el)],
                               dtype=np.int64)[None]
            result = self.artm.step(records, symbol.parity, symbol.margin_shift,
                                    sine_table=bool(symbol.acquisition), psp_on=psp_on, psp_rate=psp_rate)
        else:
            if symbol.flush:
                self.pcmfm.flush()
            result = self.pcmfm.step(np.array([symbol.y0], dtype=np.int64),
                                     np.array([symbol.el], dtype=np.int64), symbol.margin_shift, theta >> 16)
        best_state = int(result.best_state[0])
        self.loops.append((symbol.sample_index, symbol.count, symbol.parity, symbol.epoch, symbol.flush,
                           best_state, int(result.decision[0]), int(result.correlation[0, 0]),
                           int(result.correlation[0, 1]), int(result.timing_error[0]),
                           min(int(result.best_distance[0]), LOCK_DISTANCE_MAX) if symbol.mode == ARTM else 0,
                           int(result.psp_step[0]) if symbol.mode == ARTM else 0))
        self.survivor.add(symbol, [int(d) for d in result.decisions[0]], [int(m) for m in result.margins[0]],
                          best_state)


# Stimulus

def random_pair(rng, amplitude):
    if rng.random() < 0.02:
        return (rng.choice((-32768, 32767)), rng.choice((-32768, 32767)))
    return (rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))


@dataclass
class Epoch:
    length: int
    mode: int
    depth: int
    margin_shift: int
    parity_offset: int
    flush: bool = True
    flush_rate: float = 0.0
    acquisition: int = 0


def make_symbols(rng, epochs, records=None):
    """Tagged records for a list of epochs. The first symbol always carries the flush flag."""
    symbols = []
    count = 0
    epoch_bit = 0
    for index, epoch in enumerate(epochs):
        if index > 0:
            epoch_bit ^= 1
        amplitude = rng.choice((3000, 12000, 32767))
        for position in range(epoch.length):
            flush = (count == 0) or (position == 0 and epoch.flush) or (
                position > 0 and rng.random() < epoch.flush_rate)
            if records is not None:
                y0, y1, y2, el = records[len(symbols)]
            else:
                y0, y1, y2, el = (random_pair(rng, amplitude) for _ in range(4))
            symbols.append(Symbol(
                count=wrap(count, 16), parity=(count + epoch.parity_offset) & 1, epoch=epoch_bit,
                flush=int(flush), sample_index=wrap(4 * count + rng.randint(0, 3), 16),
                y0=y0, y1=y1, y2=y2, el=el, mode=epoch.mode, depth=epoch.depth,
                margin_shift=epoch.margin_shift, parity_offset=epoch.parity_offset,
                acquisition=epoch.acquisition))
            count += 1
    return symbols


def flush_tail(rng, symbols, epoch):
    """One flushing symbol in a new epoch after the others, so the last trellis is traced out."""
    count = len(symbols)
    return symbols + [Symbol(
        count=wrap(count, 16), parity=(count + epoch.parity_offset) & 1,
        epoch=symbols[-1].epoch ^ 1, flush=1, sample_index=wrap(4 * count, 16),
        y0=random_pair(rng, 8000), y1=random_pair(rng, 8000), y2=(0, 0), el=(0, 0),
        mode=epoch.mode, depth=epoch.depth, margin_shift=epoch.margin_shift,
        parity_offset=epoch.parity_offset)]


def soqpsk_mil_transmitter(bits, amplitude=3000):
    """Noise-free SOQPSK-MIL at 4 samples per symbol through the g0 and g1 matched filters."""
    sign = 0
    alphas = []
    for bit in bits:
        alpha = (-1) ** sign * bit
        alphas.append(alpha)
        sign = (sign + alpha + 1) % 2
    samples = []
    phase = 0.0
    for alpha in alphas + [0, 0]:
        for i in range(4):
            samples.append(phase + math.pi / 2 * alpha * i / 4)
        phase += math.pi / 2 * alpha
    signal = [complex(math.cos(p), math.sin(p)) for p in samples]
    g0 = [math.sin(math.pi * t / 8) ** 2 if t < 4 else math.cos(math.pi * (t - 4) / 8) ** 2
          for t in range(8)]
    g1 = [0.5 * math.sin(math.pi * t / 4) for t in range(4)]
    records = []
    for n in range(len(bits)):
        y0 = amplitude * sum(signal[4 * n + t] * g0[t] for t in range(8))
        y1 = amplitude * sum(signal[4 * n + t] * g1[t] for t in range(4))
        records.append(((round(y0.real), round(y0.imag)), (round(y1.real), round(y1.imag)),
                        (0, 0), (0, 0)))
    return records


def locked_flags(seed):
    rng = random.Random(seed)
    flags = [rng.random() < 0.5 for _ in range(1 << 16)]
    return lambda count: int(flags[count])


# Bench

def value_of(signal, bits=None):
    value = int(signal.value)
    return to_signed(value, bits) if bits else value


class Bench:
    def __init__(self, dut, rng, locked, gap_max=3, ready_rate=0.8, stall_rate=0.0,
                 seq_delay_max=20, random_theta=True, gear_rate=0.0):
        self.dut = dut
        self.rng = rng
        self.random_theta = random_theta
        self.gear_rate = gear_rate
        self.locked = locked
        self.gap_max = gap_max
        self.ready_rate = ready_rate
        self.stall_rate = stall_rate
        self.seq_delay_max = seq_delay_max
        self.cycle = 0
        self.mf_refused = 0
        self.mf_refused_in_stall = 0
        self.traced = []
        self.accepted = []
        self.tracebacks = []
        self.traceback_start = None

    def set_config(self, symbol):
        self.dut.cfg_mode.value = symbol.mode
        self.dut.cfg_traceback_depth.value = symbol.depth
        self.dut.cfg_margin_shift.value = symbol.margin_shift
        self.dut.cfg_parity_offset.value = symbol.parity_offset
        self.dut.cfg_artm_acq_enable.value = symbol.acquisition

    def drive_record(self, symbol):
        dut = self.dut
        dut.mf_valid.value = 1
        dut.mf_sample_index.value = symbol.sample_index
        dut.mf_count.value = symbol.count
        dut.mf_parity.value = symbol.parity
        dut.mf_epoch.value = symbol.epoch
        dut.mf_flush.value = symbol.flush
        for name, pair in (("y0", symbol.y0), ("y1", symbol.y1), ("y2", symbol.y2),
                           ("el", symbol.el)):
            getattr(dut, f"mf_{name}_i").value = wrap(pair[0], 16)
            getattr(dut, f"mf_{name}_q").value = wrap(pair[1], 16)

    def idle_inputs(self):
        dut = self.dut
        dut.mf_valid.value = 0
        dut.seq_valid.value = 0
        dut.seq_locked.value = 0
        dut.theta_valid.value = 0
        dut.theta_psp_on.value = 0
        dut.theta_psp_rate.value = 0
        dut.bitout_ready.value = 0

    async def reset(self, first_symbol, cycles=4):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.idle_inputs()
        self.set_config(first_symbol)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.mf_ready.value) == 0, "mf_ready high in reset"
            assert int(dut.loops_valid.value) == 0, "loop input valid in reset"
            assert int(dut.bitout_valid.value) == 0, "traced symbol valid in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, symbols, limit, stop_after=None):
        """Drive every symbol and compare each loop input and traced symbol with the model.

        With stop_after the run ends early after that many loop inputs, with traffic in flight."""
        dut = self.dut
        rng = self.rng
        model = DetectorModel(self.locked)
        thetas = [rng.getrandbits(32) if self.random_theta else 0 for _ in symbols]
        gears = [self.random_gear() for _ in symbols]
        for index, symbol in enumerate(symbols):
            model.step(symbol, thetas[index - THETA_DELAY] if index >= THETA_DELAY else 0,
                       gears[index - THETA_DELAY] if index >= THETA_DELAY else (0, 0))

        index = 0
        presenting = False
        gap = 0
        epoch_start = None
        loops_received = 0
        traced_received = 0
        seq_queue = deque()
        seq_due = 0
        stall = 0
        quiet = 0
        start_cycle = self.cycle

        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle - start_cycle < limit, (
                f"watchdog: {index}/{len(symbols)} records, {loops_received}/{len(model.loops)} "
                f"loop inputs, {traced_received}/{len(model.traced)} traced symbols")

            # Matched-filter records, a new epoch only once every unit holds the last one
            if not presenting and index < len(symbols):
                symbol = symbols[index]
                new_epoch = index > 0 and symbol.epoch != symbols[index - 1].epoch
                if gap > 0:
                    gap -= 1
                elif not new_epoch or loops_received > epoch_start:
                    if new_epoch or index == 0:
                        epoch_start = index
                        self.set_config(symbol)
                    self.drive_record(symbol)
                    presenting = True
            if not presenting:
                dut.mf_valid.value = 0

            # Locked flags and the carrier phase, one per symbol in order
            if seq_queue and seq_queue[0][1] <= self.cycle:
                count, _, position = seq_queue.popleft()
                dut.seq_valid.value = 1
                dut.seq_locked.value = self.locked(count)
                dut.theta_valid.value = 1
                dut.theta_count.value = count
                dut.theta_value.value = thetas[position]
                dut.theta_psp_on.value, dut.theta_psp_rate.value = gears[position]
            else:
                dut.seq_valid.value = 0
                dut.theta_valid.value = 0

            # Bit output back-pressure with long stalls
            if stall > 0:
                stall -= 1
                ready = 0
            elif rng.random() < self.stall_rate:
                stall = rng.randint(100, 900)
                ready = 0
            else:
                ready = int(rng.random() < self.ready_rate)
            dut.bitout_ready.value = ready

            await ReadOnly()

            if presenting:
                if int(dut.mf_ready.value):
                    presenting = False
                    self.accepted.append(self.cycle)
                    index += 1
                    gap = rng.randint(0, self.gap_max) if rng.random() < 0.5 else 0
                else:
                    self.mf_refused += 1
                    if stall > 0:
                        self.mf_refused_in_stall += 1

            if int(dut.loops_valid.value):
                got = (value_of(dut.loops_sample_index), value_of(dut.loops_count),
                       value_of(dut.loops_parity), value_of(dut.loops_epoch),
                       value_of(dut.loops_flush), value_of(dut.loops_best_state),
                       value_of(dut.loops_decision), value_of(dut.loops_correlation_i, 20),
                       value_of(dut.loops_correlation_q, 20), value_of(dut.loops_timing_error, 20),
                       value_of(dut.loops_best_distance), value_of(dut.loops_psp_step, 12))
                assert loops_received < len(model.loops), f"extra loop input {got}"
                expected = model.loops[loops_received]
                assert got == expected, (
                    f"loop input {loops_received}: got {got}, expected {expected}")
                seq_due = max(seq_due + 1, self.cycle + rng.randint(1, self.seq_delay_max))
                seq_queue.append((got[1], seq_due, loops_received))
                loops_received += 1

            if int(dut.bitout_valid.value) and ready:
                got = (value_of(dut.bitout_count), value_of(dut.bitout_state),
                       value_of(dut.bitout_decision), value_of(dut.bitout_margin),
                       value_of(dut.bitout_locked), value_of(dut.bitout_trellis_first),
                       value_of(dut.bitout_mode), value_of(dut.bitout_block_last))
                assert traced_received < len(model.traced), f"extra traced symbol {got}"
                expected = model.traced[traced_received]
                assert got == expected, (
                    f"traced symbol {traced_received}: got {got}, expected {expected}")
                traced_received += 1
                self.traced.append(got)

            self.watch_traceback()

            if stop_after is not None and loops_received >= stop_after:
                return model, traced_received
            done = (index == len(symbols) and loops_received == len(model.loops)
                    and traced_received == len(model.traced) and not seq_queue)
            quiet = quiet + 1 if done else 0
            if quiet > 300:
                return model, traced_received

    def random_gear(self):
        """psp_on and psp_rate sent with one Theta, the rate mostly in the working range."""
        rng = self.rng
        if not self.gear_rate:
            return (0, 0)
        rate = rng.randrange(32) if rng.random() < 0.15 else rng.randrange(9)
        return (int(rng.random() < self.gear_rate), rate)

    def watch_traceback(self):
        """Length in cycles and kind of every traceback job."""
        survivor = self.dut.u_survivor
        active = int(survivor.tb_active_q.value)
        if active and self.traceback_start is None:
            self.traceback_start = (self.cycle, int(survivor.tb_final_q.value),
                                    int(survivor.mode_q.value), int(survivor.depth_q.value) * 8)
        elif not active and self.traceback_start is not None:
            begin, final, mode, depth = self.traceback_start
            self.tracebacks.append((mode, depth, final, self.cycle - begin))
            self.traceback_start = None


async def start_bench(dut, seed, **options):
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    rng = random.Random(seed)
    return Bench(dut, rng, locked_flags(seed), **options), rng


def random_epochs(rng, modes, count, lengths, flush_rate=0.0):
    epochs = []
    for index in range(count):
        mode = rng.choice(modes)
        previous = epochs[-1] if epochs else None
        depth = rng.choice(DEPTHS)
        flushing = previous is None or mode != previous.mode or rng.random() < 0.6
        if not flushing:
            depth = previous.depth
        epochs.append(Epoch(
            length=rng.randint(*lengths), mode=mode, depth=depth,
            margin_shift=rng.randint(0, 15), parity_offset=rng.randint(0, 1) if flushing else
            previous.parity_offset, flush=flushing, flush_rate=flush_rate))
    return epochs


# Tests

@cocotb.test()
async def soqpsk_random_records(dut):
    """Random SOQPSK records over MIL and TG epochs with depth changes, flushes and stalls."""
    bench, rng = await start_bench(dut, 101, gap_max=4, ready_rate=0.7, stall_rate=0.002)
    epochs = random_epochs(rng, (MIL, TG), 14, (60, 260), flush_rate=0.004)
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    model, traced = await bench.run(symbols, limit=400000)
    dut._log.info("%d symbols, %d traced, %d refused record cycles", len(symbols), traced,
                  bench.mf_refused)
    assert traced > 0.9 * len(symbols)


@cocotb.test()
async def soqpsk_mil_noise_free(dut):
    """Noise-free SOQPSK-MIL: every transmitted bit comes back from the traceback, except that a
    first bit 0 of a trellis may come back as 1."""
    bench, rng = await start_bench(dut, 202, gap_max=2, ready_rate=0.9, random_theta=False)
    epochs = []
    records = []
    bits = []
    firsts = []
    for depth in (16, 48, 24, 40, 32):
        length = rng.randint(100, 220)
        segment = [rng.randint(0, 1) for _ in range(length)]
        firsts.append(len(bits))
        bits += segment
        records += soqpsk_mil_transmitter(segment)
        epochs.append(Epoch(length, MIL, depth, 9, 0))
    symbols = make_symbols(rng, epochs, records)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=200000)
    decided = {entry[0]: 1 - entry[2] for entry in bench.traced}
    assert len(decided) == len(bits), "not every symbol was traced out"

    # The transmitter starts in state 0 at phase 0, and on its first symbol the path from state 1 at a
    # quarter turn with alpha -1 scores exactly as alpha 0 from state 0. The tie keeps candidate 0, so a
    # first bit 0 is read as 1.
    errors = [count for count, bit in enumerate(bits) if decided[count] != bit]
    first_errors = [count for count in errors if count in firsts]
    assert all(bits[count] == 0 for count in first_errors), "first bit 1 of a trellis lost"
    assert errors == first_errors, f"bit errors at {[c for c in errors if c not in firsts][:10]}"
    dut._log.info("%d bits, %d first bits of a trellis read as 1 by the start tie", len(bits),
                  len(first_errors))


@cocotb.test()
async def pcmfm_artm_shapes(dut):
    """PCM/FM and ARTM through the bit-exact models, mode changes among all four modes, flushes."""
    bench, rng = await start_bench(dut, 303, gap_max=6, ready_rate=0.8)
    epochs = [
        Epoch(70, ARTM, 48, 0, 0),
        Epoch(90, ARTM, 16, 2, 1, flush_rate=0.02),
        Epoch(60, PCMFM, 24, 1, 0),
        Epoch(40, MIL, 32, 8, 1),
        Epoch(80, ARTM, 40, 0, 1),
        Epoch(50, PCMFM, 48, 0, 0, flush_rate=0.03),
        Epoch(50, TG, 16, 10, 0),
        Epoch(40, ARTM, 24, 0, 0),
    ]
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    model, traced = await bench.run(symbols, limit=200000)
    artm = sum(1 for symbol in symbols if symbol.mode == ARTM)
    dut._log.info("%d symbols, %d traced, %d of them ARTM", len(symbols), traced, artm)


@cocotb.test()
async def output_stall_backpressure(dut):
    """Long traced-output stalls fill the ring and hold the matched-filter input."""
    bench, rng = await start_bench(dut, 404, gap_max=0, ready_rate=0.5, stall_rate=0.01)
    epochs = [
        Epoch(300, MIL, 48, 4, 0),
        Epoch(200, ARTM, 48, 0, 0),
        Epoch(300, TG, 16, 6, 1),
        Epoch(150, ARTM, 16, 0, 1),
    ]
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=400000)
    dut._log.info("%d refused record cycles, %d during output stalls", bench.mf_refused,
                  bench.mf_refused_in_stall)
    assert bench.mf_refused_in_stall > 100, "output stalls never reached the input"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with symbols in flight, then a fresh run from symbol 0."""
    bench, rng = await start_bench(dut, 505, gap_max=2, ready_rate=0.6)
    for modes in ((MIL, TG), (ARTM,), (PCMFM, MIL)):
        epochs = random_epochs(rng, modes, 3, (40, 120))
        symbols = make_symbols(rng, epochs)
        symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
        await bench.reset(symbols[0], cycles=rng.randint(1, 5))
        await bench.run(symbols, limit=200000, stop_after=rng.randint(30, len(symbols) - 20))
    epochs = random_epochs(rng, (MIL, ARTM), 4, (40, 120))
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=200000)


@cocotb.test()
async def trellis_edges(dut):
    """Trellises of 1 and 2 symbols and flushes just before, at and after the first block end."""
    bench, rng = await start_bench(dut, 808, gap_max=3, ready_rate=0.6, seq_delay_max=60)
    epochs = []
    for mode in (MIL, ARTM, TG, PCMFM):
        for depth in (16, 48):
            for length in (1, 2, depth + 7, depth + 8, depth + 9, depth + 16, 1):
                epochs.append(Epoch(length, mode, depth, rng.randint(0, 15), rng.randint(0, 1)))
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    model, traced = await bench.run(symbols, limit=200000)
    dut._log.info("%d symbols in %d trellises, %d traced", len(symbols), len(epochs), traced)


@cocotb.test()
async def long_trellis(dut):
    """One trellis past 65,536 symbols, so the symbol count and the survivor counts wrap."""
    bench, rng = await start_bench(dut, 909, gap_max=0, ready_rate=1.0, seq_delay_max=8)
    symbols = make_symbols(rng, [Epoch(65536 + 300, MIL, 16, 6, 0)])
    symbols = flush_tail(rng, symbols, Epoch(1, TG, 24, 0, 0))
    await bench.reset(symbols[0])
    model, traced = await bench.run(symbols, limit=1500000)
    first = [entry[0] for entry in bench.traced if entry[5]]
    assert first == [0], f"trellis_first on symbols {first}"
    dut._log.info("%d symbols, %d traced", len(symbols), traced)


@cocotb.test()
async def steady_throughput(dut):
    """Records back to back with the output always ready: cycles per symbol against the budget."""
    bench, rng = await start_bench(dut, 606, gap_max=0, ready_rate=1.0, seq_delay_max=4)
    budgets = {MIL: 22, ARTM: 46}
    epochs = [Epoch(400, MIL, 48, 4, 0), Epoch(200, ARTM, 48, 0, 0)]
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    start = 0
    for epoch in epochs:
        window = bench.accepted[start + epoch.length // 2:start + epoch.length]
        cycles = (window[-1] - window[0]) / (len(window) - 1)
        dut._log.info("mode %d, depth %d: %.2f cycles per symbol", epoch.mode, epoch.depth, cycles)
        assert cycles <= budgets[epoch.mode], f"mode {epoch.mode} takes {cycles:.2f} cycles"
        start += epoch.length
    for mode, short_symbol in ((MIL, 18), (ARTM, 42)):
        blocks = [length for (m, _, final, length) in bench.tracebacks if m == mode and not final]
        finals = [length for (m, _, final, length) in bench.tracebacks if m == mode and final]
        dut._log.info("mode %d: block traceback %d to %d cycles, final %s", mode, min(blocks),
                      max(blocks), finals)
        assert max(blocks) <= BLOCK * short_symbol, f"mode {mode} traceback {max(blocks)} cycles"


@cocotb.test()
async def artm_fine_phase(dut):
    """ARTM with the acquisition on and a random gear with every carrier phase, among ARTM epochs with it off
    and the other modes, flushes inside epochs, then records back to back: every loop input with its
    fine-phase step and every traced symbol against the model, and the cycles per symbol."""
    bench, rng = await start_bench(dut, 707, gap_max=3, ready_rate=0.8, gear_rate=0.7)
    epochs = [
        Epoch(120, ARTM, 48, 0, 0, flush_rate=0.02, acquisition=1),
        Epoch(60, ARTM, 24, 1, 1),
        Epoch(90, ARTM, 32, 0, 1, acquisition=1),
        Epoch(40, PCMFM, 16, 0, 0),
        Epoch(30, TG, 16, 4, 0),
        Epoch(100, ARTM, 40, 2, 0, acquisition=1),
    ]
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    model, traced = await bench.run(symbols, limit=300000)
    steps = sum(1 for entry in model.loops if entry[-1] != 0)
    dut._log.info("%d symbols, %d traced, %d loop inputs with a fine-phase step not 0", len(symbols), traced,
                  steps)
    assert steps > 100, f"only {steps} loop inputs with a step"

    bench.gap_max = 0
    bench.ready_rate = 1.0
    bench.seq_delay_max = 4
    epochs = [Epoch(200, ARTM, 48, 0, 0, acquisition=1)]
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    bench.accepted = []
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    window = bench.accepted[100:200]
    cycles = (window[-1] - window[0]) / (len(window) - 1)
    dut._log.info("ARTM with the fine phase, depth 48: %.2f cycles per symbol", cycles)
    assert cycles <= 46, f"ARTM with the fine phase takes {cycles:.2f} cycles"


# Survivor memory alone, with random decisions for every trellis shape

class SurvivorBench:
    """Plays the ACS at its own pass timing with random decisions and margins."""

    def __init__(self, dut, rng, locked, ready_rate, stall_rate, flush_gate=None):
        self.dut = dut
        self.rng = rng
        self.locked = locked
        self.ready_rate = ready_rate
        self.stall_rate = stall_rate
        self.flush_gate = flush_gate
        self.cycle = 0

    async def reset(self, first_symbol):
        dut = self.dut
        await RisingEdge(dut.clk)
        for name in ("start_valid", "decision_valid", "best_valid", "seq_valid", "bitout_ready"):
            getattr(dut, name).value = 0
        dut.cfg_mode.value = first_symbol.mode
        dut.cfg_traceback_depth.value = first_symbol.depth
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.bitout_valid.value) == 0, "traced symbol valid in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, symbols, limit):
        dut = self.dut
        rng = self.rng
        model = SurvivorModel(self.locked)
        content = []
        for symbol in symbols:
            n = state_count(symbol.mode)
            lanes_in_use = len(lanes(symbol.mode, 0, 0))
            decisions = [rng.randrange(lanes_in_use) for _ in range(n)]
            margins = [rng.randrange(16) for _ in range(n)]
            best = rng.randrange(n)
            content.append((decisions, margins, best))
            model.add(symbol, decisions, margins, best)

        index = 0
        next_start = 0
        schedule = {}
        flags = deque()
        flag_due = 0
        received = 0
        stall = 0
        quiet = 0
        begin = self.cycle
        gate_open = -1
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle - begin < limit, (
                f"watchdog: {index}/{len(symbols)} starts, {received}/{len(model.traced)} traced")

            presenting = index < len(symbols) and self.cycle >= next_start
            # A flush that the gate holds back stays presented once let through. The gate reads the
            # flops a picosecond after the edge, where the VPI shows their new values.
            if presenting and index > 0 and symbols[index].flush and self.flush_gate is not None:
                await Timer(1, unit="ps")
                if gate_open != index and self.flush_gate(self.cycle):
                    gate_open = index
                presenting = gate_open == index
            if presenting:
                symbol = symbols[index]
                dut.cfg_mode.value = symbol.mode
                dut.cfg_traceback_depth.value = symbol.depth
                dut.start_count.value = symbol.count
                dut.start_parity.value = symbol.parity
                dut.start_epoch.value = symbol.epoch
                dut.start_flush.value = symbol.flush
            dut.start_valid.value = int(presenting)

            actions = schedule.pop(self.cycle, {})
            dut.decision_valid.value = int("decision" in actions)
            if "decision" in actions:
                state, decision, margin = actions["decision"]
                dut.decision_state.value = state
                dut.decision.value = decision
                dut.margin.value = margin
            dut.best_valid.value = int("best" in actions)
            if "best" in actions:
                dut.best_state.value = actions["best"]

            if flags and flags[0][1] <= self.cycle:
                count, _ = flags.popleft()
                dut.seq_valid.value = 1
                dut.seq_locked.value = self.locked(count)
            else:
                dut.seq_valid.value = 0

            if stall > 0:
                stall -= 1
                ready = 0
            elif rng.random() < self.stall_rate:
                stall = rng.randint(50, 400)
                ready = 0
            else:
                ready = int(rng.random() < self.ready_rate)
            dut.bitout_ready.value = ready

            await ReadOnly()

            if presenting and int(dut.start_ready.value):
                symbol = symbols[index]
                decisions, margins, best = content[index]
                n = len(decisions)
                extra = rng.randint(0, 3)
                for state in range(n):
                    at = self.cycle + 8 + state + extra
                    schedule.setdefault(at, {})["decision"] = (
                        state, decisions[state], margins[state])
                schedule[self.cycle + 7 + n + extra]["best"] = best
                flag_due = max(flag_due + 1, self.cycle + 8 + n + extra + rng.randint(0, 30))
                flags.append((symbol.count, flag_due))
                next_start = self.cycle + n + 4 + (rng.randint(0, 12) if rng.random() < 0.3 else 0)
                index += 1

            if self.flush_gate is not None:
                self.flush_gate.sample()

            if int(dut.bitout_valid.value) and ready:
                got = (value_of(dut.bitout_count), value_of(dut.bitout_state),
                       value_of(dut.bitout_decision), value_of(dut.bitout_margin),
                       value_of(dut.bitout_locked), value_of(dut.bitout_trellis_first),
                       value_of(dut.bitout_mode), value_of(dut.bitout_block_last))
                assert received < len(model.traced), f"extra traced symbol {got}"
                expected = model.traced[received]
                assert got == expected, f"traced symbol {received}: got {got}, expected {expected}"
                received += 1

            done = (index == len(symbols) and not schedule and not flags
                    and received == len(model.traced))
            quiet = quiet + 1 if done else 0
            if quiet > 200:
                return model


@cocotb.test()
async def survivor_shapes(dut):
    """Random decisions through the 2-, 4- and 32-state word layouts and connectivity tables. A reserved
    mode code keeps the 2-state layout in use."""
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    rng = random.Random(707)
    bench = SurvivorBench(dut, rng, locked_flags(707), ready_rate=0.7, stall_rate=0.003)
    epochs = random_epochs(rng, (MIL, PCMFM, ARTM, RESERVED), 16, (30, 200), flush_rate=0.01)
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    model = await bench.run(symbols, limit=400000)
    shapes = {entry[6] for entry in model.traced}
    dut._log.info("%d symbols, %d traced, modes %s", len(symbols), len(model.traced), shapes)
    assert shapes == {MIL, PCMFM, ARTM, RESERVED}


class LastStepGate:
    """Lets a flush through in the cycle in which the last step of a block traceback of the open trellis
    fires, once every pass of the trellis is done. These signals hang on flops only, so their values just
    after the clock edge hold for the whole cycle. After `patience` cycles of waiting the flush goes in
    anyway and counts as a miss."""

    def __init__(self, dut, patience=2000):
        self.survivor = dut.u_survivor
        self.patience = patience
        self.waiting_since = None
        self.hits = 0
        self.misses = 0

    def coincides(self):
        survivor = self.survivor
        return (int(survivor.step_fire.value) and int(survivor.last_step.value)
                and not int(survivor.tb_final_q.value) and not int(survivor.closing_q.value)
                and int(survivor.done_q.value) == int(survivor.next_q.value))

    def __call__(self, cycle):
        if self.waiting_since is None:
            self.waiting_since = cycle
        if self.coincides():
            return True
        if cycle - self.waiting_since > self.patience:
            self.misses += 1
            self.waiting_since = None
            return True
        return False

    def sample(self):
        survivor = self.survivor
        if int(survivor.close.value):
            self.waiting_since = None
            if int(survivor.step_fire.value) and int(survivor.last_step.value):
                self.hits += 1


@cocotb.test()
async def survivor_flush_on_last_step(dut):
    """Every flush closes its trellis in the cycle in which the last step of a block traceback fires. The
    epochs end exactly where a block becomes due (D + 8 + 8k symbols), and the flush is held back until
    that block's last step."""
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    rng = random.Random(313)
    gate = LastStepGate(dut)
    bench = SurvivorBench(dut, rng, locked_flags(313), ready_rate=1.0, stall_rate=0.0, flush_gate=gate)
    # Depths 8 and 56 lie outside the ring and are clamped to 16 and 48
    epochs = []
    for mode in (MIL, PCMFM, ARTM, RESERVED, TG, ARTM, MIL):
        for _ in range(2):
            depth = rng.choice(DEPTHS + (8, 56))
            epochs.append(Epoch(length=clamp_depth(depth) + BLOCK * rng.randint(1, 4), mode=mode, depth=depth,
                                margin_shift=0, parity_offset=rng.randint(0, 1)))
    assert {8, 56} <= {epoch.depth for epoch in epochs}, "the draw has no depth outside the ring"
    symbols = make_symbols(rng, epochs)
    symbols = flush_tail(rng, symbols, Epoch(1, MIL, 16, 0, 0))
    await bench.reset(symbols[0])
    model = await bench.run(symbols, limit=400000)
    dut._log.info("%d symbols, %d traced, %d flushes on a last block step, %d missed", len(symbols),
                  len(model.traced), gate.hits, gate.misses)
    assert gate.hits == len(epochs) and not gate.misses, \
        f"{gate.hits} of {len(epochs)} flushes closed on the last block step, {gate.misses} gave up waiting"


# Pytest entry point

def merged_file_list(build_dir, harness):
    """The unit file lists joined without repeats, with the harness last."""
    paths = []
    for file_list in UNIT_LISTS:
        for line in (REPO_ROOT / file_list).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("//") and line not in paths:
                paths.append(line)
    paths.append(harness)
    build_dir.mkdir(parents=True, exist_ok=True)
    merged = build_dir / "sources.f"
    merged.write_text("".join(f"{REPO_ROOT / path}\n" for path in paths))
    return merged


def run_bench(name, top, harness, testcases, seed):
    build_dir = BUILD_ROOT / "detector" / name
    cw_runner.build_and_run(top, build_dir, Path(__file__).stem, testcases, seed,
                            file_lists=[merged_file_list(build_dir, harness)],
                            expected_count=len(testcases))


def test_detector():
    run_bench("detector", "cw_detector_harness", "dv/tb/detector/cw_detector_harness.sv",
              ["soqpsk_random_records", "soqpsk_mil_noise_free", "pcmfm_artm_shapes",
               "output_stall_backpressure", "reset_in_traffic", "trellis_edges",
               "long_trellis", "steady_throughput", "artm_fine_phase"], 17)


def test_survivor():
    run_bench("survivor", "cw_survivor_harness", "dv/tb/detector/cw_survivor_harness.sv",
              ["survivor_shapes", "survivor_flush_on_last_step"], 23)
