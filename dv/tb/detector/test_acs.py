# ACS, survivor and bit output in PCM/FM and ARTM, with the testbench as the branch-metric unit

import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import cw_runner
from cw_runner import BUILD_ROOT, REPO_ROOT

MODEL_DIR = REPO_ROOT / "dv" / "model"
UNIT_LISTS = ["rtl/cw_acs.f", "rtl/cw_survivor.f", "rtl/cw_output.f"]
CLOCK_PERIOD_NS = 2

# The runner hands sys.path to the simulator as PYTHONPATH
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from cwmodel import channel, fixed_artm, fixed_pcmfm, waveforms  # noqa: E402

PCMFM, ARTM = 2, 3
LANES = 4
BRANCH_LATENCY = 4
STEP_LATENCY = 5
HYPOTHESIS_BITS = 7
PHASE_BITS = 16
BRANCH_BITS = 20
STEP_BITS = 12
STATE_PHASE = 1 << 12
PM_BITS = 24
LOCK_DISTANCE_MAX = (1 << 20) - 1
SPS = 4

# 10 Msym/s at 8 samples per symbol leaves 48 cycles a symbol, and the pass may take 40 of them
ARTM_PASS_BUDGET = 40


def wrap(value, bits):
    return int(value) & ((1 << bits) - 1)


def to_signed(value, bits):
    value = wrap(value, bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp_depth(depth):
    return min(48, max(16, depth & ~7))


# Stimulus: segments of one waveform, each an epoch or a flush inside one

@dataclass
class Segment:
    length: int
    depth: int = 48
    margin_shift: int = 0
    new_epoch: bool = True
    flip: bool = False
    index: float = 0.7
    acquisition: bool = False
    gear: float = 0.0


@dataclass
class Symbol:
    count: int
    parity: int
    epoch: int
    flush: int
    depth: int
    margin_shift: int
    phase_step: int
    record: object
    fine: int = 0
    psp_on: int = 0
    psp_rate: int = 0


@dataclass
class Expected:
    decisions: list
    margins: list
    best: int
    decision: int
    hypothesis: int
    predecessor: int
    phase: int
    previous: int
    distance: int
    table: object
    energy: object
    branch: object
    angles: object = None
    steps: object = None
    step: int = 0
    full_phases: object = None
    previous_lanes: object = None
    fresh: int = 0


def noisy_interpolants(mode, bits, ebn0_db, amplitude, rng, index=None):
    wave = waveforms.transmit(mode, bits, SPS, index=index)
    bits_per_symbol = 2 if mode == waveforms.ARTM_CPM else 1
    noisy = channel.add_noise(wave.samples, SPS, ebn0_db, bits_per_symbol, rng)
    return fixed_pcmfm.quantize(noisy[None], amplitude)


def random_gear(rng, on_rate):
    """psp_on and psp_rate of one record, the rate mostly in the working range and now and then anywhere."""
    if rng.random() >= on_rate:
        return 0, int(rng.integers(0, 32))
    rate = int(rng.integers(0, 32)) if rng.random() < 0.15 else int(rng.integers(0, 9))
    return 1, rate


def artm_symbols(segments, seed, ebn0_db=8.0):
    """ARTM records for the segments, with the pulses of each symbol's own parity, and a random gear on the
    segments with the acquisition on."""
    rng = np.random.default_rng(seed)
    count = sum(segment.length for segment in segments)
    settings = fixed_artm.artm_settings(fixed_pcmfm.signal_amplitude(ebn0_db, 2, SPS))
    x = noisy_interpolants(waveforms.ARTM_CPM, rng.integers(0, 2, 2 * count + 16).astype(np.int8),
                           ebn0_db, settings.amplitude, rng)
    by_parity = [fixed_artm.records_from_interpolants(x, settings, count, offset)[0] for offset in (0, 1)]
    symbols = []
    offset = 0
    epoch = 0
    n = 0
    for position, segment in enumerate(segments):
        if position > 0 and segment.new_epoch:
            epoch ^= 1
        if segment.flip:
            offset ^= 1
        for k in range(segment.length):
            parity = (n + offset) & 1
            psp_on, psp_rate = random_gear(rng, segment.gear) if segment.acquisition else (0, 0)
            symbols.append(Symbol(n, parity, epoch, int(k == 0), segment.depth, segment.margin_shift, 0,
                                  by_parity[parity ^ (n & 1)][n], int(segment.acquisition), psp_on, psp_rate))
            n += 1
    return symbols, settings.energy_gain


def pcmfm_symbols(segments, seed, ebn0_db=7.0):
    """PCM/FM records, each segment from its own transmission at its own index."""
    rng = np.random.default_rng(seed)
    symbols = []
    registers = []
    epoch = 0
    n = 0
    for position, segment in enumerate(segments):
        if position > 0 and segment.new_epoch:
            epoch ^= 1
        settings = fixed_pcmfm.pcmfm_settings(segment.index, fixed_pcmfm.signal_amplitude(ebn0_db, 1, SPS))
        x = noisy_interpolants(waveforms.PCM_FM, rng.integers(0, 2, segment.length + 16).astype(np.int8),
                               ebn0_db, settings.amplitude, rng, segment.index)
        y, y_el = fixed_pcmfm.records_from_interpolants(x, settings, segment.length)
        for k in range(segment.length):
            symbols.append(Symbol(n, n & 1, epoch, int(k == 0), segment.depth, segment.margin_shift,
                                  settings.registers.phase_step, (y[0, k], y_el[0, k])))
            registers.append(settings.registers)
            n += 1
    return symbols, registers


# Bit-exact expectations from the model

def metric_spread(metric):
    relative = [to_signed(int(value) - int(metric[0]), PM_BITS) for value in metric]
    return max(relative) - min(relative)


def artm_candidates(theta, errors, parity, psp_on, psp_rate):
    """Rotation angle A_c, predecessor's full phase and fine-phase step of every candidate as (state, lane),
    from the feedback phases the pass reads and the model's one-late phase errors (None on the first pass of
    a trellis), with the model's rounding."""
    source = fixed_artm.PREDECESSORS[parity]
    lanes = np.arange(LANES)[None, :]
    full = (theta[source] + STATE_PHASE * (source >> 2)) & 0xFFFF
    angles = (full + STATE_PHASE * (5 - parity) * lanes) & 0xFFFF
    if errors is None or not psp_on:
        return angles, full, np.zeros_like(angles)
    steps = np.clip(fixed_artm.shift_round(errors, psp_rate), fixed_artm.STEP_MIN, fixed_artm.STEP_MAX)
    return angles, full, steps


def artm_expected(symbols, energy_gain):
    trellis = fixed_artm.ArtmTrellis(energy_gain)
    expected = []
    spread = 0
    last_winners = None
    for symbol in symbols:
        if symbol.flush:
            trellis.flush()
            last_winners = None
        phase = trellis.phase[0].copy()
        fresh = trellis.previous is None
        errors = None if fresh else trellis.late_errors(symbol.parity)[0]
        source_all = fixed_artm.PREDECESSORS[symbol.parity]
        previous_lanes = (np.zeros_like(source_all) if last_winners is None
                          else np.asarray(last_winners)[source_all])
        result = trellis.step(symbol.record[None], symbol.parity, symbol.margin_shift, sine_table=bool(symbol.fine),
                              psp_on=symbol.psp_on, psp_rate=symbol.psp_rate)
        best = int(result.best_state[0])
        decision = int(result.decision[0])
        source = int(fixed_artm.PREDECESSORS[symbol.parity][best, decision])
        previous = 0 if last_winners is None else int(last_winners[source])
        angles, full_phases, steps = artm_candidates(phase, errors, symbol.parity, symbol.psp_on,
                                                     symbol.psp_rate)
        new_phase = (angles[best, decision] - STATE_PHASE * (best >> 2) + int(steps[best, decision])) & 0xFFFF
        assert new_phase == int(trellis.phase[0, best]), "candidate angle and step against the model's phase"
        expected.append(Expected(
            [int(v) for v in result.decisions[0]], [int(v) for v in result.margins[0]], best, decision,
            (decision << 2) | (best & 3), source, int(phase[source]), previous,
            min(int(result.best_distance[0]), LOCK_DISTANCE_MAX), result.hypotheses[0], result.energy,
            result.branch[0], angles, steps, int(result.psp_step[0]), full_phases, previous_lanes, int(fresh)))
        last_winners = result.decisions[0].copy()
        spread = max(spread, metric_spread(trellis.metric[0]))
    return expected, spread


def pcmfm_expected(symbols, registers):
    trellis = fixed_pcmfm.PcmfmTrellis(registers[0])
    expected = []
    spread = 0
    for symbol, regs in zip(symbols, registers):
        trellis.registers = regs
        if symbol.flush:
            trellis.flush()
        phase = trellis.phase[0].copy()
        y, y_el = symbol.record
        result = trellis.step(y[None], y_el[None], symbol.margin_shift)
        best = int(result.best_state[0])
        decision = int(result.decision[0])
        source = int(fixed_pcmfm.PREDECESSOR[best, decision])
        expected.append(Expected(
            [int(v) for v in result.decisions[0]], [int(v) for v in result.margins[0]], best, decision,
            2 * best + decision, source, int(phase[source]), 0, 0,
            result.hypotheses[0], np.asarray(regs.energy, dtype=np.int64), result.branch[0]))
        spread = max(spread, metric_spread(trellis.metric[0]))
    return expected, spread


def trellises(symbols):
    """Index ranges of the trellises that a later flush closes."""
    starts = [n for n, symbol in enumerate(symbols) if symbol.flush]
    return list(zip(starts[:-1], [start - 1 for start in starts[1:]]))


def traced_expected(mode, symbols, expected, locked):
    """Traced symbols by count, and the output bits in order, from the model traceback."""
    traced = {}
    bits = []
    for first, last in trellises(symbols):
        part = range(first, last + 1)
        decisions = np.array([[expected[n].decisions for n in part]])
        margins = np.array([[expected[n].margins for n in part]])
        best = np.array([[expected[n].best for n in part]])
        depth = clamp_depth(symbols[first].depth)
        if mode == ARTM:
            predecessor = fixed_artm.artm_predecessor_of([symbols[n].parity for n in part])
        else:
            predecessor = fixed_pcmfm.pcmfm_predecessor
        result = fixed_pcmfm.traceback(decisions, margins, best, depth, predecessor)
        states = result.states[0]
        if mode == ARTM:
            symbol_bits = fixed_artm.artm_bits(states[None])[0].reshape(-1, 2)
        else:
            symbol_bits = fixed_pcmfm.pcmfm_bits(states)[:, None]
        for r, n in enumerate(part):
            state = int(states[r])
            margin = int(result.margins[0, r])
            count = symbols[n].count
            traced[count] = (state, expected[n].decisions[state], margin, locked(count), int(r == 0))
            for k, bit in enumerate(symbol_bits[r]):
                bits.append((int(bit), margin, locked(count), int(r == 0 and k == 0)))
    return traced, bits


# Branch metrics as the branch-metric unit computes them

def artm_branch(entry, hypothesis, phase, fine=0):
    c, u = (hypothesis >> 2) & 3, hypothesis & 3
    cos, sin = fixed_artm.rotation_trig(np.array([phase]), bool(fine))
    g = entry.table[c, u]
    real = fixed_pcmfm.rsh(int(g[0]) * int(cos[0]) + int(g[1]) * int(sin[0]), 14)
    return real - int(entry.energy[c, u])


def pcmfm_branch(entry, hypothesis, phase):
    e = hypothesis & 7
    cos, sin = fixed_pcmfm.cos_sin(np.array([phase]))
    w = entry.table[e]
    real = fixed_pcmfm.rsh(int(w[0]) * int(cos[0]) + int(w[1]) * int(sin[0]), 14)
    return real - int(entry.energy[e])


# Bench

@dataclass
class Run:
    mode: int
    symbols: list
    expected: list
    traced: dict
    bits: list
    spread: int
    received_bits: list = field(default_factory=list)


class Bench:
    def __init__(self, dut, rng, locked, gap_max=3, symbol_cycles=0, ready=None):
        self.dut = dut
        self.rng = rng
        self.locked = locked
        self.gap_max = gap_max
        self.symbol_cycles = symbol_cycles
        self.ready = ready or (lambda cycle: int(rng.random() < 0.7))
        self.cycle = 0
        self.fifo_max = 0
        self.starts = []
        self.distance_max = 0
        self.steps_driven = 0
        self.steps_nonzero = 0

    async def reset(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        for name in ("bm_valid", "seq_valid", "seq_locked", "m_axis_tready"):
            getattr(dut, name).value = 0
        dut.branch.value = 0
        dut.step.value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def configure(self, mode, symbol):
        dut = self.dut
        dut.cfg_mode.value = mode
        dut.cfg_traceback_depth.value = symbol.depth
        dut.cfg_margin_shift.value = symbol.margin_shift
        dut.cfg_pcmfm_phase_step.value = symbol.phase_step

    def present(self, symbol, slot):
        dut = self.dut
        dut.bm_slot.value = slot
        dut.bm_sample_index.value = wrap(4 * symbol.count, 16)
        dut.bm_count.value = wrap(symbol.count, 16)
        dut.bm_parity.value = symbol.parity
        dut.bm_epoch.value = symbol.epoch
        dut.bm_flush.value = symbol.flush

    async def run(self, run, limit):
        dut = self.dut
        rng = self.rng
        symbols, expected = run.symbols, run.expected
        def branch_of(entry, hypothesis, phase, symbol):
            if run.mode == ARTM:
                return artm_branch(entry, hypothesis, phase, symbol.fine)
            return pcmfm_branch(entry, hypothesis, phase)

        states = 32 if run.mode == ARTM else 4
        lanes = 4 if run.mode == ARTM else 2
        lookups = [0, 0]

        slots = [None, None]
        busy = [False, False]
        fill = 0
        pass_slot = 0
        index = 0
        gap = 0
        last_fill = -10**9
        branch_due = {}
        step_due = {}
        in_pass = deque()
        state_next = 0
        decided = 0
        flags = deque()
        flag_due = 0
        traced_seen = set()
        begin = self.cycle

        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle - begin < limit, (
                f"watchdog: {index}/{len(symbols)} symbols, {decided} decided, "
                f"{len(traced_seen)}/{len(run.traced)} traced, {len(run.received_bits)}/{len(run.bits)} bits")

            # Branch metrics of the lookup four cycles back, noise on every other cycle
            dut.branch.value = branch_due.pop(self.cycle, rng.getrandbits(LANES * BRANCH_BITS))
            dut.step.value = step_due.pop(self.cycle, 0)

            # Slot fill, paced at symbol_cycles when set
            if gap > 0:
                gap -= 1
            elif slots[fill] is None and index < len(symbols) and self.cycle - last_fill >= self.symbol_cycles:
                slots[fill] = index
                fill ^= 1
                index += 1
                last_fill = self.cycle
                gap = rng.randint(0, self.gap_max) if rng.random() < 0.5 else 0

            presenting = slots[pass_slot] is not None and not busy[pass_slot]
            if presenting:
                symbol = symbols[slots[pass_slot]]
                self.configure(run.mode, symbol)
                self.present(symbol, pass_slot)
            dut.bm_valid.value = int(presenting)

            if flags and flags[0][1] <= self.cycle:
                count, _ = flags.popleft()
                dut.seq_valid.value = 1
                dut.seq_locked.value = self.locked(count)
            else:
                dut.seq_valid.value = 0

            ready = self.ready(self.cycle)
            dut.m_axis_tready.value = ready

            await ReadOnly()

            if presenting and int(dut.bm_start.value):
                self.starts.append(self.cycle)
                busy[pass_slot] = True
                in_pass.append(slots[pass_slot])
                pass_slot ^= 1

            if int(dut.lookup_valid.value):
                slot = int(dut.lookup_slot.value)
                n = slots[slot]
                assert n is not None, "lookup on an empty slot"
                state = lookups[slot]
                lookups[slot] = (state + 1) % states
                hypotheses = int(dut.lookup_hypothesis.value)
                phases = int(dut.lookup_phase.value)
                packed = 0
                packed_steps = 0
                for lane in range(LANES):
                    hypothesis = (hypotheses >> (HYPOTHESIS_BITS * lane)) & 0x7F
                    phase = (phases >> (PHASE_BITS * lane)) & 0xFFFF
                    if lane < lanes:
                        value = branch_of(expected[n], hypothesis, phase, symbols[n])
                        want = int(expected[n].branch[state, lane])
                        assert value == want, (
                            f"symbol {n} state {state} lane {lane}: lookup {hypothesis:#x} at phase {phase:#06x} "
                            f"gives {value}, the model's branch is {want}")
                    else:
                        value = rng.getrandbits(BRANCH_BITS)
                    packed |= wrap(value, BRANCH_BITS) << (BRANCH_BITS * lane)
                    if run.mode == ARTM:
                        angle = int(expected[n].angles[state, lane])
                        assert phase == angle, (
                            f"symbol {n} state {state} lane {lane}: rotation angle {phase:#06x}, model {angle:#06x}")
                        full = (int(dut.lookup_full_phase.value) >> (PHASE_BITS * lane)) & 0xFFFF
                        want_full = int(expected[n].full_phases[state, lane])
                        assert full == want_full, (
                            f"symbol {n} state {state} lane {lane}: full phase {full:#06x}, model {want_full:#06x}")
                        before = (int(dut.lookup_previous.value) >> (2 * lane)) & 3
                        want_before = int(expected[n].previous_lanes[state, lane])
                        assert before == want_before, (
                            f"symbol {n} state {state} lane {lane}: decision before {before}, model {want_before}")
                        fresh = int(dut.lookup_fresh.value)
                        assert fresh == expected[n].fresh, f"symbol {n}: fresh {fresh}, model {expected[n].fresh}"
                        step = int(expected[n].steps[state, lane])
                        packed_steps |= wrap(step, STEP_BITS) << (STEP_BITS * lane)
                        self.steps_driven += 1
                        self.steps_nonzero += int(step != 0)
                branch_due[self.cycle + BRANCH_LATENCY] = packed
                step_due[self.cycle + STEP_LATENCY] = packed_steps

            if int(dut.state_valid.value):
                n = in_pass[0]
                state = int(dut.state_index.value)
                assert state == state_next, f"symbol {n}: state {state}, expected {state_next}"
                got = (int(dut.state_decision.value), int(dut.state_margin.value))
                want = (expected[n].decisions[state], expected[n].margins[state])
                assert got == want, f"symbol {n} state {state}: decision, margin {got}, expected {want}"
                state_next += 1

            if int(dut.decision_valid.value):
                slot = int(dut.decision_slot.value)
                n = slots[slot]
                assert n == in_pass[0], f"decision for slot {slot} holds symbol {n}, pass of {in_pass[0]}"
                assert int(dut.best_valid.value), "decision without best state"
                assert state_next == states, f"symbol {n}: {state_next} of {states} states"
                e = expected[n]
                got = (int(dut.best_state.value), int(dut.decision_state.value), int(dut.decision.value),
                       int(dut.decision_hypothesis.value), int(dut.decision_predecessor.value),
                       int(dut.decision_phase.value))
                want = (e.best, e.best, e.decision, e.hypothesis, e.predecessor, e.phase)
                assert got == want, f"symbol {n}: best, E*, c*, e*, S*, phase {got}, expected {want}"
                if run.mode == ARTM:
                    previous = int(dut.decision_previous.value)
                    assert previous == e.previous, f"symbol {n}: previous {previous}, expected {e.previous}"
                    distance = int(dut.decision_distance.value)
                    assert distance == e.distance, f"symbol {n}: lock distance {distance}, expected {e.distance}"
                    step = to_signed(int(dut.decision_step.value), STEP_BITS)
                    assert step == e.step, f"symbol {n}: fine-phase change of the best state {step}, expected {e.step}"
                    self.distance_max = max(self.distance_max, distance)
                slots[slot] = None
                busy[slot] = False
                in_pass.popleft()
                state_next = 0
                decided += 1
                flag_due = max(flag_due + 1, self.cycle + rng.randint(1, 30))
                flags.append((symbols[n].count, flag_due))

            if int(dut.traced_valid.value):
                count = int(dut.traced_count.value)
                got = (int(dut.traced_state.value), int(dut.traced_decision.value),
                       int(dut.traced_margin.value), int(dut.traced_locked.value),
                       int(dut.traced_trellis_first.value))
                assert count in run.traced, f"traced symbol {count} not expected"
                assert count not in traced_seen, f"symbol {count} traced twice"
                assert got == run.traced[count], f"traced symbol {count}: {got}, expected {run.traced[count]}"
                traced_seen.add(count)

            if int(dut.m_axis_tvalid.value) and ready:
                data = int(dut.m_axis_tdata.value)
                user = int(dut.m_axis_tuser.value)
                got = (data & 1, data >> 4, user >> 1, user & 1)
                k = len(run.received_bits)
                assert k < len(run.bits), f"extra bit {got}"
                assert got == run.bits[k], f"bit {k}: (bit, reliability, locked, discontinuity) {got}, " \
                    f"expected {run.bits[k]}"
                run.received_bits.append(got)

            self.fifo_max = max(self.fifo_max, int(dut.u_out_buffer.level_q.value))

            if (decided == len(symbols) and len(traced_seen) == len(run.traced)
                    and len(run.received_bits) == len(run.bits) and not flags):
                break

        await RisingEdge(dut.clk)
        dut.bm_valid.value = 0
        dut.seq_valid.value = 0
        for _ in range(50):
            await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.drop_count.value) == 0, f"{int(dut.drop_count.value)} bits dropped"
        assert int(dut.overflow.value) == 0, "overflow"
        spread = int(dut.u_acs.u_cw_acs_checker.spread_max_q.value)
        assert spread == run.spread, f"largest metric spread {spread}, model {run.spread}"
        return spread

    def pass_cycles(self):
        """Shortest time between two pass starts."""
        return min(later - earlier for earlier, later in zip(self.starts, self.starts[1:]))


def locked_flags(seed):
    rng = random.Random(seed)
    flags = [rng.random() < 0.5 for _ in range(1 << 16)]
    return lambda count: int(flags[count])


async def start(dut, seed, **options):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
    rng = random.Random(seed)
    locked = locked_flags(seed)
    bench = Bench(dut, rng, locked, **options)
    await bench.reset()
    return bench


def prepare(mode, symbols, expected, spread, locked):
    traced, bits = traced_expected(mode, symbols, expected, locked)
    return Run(mode, symbols, expected, traced, bits, spread)


def stall_ready(rng, rate=0.6, stall_rate=0.004, stall_max=60):
    stall = [0]

    def ready(cycle):
        if stall[0] > 0:
            stall[0] -= 1
            return 0
        if rng.random() < stall_rate:
            stall[0] = rng.randint(10, stall_max)
            return 0
        return int(rng.random() < rate)

    return ready


@cocotb.test()
async def artm_against_model(dut):
    """ARTM through a flush, a depth change and a parity flip, with output back-pressure."""
    rng = random.Random(31)
    bench = await start(dut, 31, gap_max=4, ready=stall_ready(rng))
    segments = [Segment(100, 48, 0), Segment(60, 48, 0, new_epoch=False), Segment(70, 24, 2),
                Segment(60, 24, 2, new_epoch=False, flip=True), Segment(1, 16, 0)]
    symbols, gain = artm_symbols(segments, 31)
    expected, spread = artm_expected(symbols, gain)
    run = prepare(ARTM, symbols, expected, spread, bench.locked)
    spread = await bench.run(run, limit=200000)
    dut._log.info("%d symbols, %d traced, %d bits, largest metric spread %d (limit %d), FIFO peak %d, "
                  "%d cycles per pass, largest lock distance %d", len(symbols), len(run.traced), len(run.bits),
                  spread, 1 << 21, bench.fifo_max, bench.pass_cycles(), bench.distance_max)
    assert bench.pass_cycles() <= ARTM_PASS_BUDGET, f"ARTM pass of {bench.pass_cycles()} cycles"


@cocotb.test()
async def artm_ties(dut):
    """ARTM with the energy term off and silent stretches, so candidates and states tie."""
    rng = random.Random(61)
    bench = await start(dut, 61, gap_max=2, ready=stall_ready(rng))
    segments = [Segment(90, 16, 0), Segment(60, 16, 0, new_epoch=False), Segment(1, 16, 0)]
    symbols, _ = artm_symbols(segments, 61)
    for symbol in symbols:
        if symbol.count % 40 < 25:
            symbol.record = np.zeros_like(symbol.record)
    expected, spread = artm_expected(symbols, 0)
    run = prepare(ARTM, symbols, expected, spread, bench.locked)
    await bench.run(run, limit=100000)
    ties = sum(1 for e in expected for m in e.margins if m == 0)
    dut._log.info("%d symbols, %d state decisions with margin 0", len(symbols), ties)
    assert ties > 1000, f"only {ties} tied decisions"


@cocotb.test()
async def artm_fine_phase(dut):
    """ARTM with the acquisition on and a random gear, passes back to back, through flushes, an epoch with the
    acquisition off between two with it on, and a parity flip: every rotation angle, branch metric, feedback
    phase of the best path and step against the model."""
    rng = random.Random(71)
    bench = await start(dut, 71, gap_max=0, ready=stall_ready(rng))
    segments = [Segment(120, 48, 0, acquisition=True, gear=0.8), Segment(50, 48, 0, new_epoch=False,
                                                                        acquisition=True, gear=0.5),
                Segment(60, 24, 1), Segment(90, 32, 0, flip=True, acquisition=True, gear=1.0),
                Segment(1, 16, 0, acquisition=True)]
    symbols, gain = artm_symbols(segments, 71)
    expected, spread = artm_expected(symbols, gain)
    run = prepare(ARTM, symbols, expected, spread, bench.locked)
    await bench.run(run, limit=200000)
    moved = sum(1 for e in expected for value in np.asarray(e.angles).ravel() if value & 0xFFF)
    dut._log.info("%d symbols, %d steps driven, %d of them not 0, %d rotation angles off the pi/8 grid, "
                  "%d cycles per pass", len(symbols), bench.steps_driven, bench.steps_nonzero, moved,
                  bench.pass_cycles())
    assert bench.steps_nonzero > 1000 and moved > 1000, "the fine phases hardly moved"
    assert bench.pass_cycles() <= ARTM_PASS_BUDGET, f"ARTM pass of {bench.pass_cycles()} cycles"


@cocotb.test()
async def pcmfm_against_model(dut):
    """PCM/FM through a flush, a depth change and an index change, with output back-pressure."""
    rng = random.Random(41)
    bench = await start(dut, 41, gap_max=4, ready=stall_ready(rng))
    segments = [Segment(120, 32, 0), Segment(80, 32, 0, new_epoch=False), Segment(100, 16, 3, index=0.5),
                Segment(1, 16, 0, index=0.5)]
    symbols, registers = pcmfm_symbols(segments, 41)
    expected, spread = pcmfm_expected(symbols, registers)
    run = prepare(PCMFM, symbols, expected, spread, bench.locked)
    spread = await bench.run(run, limit=200000)
    dut._log.info("%d symbols, %d traced, %d bits, largest metric spread %d (limit %d), FIFO peak %d, "
                  "%d cycles per pass", len(symbols), len(run.traced), len(run.bits), spread, 1 << 21,
                  bench.fifo_max, bench.pass_cycles())


@cocotb.test()
async def artm_final_traceback_at_line_rate(dut):
    """A 55-symbol ARTM final traceback at D = 48 with the sink at line rate: 110 bits, no drop."""
    # 10 Msym/s is 48 cycles a symbol at 480 MHz, and the 20 Mb/s sink takes a bit every 24 cycles
    bench = await start(dut, 51, gap_max=0, symbol_cycles=48, ready=lambda cycle: int(cycle % 24 == 0))
    segments = [Segment(127, 48, 0), Segment(127, 48, 0, new_epoch=False), Segment(1, 48, 0)]
    symbols, gain = artm_symbols(segments, 51)
    expected, spread = artm_expected(symbols, gain)
    run = prepare(ARTM, symbols, expected, spread, bench.locked)
    await bench.run(run, limit=200000)
    dut._log.info("%d bits, output FIFO peak %d of 128", len(run.bits), bench.fifo_max)
    assert bench.fifo_max > 100, f"FIFO peak {bench.fifo_max}, the final traceback did not arrive at once"


# Pytest entry point

def merged_file_list(build_dir, harness):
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


def test_acs():
    build_dir = BUILD_ROOT / "detector" / "acs"
    testcases = ["artm_against_model", "artm_ties", "artm_fine_phase", "pcmfm_against_model",
                 "artm_final_traceback_at_line_rate"]
    cw_runner.build_and_run("cw_acs_harness", build_dir, Path(__file__).stem, testcases, 29,
                            file_lists=[merged_file_list(build_dir, "dv/tb/detector/cw_acs_harness.sv")],
                            expected_count=len(testcases))
