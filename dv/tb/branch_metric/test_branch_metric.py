# Branch-metric unit against the bit-exact ARTM and PCM/FM models, with the testbench playing the ACS and the loops

import math
import random
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import cw_runner
from cw_runner import BUILD_ROOT
from cwmodel import channel, fixed_artm, fixed_pcmfm, waveforms

CLOCK_PERIOD_NS = 2

MIL, TG, PCMFM, ARTM = 0, 1, 2, 3
RADIX = 4
BRANCH_LATENCY = 4
STEP_LATENCY = 5
BM_BITS = 20
STEP_BITS = 12
STATE_PHASE = 1 << 12
CORR_BITS = 20
QUARTER_TURN = 1 << 14
ALPHA_CODES = {-1: 3, 0: 0, 1: 1}
THETA_DELAY = 3
THETA_BITS = 32

# ACS timing: lookups start two cycles after the pass starts, the decision follows five cycles after the
# last lookup, and the next pass may start three cycles after the last lookup
LOOKUP_OFFSET = 2
DECISION_OFFSET = 5
NEXT_PASS_OFFSET = 3


def wrap(value, bits):
    return value & ((1 << bits) - 1)


def to_signed(value, bits):
    value = wrap(value, bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def rsh(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    top = 1 << (bits - 1)
    return max(-top, min(top - 1, value))


# Carrier phase. Record m is turned by R(m) = Theta(m - 3), and by 0 for the first three records after
# reset, with cos and sin from the NCO table at R[31:22]. SOQPSK and ARTM turn the records, PCM/FM adds
# r = R[31:16] to its phases.

SINE = [int(math.floor(16383 * math.sin(2 * math.pi * (a + 0.5) / 1024) + 0.5)) for a in range(256)]


def table_cos_sin(phase16):
    p = (phase16 >> 6) & 0x3FF
    a = p & 0xFF
    low, high = SINE[a], SINE[255 - a]
    return [(high, low), (-low, high), (-high, -low), (low, -high)][p >> 8]


def turn(pair, theta):
    cos, sin = table_cos_sin(theta >> 16)
    i, q = pair
    return (sat(rsh(i * cos + q * sin, 14), 16), sat(rsh(q * cos - i * sin, 14), 16))


def random_thetas(rng, count):
    values = [rng.getrandbits(THETA_BITS) for _ in range(count)]
    for index in rng.sample(range(count), count // 10):
        values[index] = rng.choice((0, 1 << 30, 1 << 31, 3 << 30, (1 << 32) - 1, 1 << 22, (1 << 22) - 1))
    return values


def turn_of(thetas, count):
    return 0 if count < THETA_DELAY else thetas[count - THETA_DELAY]


# Fine-phase gear. The gear sent with Theta(n) belongs to record n + 3, which keeps it only when it is an
# ARTM record of an epoch with the acquisition on.

def random_gears(rng, count, on_rate=0.7):
    gears = []
    for _ in range(count):
        rate = rng.randrange(32) if rng.random() < 0.15 else rng.randrange(9)
        gears.append((int(rng.random() < on_rate), rate))
    return gears


def gear_of(gears, count):
    return (0, 0) if count < THETA_DELAY or not gears else gears[count - THETA_DELAY]


# Expected values of every symbol

@dataclass
class Lookup:
    hypotheses: list
    phases: list
    branches: list
    steps: list = field(default_factory=lambda: [0] * RADIX)
    previous: list = field(default_factory=lambda: [0] * RADIX)
    full_phases: list = field(default_factory=lambda: [0] * RADIX)
    fresh: int = 0


@dataclass
class Symbol:
    count: int
    parity: int
    epoch: int
    flush: int
    mode: int
    record: list
    config: dict
    theta: int = 0
    gear: tuple = (0, 0)
    lookups: list = field(default_factory=list)
    decision: dict = field(default_factory=dict)
    loop: tuple = ()


def soqpsk_hypotheses(y0, y1):
    k_i = rsh(y1[0] * 23170, 15)
    k_q = rsh(y1[1] * 23170, 15)
    return {
        -1: (-y0[1] + k_i - k_q, y0[0] + k_i + k_q),
        0: (y0[0] + k_i, y0[1] + k_q),
        1: (y0[1] + k_i + k_q, -y0[0] + k_q - k_i),
    }


def derotate(value, phase):
    i, q = value
    return [(i, q), (q, -i), (-i, -q), (-q, i)][(phase >> 14) & 3]


def expect_soqpsk(symbol, rng):
    """Lookups on random quarter-turn phases, and a random decision, on the turned record."""
    record = [turn(pair, symbol.theta) for pair in symbol.record]
    table = soqpsk_hypotheses(record[0], record[1])
    for state in range(2):
        alphas = [1 if state == 0 else -1, 0]
        phases = [rng.randrange(4) * QUARTER_TURN for _ in range(2)]
        symbol.lookups.append(Lookup(
            [ALPHA_CODES[a] for a in alphas] + [0, 0], phases + [0, 0],
            [derotate(table[a], p)[0] for a, p in zip(alphas, phases)] + [None, None]))
    state = rng.randrange(2)
    lane = rng.randrange(2)
    alpha = (1 if state == 0 else -1) if lane == 0 else 0
    theta = rng.randrange(4) * QUARTER_TURN
    correlation = derotate(table[alpha], theta)
    timing = derotate(record[3], wrap(theta + alpha * QUARTER_TURN, 16))[0]
    symbol.decision = dict(state=state, decision=lane, hypothesis=ALPHA_CODES[alpha], phase=theta,
                           predecessor=state ^ lane, previous=0, distance=rng.getrandbits(20))
    symbol.loop = (symbol.count, state, lane, correlation[0], correlation[1], timing, 0, 0)


def artm_candidates(theta, errors, parity, psp_on, psp_rate):
    """Rotation angle A_c, predecessor's full phase and fine-phase step of every candidate as (state, lane),
    from the feedback phases the pass reads and the model's one-late phase errors (None on the first pass of
    a trellis), with the model's rounding."""
    source = fixed_artm.PREDECESSORS[parity]
    lanes = np.arange(RADIX)[None, :]
    full = (theta[source] + STATE_PHASE * (source >> 2)) & 0xFFFF
    angles = (full + STATE_PHASE * (5 - parity) * lanes) & 0xFFFF
    if errors is None or not psp_on:
        return angles, full, np.zeros_like(angles)
    steps = np.clip(fixed_artm.shift_round(errors, psp_rate), fixed_artm.STEP_MIN, fixed_artm.STEP_MAX)
    return angles, full, steps


class ArtmExpectation:
    def __init__(self, rng):
        self.trellis = fixed_artm.ArtmTrellis(0)
        self.winners = None
        self.rng = rng

    def add(self, symbol):
        """With the acquisition on, a record that does not start a trellis finds a random feedback phase in
        every state, as if the passes before had moved them."""
        trellis = self.trellis
        trellis.energy_gain = symbol.config["artm_energy_gain"]
        fine = symbol.config.get("artm_acq_enable", 0)
        psp_on, psp_rate = symbol.gear if fine else (0, 0)
        if symbol.flush:
            trellis.flush()
            self.winners = None
        elif fine and self.rng.random() < symbol.config.get("random_bank", 0.0):
            trellis.phase[0] = [self.rng.randrange(1 << 16) for _ in range(32)]
        parity = symbol.parity
        source = fixed_artm.PREDECESSORS[parity]
        before = trellis.phase[0].copy()
        fresh = trellis.previous is None
        errors = None if fresh else trellis.late_errors(parity)[0]
        decided = np.zeros_like(source) if self.winners is None else np.asarray(self.winners)[source]
        record = [turn(pair, symbol.theta) for pair in symbol.record]
        result = trellis.step(np.array(record, dtype=np.int64)[None], parity, sine_table=bool(fine),
                              psp_on=psp_on, psp_rate=psp_rate)
        angles, full, steps = artm_candidates(before, errors, parity, psp_on, psp_rate)
        for state in range(32):
            symbol.lookups.append(Lookup([(lane << 2) | (state & 3) for lane in range(RADIX)],
                                         [int(angles[state, lane]) for lane in range(RADIX)],
                                         [int(result.branch[0, state, lane]) for lane in range(RADIX)],
                                         [int(steps[state, lane]) for lane in range(RADIX)],
                                         [int(decided[state, lane]) for lane in range(RADIX)],
                                         [int(full[state, lane]) for lane in range(RADIX)], int(fresh)))
        best = int(result.best_state[0])
        lane = int(result.decision[0])
        predecessor = int(source[best, lane])
        new_phase = (int(angles[best, lane]) - STATE_PHASE * (best >> 2) + int(steps[best, lane])) & 0xFFFF
        assert new_phase == int(trellis.phase[0, best]), "candidate angle and step against the model's phase"
        previous = 0 if self.winners is None else int(self.winners[predecessor])
        distance = self.rng.getrandbits(20)
        symbol.decision = dict(state=best, decision=lane, hypothesis=(lane << 2) | (best & 3),
                               phase=int(before[predecessor]), predecessor=predecessor, previous=previous,
                               distance=distance, step=int(result.psp_step[0]))
        symbol.loop = (symbol.count, best, lane, int(result.correlation[0, 0]), int(result.correlation[0, 1]),
                       int(result.timing_error[0]), distance, int(result.psp_step[0]))
        self.winners = result.decisions[0].copy()


class PcmfmExpectation:
    """The 4-state trellis with r added to every phase it rotates by. The model gives the hypotheses w[e],
    which do not depend on the carrier phase."""

    def __init__(self, rng):
        self.filter = None
        self.rng = rng
        self.metric = [0] * 4
        self.phase = [0] * 4
        self.early_late = [(0, 0)] * 5

    def add(self, symbol):
        registers = symbol.config["pcmfm_registers"]
        if self.filter is None:
            self.filter = fixed_pcmfm.PcmfmTrellis(registers)
        self.filter.registers = registers
        if symbol.flush:
            self.metric = [0] * 4
            self.phase = [0] * 4
        y = np.array(symbol.record[0], dtype=np.int64)[None]
        el = np.array(symbol.record[3], dtype=np.int64)[None]
        w = [tuple(int(v) for v in pair) for pair in self.filter.step(y, el).hypotheses[0]]
        energy = [int(v) for v in registers.energy]
        step = int(registers.phase_step)
        r = symbol.theta >> 16

        def rotated(e, phase):
            cos, sin = table_cos_sin(wrap(phase + r, 16))
            return (rsh(w[e][0] * cos + w[e][1] * sin, 14), rsh(w[e][1] * cos - w[e][0] * sin, 14))

        def beats(a, b):
            return to_signed(a - b, 24) > 0

        metric, phase, winners = [], [], []
        for state in range(4):
            predecessors = [2 * (state & 1) + lane for lane in range(2)]
            branches = [rotated(2 * state + lane, self.phase[predecessors[lane]])[0] - energy[2 * state + lane]
                        for lane in range(2)]
            candidates = [wrap(self.metric[predecessors[lane]] + branches[lane], 24) for lane in range(2)]
            lane = 1 if beats(candidates[1], candidates[0]) else 0
            winners.append(lane)
            metric.append(candidates[lane])
            phase.append(wrap(self.phase[predecessors[lane]] + (2 * lane - 1) * step, 16))
            symbol.lookups.append(Lookup(
                [2 * state + lane for lane in range(2)] + [self.rng.randrange(8), self.rng.randrange(8)],
                [self.phase[p] for p in predecessors] + [self.rng.randrange(1 << 16) for _ in range(2)],
                branches + [None, None]))
        best = 0
        for state in range(1, 4):
            if beats(metric[state], metric[best]):
                best = state
        lane = winners[best]
        predecessor = 2 * (best & 1) + lane
        entry = 2 * best + lane
        correlation = rotated(entry, self.phase[predecessor])
        ones = bin(entry).count("1")
        cos, sin = table_cos_sin(wrap(self.phase[predecessor] + (2 * ones - 3) * step + r, 16))
        old = self.early_late[-1]
        timing = rsh(old[0] * cos + old[1] * sin, 14)
        symbol.decision = dict(state=best, decision=lane, hypothesis=entry, phase=self.phase[predecessor],
                               predecessor=predecessor, previous=self.rng.randrange(2),
                               distance=self.rng.getrandbits(20))
        symbol.loop = (symbol.count, best, lane, correlation[0], correlation[1], timing, 0, 0)
        self.metric = metric
        self.phase = phase
        self.early_late = [tuple(symbol.record[3])] + self.early_late[:-1]


# Stimulus

@dataclass
class Epoch:
    mode: int
    records: list
    config: dict
    flush: bool = True
    flush_at: tuple = ()
    parity_offset: int = 0


def random_pair(rng, amplitude):
    if rng.random() < 0.02:
        return (rng.choice((-32768, 32767)), rng.choice((-32768, 32767)))
    return (rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))


def random_records(rng, count, amplitude):
    return [[random_pair(rng, amplitude) for _ in range(4)] for _ in range(count)]


def artm_noisy_records(seed, count, ebn0_db=9.0):
    """Records of a noisy ARTM CPM burst at the AGC level, and the energy gain for it."""
    rng = np.random.default_rng(seed)
    settings = fixed_artm.artm_settings(fixed_pcmfm.signal_amplitude(ebn0_db, 2, 4))
    bits = rng.integers(0, 2, 2 * count).astype(np.int8)
    wave = waveforms.transmit(waveforms.ARTM_CPM, bits, 4)
    noisy = channel.add_noise(wave.samples, 4, ebn0_db, 2, rng)
    records = fixed_artm.records_from_interpolants(fixed_pcmfm.quantize(noisy[None], settings.amplitude),
                                                   settings, count)[0]
    return [[tuple(int(v) for v in pulse) for pulse in record] for record in records], settings.energy_gain


def pcmfm_noisy_records(seed, count, ebn0_db=8.0):
    """Records of a noisy PCM/FM burst with h = 0.7, and the registers for it."""
    rng = np.random.default_rng(seed)
    settings = fixed_pcmfm.pcmfm_settings(0.7, fixed_pcmfm.signal_amplitude(ebn0_db, 1, 4))
    bits = rng.integers(0, 2, count).astype(np.int8)
    wave = waveforms.transmit(waveforms.PCM_FM, bits, 4, index=0.7)
    noisy = channel.add_noise(wave.samples, 4, ebn0_db, 1, rng)
    y, el = fixed_pcmfm.records_from_interpolants(fixed_pcmfm.quantize(noisy[None], settings.amplitude),
                                                  settings, count)
    records = [[tuple(int(v) for v in y[0, m]), (0, 0), (0, 0), tuple(int(v) for v in el[0, m])]
               for m in range(count)]
    return records, settings.registers


def random_pcmfm_registers(rng):
    return fixed_pcmfm.PcmfmRegisters(
        np.array([rng.randint(-6000, 6000) for _ in range(7)]),
        np.array([[rng.randint(-8192, 8192), rng.randint(-8192, 8192)] for _ in range(8)]),
        np.array([rng.randint(0, 9000) for _ in range(8)]),
        rng.randrange(1 << 16))


def extreme_pcmfm_registers(rng):
    """Feed-forward taps and expected responses at the ends of their 16-bit fields, so that v saturates and
    v * conj(Z[e]) leaves the 18 bits of w on both sides."""
    def extreme():
        return rng.choice((32767, -32768, 32767, -32768, rng.randint(-32768, 32767)))

    return fixed_pcmfm.PcmfmRegisters(
        np.array([extreme() for _ in range(7)]),
        np.array([[extreme(), extreme()] for _ in range(8)]),
        np.array([rng.choice((0, 65535, rng.randrange(1 << 16))) for _ in range(8)]),
        rng.randrange(1 << 16))


def clamped_entries(symbols):
    """Entries w[e] that the model clamps to 18 bits, counted high and low over the PCM/FM symbols."""
    counts = {"high": 0, "low": 0}
    trellis = None
    top = 1 << (fixed_pcmfm.HYPOTHESIS_WIDTH - 1)
    for symbol in symbols:
        if symbol.mode != PCMFM:
            continue
        registers = symbol.config["pcmfm_registers"]
        if trellis is None:
            trellis = fixed_pcmfm.PcmfmTrellis(registers)
        trellis.registers = registers
        y = np.array(symbol.record[0], dtype=np.int64)[None]
        el = np.array(symbol.record[3], dtype=np.int64)[None]
        v_i, v_q = (int(value) for value in trellis.step(y, el).feed_forward[0])
        for z_i, z_q in registers.expected:
            for entry in (v_i * int(z_i) + v_q * int(z_q), v_q * int(z_i) - v_i * int(z_q)):
                entry = fixed_pcmfm.rsh(entry, fixed_pcmfm.EXPECTED_SHIFT)
                counts["high"] += int(entry > top - 1)
                counts["low"] += int(entry < -top)
    return counts


def build_symbols(rng, epochs, thetas=None, gears=None):
    symbols = []
    artm = ArtmExpectation(rng)
    pcmfm = PcmfmExpectation(rng)
    epoch_bit = 0
    count = 0
    for index, epoch in enumerate(epochs):
        if index > 0:
            epoch_bit ^= 1
        for position, record in enumerate(epoch.records):
            flush = int(count == 0 or (position == 0 and epoch.flush) or position in epoch.flush_at)
            symbol = Symbol(count=wrap(count, 16), parity=(count + epoch.parity_offset) & 1, epoch=epoch_bit,
                            flush=flush, mode=epoch.mode, record=record, config=epoch.config,
                            theta=turn_of(thetas, count) if thetas else 0, gear=gear_of(gears, count))
            if epoch.mode == ARTM:
                artm.add(symbol)
            elif epoch.mode == PCMFM:
                pcmfm.add(symbol)
            else:
                expect_soqpsk(symbol, rng)
            symbols.append(symbol)
            count += 1
    return symbols


# Bench

def value_of(signal, bits=None):
    value = int(signal.value)
    return to_signed(value, bits) if bits else value


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= wrap(int(value), bits) << (bits * index)
    return word


class Bench:
    def __init__(self, dut, rng, gap_max=3, pass_gap_max=3, theta_delay=(1, 6), slow_theta=0.0):
        self.dut = dut
        self.rng = rng
        self.gap_max = gap_max
        self.pass_gap_max = pass_gap_max
        self.theta_delay = theta_delay
        self.slow_theta = slow_theta
        self.thetas = []
        self.gears = []
        self.cycle = 0
        self.branches_checked = 0
        self.steps_checked = 0
        self.steps_nonzero = 0
        self.loops_checked = 0
        self.theta_waits = 0
        self.accepted = []
        self.preparations = defaultdict(list)

    def set_config(self, symbol):
        dut = self.dut
        config = symbol.config
        dut.cfg_mode.value = symbol.mode
        dut.cfg_artm_energy_gain.value = config.get("artm_energy_gain", 0)
        dut.cfg_artm_acq_enable.value = config.get("artm_acq_enable", 0)
        registers = config.get("pcmfm_registers")
        if registers is None:
            for name in ("feed_forward", "expected", "energy", "phase_step"):
                getattr(dut, f"cfg_pcmfm_{name}").value = 0
            return
        dut.cfg_pcmfm_feed_forward.value = pack(registers.feed_forward, 16)
        dut.cfg_pcmfm_expected.value = pack(np.asarray(registers.expected).reshape(-1), 16)
        dut.cfg_pcmfm_energy.value = pack(registers.energy, 16)
        dut.cfg_pcmfm_phase_step.value = int(registers.phase_step)

    def drive_record(self, symbol):
        dut = self.dut
        dut.mf_valid.value = 1
        dut.mf_sample_index.value = wrap(4 * symbol.count, 16)
        dut.mf_count.value = symbol.count
        dut.mf_parity.value = symbol.parity
        dut.mf_epoch.value = symbol.epoch
        dut.mf_flush.value = symbol.flush
        for name, pair in zip(("y0", "y1", "y2", "el"), symbol.record):
            getattr(dut, f"mf_{name}_i").value = wrap(pair[0], 16)
            getattr(dut, f"mf_{name}_q").value = wrap(pair[1], 16)

    def idle_acs(self):
        dut = self.dut
        dut.acs_start.value = 0
        dut.lookup_valid.value = 0
        dut.lookup_fresh.value = 0
        dut.lookup_previous.value = 0
        dut.lookup_full_phase.value = 0
        dut.decision_valid.value = 0

    def theta_due(self, now):
        """Cycle of the next Theta beat, after the loop input of its symbol, sometimes several symbols late."""
        if self.rng.random() < self.slow_theta:
            return now + self.rng.randint(60, 200)
        return now + self.rng.randint(*self.theta_delay)

    def watch_theta_wait(self):
        unit = self.dut.u_branch_metric
        if int(unit.buffer_count_q.value) and not int(unit.turn_ready.value):
            self.theta_waits += 1

    async def reset(self, first_symbol):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.mf_valid.value = 0
        dut.theta_valid.value = 0
        dut.theta_psp_on.value = 0
        dut.theta_psp_rate.value = 0
        dut.decision_step.value = 0
        self.idle_acs()
        self.set_config(first_symbol)
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.mf_ready.value) == 0, "mf_ready high in reset"
            assert int(dut.loops_valid.value) == 0, "loop input valid in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def schedule_pass(self, events, symbol, start, slot):
        """Lookups of every ending state back to back, then the decision."""
        cycle = start + LOOKUP_OFFSET
        for state, lookup in enumerate(symbol.lookups):
            events[cycle].append(("lookup", slot, lookup))
            events[cycle + BRANCH_LATENCY].append(("branch", symbol.count, state, lookup.branches))
            events[cycle + STEP_LATENCY].append(("step", symbol.count, state, lookup.steps))
            cycle += 1
        last = cycle - 1
        events[last + DECISION_OFFSET].append(("decision", slot, symbol.decision))
        return last + NEXT_PASS_OFFSET + (self.rng.randint(0, self.pass_gap_max) if self.rng.random() < 0.3 else 0)

    def apply(self, action):
        dut = self.dut
        kind, slot, payload = action
        if kind == "lookup":
            dut.lookup_valid.value = 1
            dut.lookup_slot.value = slot
            dut.lookup_hypothesis.value = pack(payload.hypotheses, 7)
            dut.lookup_phase.value = pack(payload.phases, 16)
            dut.lookup_fresh.value = payload.fresh
            dut.lookup_previous.value = pack(payload.previous, 2)
            dut.lookup_full_phase.value = pack(payload.full_phases, 16)
        else:
            dut.decision_valid.value = 1
            dut.decision_slot.value = slot
            dut.decision_state.value = payload["state"]
            dut.decision.value = payload["decision"]
            dut.decision_hypothesis.value = payload["hypothesis"]
            dut.decision_phase.value = payload["phase"]
            dut.decision_predecessor.value = payload["predecessor"]
            dut.decision_previous.value = payload["previous"]
            dut.decision_distance.value = payload["distance"]
            dut.decision_step.value = wrap(payload.get("step", 0), STEP_BITS)

    def check_branches(self, count, state, expected):
        word = int(self.dut.branch.value)
        for lane, value in enumerate(expected):
            if value is None:
                continue
            got = to_signed(word >> (BM_BITS * lane), BM_BITS)
            assert got == value, f"symbol {count} state {state} lane {lane}: branch {got}, expected {value}"
            self.branches_checked += 1

    def check_steps(self, count, state, expected):
        word = int(self.dut.step.value)
        for lane, value in enumerate(expected):
            got = to_signed(word >> (STEP_BITS * lane), STEP_BITS)
            assert got == value, f"symbol {count} state {state} lane {lane}: step {got}, expected {value}"
            self.steps_checked += 1
            self.steps_nonzero += int(value != 0)

    def watch_preparation(self, state):
        """Cycles from taking a record to its full slot, per mode."""
        unit = self.dut.u_branch_metric
        if int(unit.prep_take.value):
            state["start"] = (self.cycle, int(unit.take_mode.value))
        if int(unit.prep_done.value) and state.get("start") is not None:
            begin, mode = state.pop("start")
            self.preparations[mode].append(self.cycle - begin)

    async def run(self, symbols, limit):
        dut = self.dut
        rng = self.rng
        events = defaultdict(list)
        index = 0
        presenting = False
        gap = 0
        passes = 0
        next_start = 0
        start_pending = None
        loops = 0
        valid_seen = False
        prep = {}
        begin = self.cycle
        beats = []
        last_due = 0

        while loops < len(symbols):
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle - begin < limit, (
                f"watchdog: {index}/{len(symbols)} records, {passes} passes, {loops} loop inputs")

            # Records, a new epoch only once every loop input of the last one is out
            if not presenting and index < len(symbols):
                symbol = symbols[index]
                new_epoch = index > 0 and symbol.epoch != symbols[index - 1].epoch
                if gap > 0:
                    gap -= 1
                elif not new_epoch or loops == index:
                    if new_epoch:
                        self.set_config(symbol)
                    self.drive_record(symbol)
                    presenting = True
            if not presenting:
                dut.mf_valid.value = 0

            # ACS side
            self.idle_acs()
            if start_pending is not None:
                dut.acs_start.value = 1
                symbol = symbols[passes]
                next_start = self.schedule_pass(events, symbol, self.cycle, start_pending)
                passes += 1
                start_pending = None
            for action in events.get(self.cycle, []):
                if action[0] not in ("branch", "step"):
                    self.apply(action)

            # Loops side, Theta(n) in symbol order once the loop input of n is out
            dut.theta_valid.value = 0
            if beats and beats[0][0] <= self.cycle:
                _, count = beats.pop(0)
                dut.theta_valid.value = 1
                dut.theta_count.value = wrap(count, 16)
                dut.theta_value.value = self.thetas[count]
                psp_on, psp_rate = self.gears[count] if self.gears else (0, 0)
                dut.theta_psp_on.value = psp_on
                dut.theta_psp_rate.value = psp_rate

            await ReadOnly()

            for action in events.pop(self.cycle, []):
                if action[0] == "branch":
                    self.check_branches(*action[1:])
                elif action[0] == "step":
                    self.check_steps(*action[1:])
            self.watch_preparation(prep)
            self.watch_theta_wait()

            if presenting and int(dut.mf_ready.value):
                presenting = False
                self.accepted.append((self.cycle, symbols[index].mode))
                index += 1
                gap = rng.randint(0, self.gap_max) if rng.random() < 0.5 else 0

            valid_seen = bool(int(dut.acs_valid.value))
            if valid_seen and passes < len(symbols) and self.cycle + 1 >= next_start:
                count = value_of(dut.acs_count)
                assert count == symbols[passes].count, (
                    f"pass {passes}: slot holds symbol {count}, expected {symbols[passes].count}")
                start_pending = value_of(dut.acs_slot)

            if int(dut.loops_valid.value):
                got = (value_of(dut.loops_count), value_of(dut.loops_best_state), value_of(dut.loops_decision),
                       value_of(dut.loops_correlation_i, CORR_BITS), value_of(dut.loops_correlation_q, CORR_BITS),
                       value_of(dut.loops_timing_error, CORR_BITS), value_of(dut.loops_best_distance),
                       value_of(dut.loops_psp_step, STEP_BITS))
                expected = symbols[loops].loop
                assert got == expected, f"loop input {loops}: got {got}, expected {expected}"
                last_due = max(last_due + 1, self.theta_due(self.cycle))
                beats.append((last_due, loops))
                loops += 1
                self.loops_checked += 1

    def report(self, log):
        names = {MIL: "SOQPSK-MIL", TG: "SOQPSK-TG", PCMFM: "PCM/FM", ARTM: "ARTM"}
        for mode, cycles in sorted(self.preparations.items()):
            log.info("%s preparation: %d to %d cycles from take to full slot over %d records", names[mode],
                     min(cycles), max(cycles), len(cycles))


async def start_bench(dut, seed, **options):
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    rng = random.Random(seed)
    return Bench(dut, rng, **options), rng


def with_thetas(bench, rng, epochs, gears=False):
    """Symbols of the epochs on a random carrier phase per symbol, which the bench sends as the loops, and
    with gears a random fine-phase gear sent with each."""
    count = sum(len(epoch.records) for epoch in epochs)
    bench.thetas = random_thetas(rng, count)
    bench.gears = random_gears(rng, count) if gears else []
    return build_symbols(rng, epochs, bench.thetas, bench.gears)


def soqpsk_config():
    return {}


# Tests

@cocotb.test()
async def artm_records(dut):
    """Noisy and random ARTM records in both parities, a flush inside an epoch, a gain change without a
    flush and an SOQPSK epoch between two ARTM trellises."""
    bench, rng = await start_bench(dut, 11)
    noisy, gain = artm_noisy_records(5, 160)
    epochs = [
        Epoch(ARTM, noisy, {"artm_energy_gain": gain}, flush_at=(83,)),
        Epoch(ARTM, random_records(rng, 90, 12000), {"artm_energy_gain": rng.randrange(1 << 16)},
              flush=False),
        Epoch(MIL, random_records(rng, 30, 8000), soqpsk_config(), parity_offset=1),
        Epoch(ARTM, random_records(rng, 80, 32767), {"artm_energy_gain": 65535}, parity_offset=1),
    ]
    symbols = with_thetas(bench, rng, epochs)
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    bench.report(dut._log)
    dut._log.info("%d symbols, %d branch metrics and %d loop inputs checked", len(symbols),
                  bench.branches_checked, bench.loops_checked)


@cocotb.test()
async def artm_fine_phase_records(dut):
    """ARTM with the acquisition on: random gears sent with the carrier phase, random feedback phases in
    every state, records and passes back to back, flushes, an epoch with the acquisition off and others in
    other modes, which drop the gears they find. Every branch metric, step and loop input against the model."""
    bench, rng = await start_bench(dut, 88, gap_max=0, pass_gap_max=0)
    noisy, gain = artm_noisy_records(15, 150)
    fine = {"artm_energy_gain": gain, "artm_acq_enable": 1, "random_bank": 0.6}
    epochs = [
        Epoch(ARTM, noisy, fine, flush_at=(40, 41, 97)),
        Epoch(ARTM, random_records(rng, 40, 12000), {"artm_energy_gain": gain}),
        Epoch(ARTM, random_records(rng, 70, 32767), dict(fine, artm_energy_gain=rng.randrange(1 << 16)),
              parity_offset=1),
        Epoch(PCMFM, random_records(rng, 20, 20000), {"pcmfm_registers": random_pcmfm_registers(rng)}),
        Epoch(MIL, random_records(rng, 20, 8000), soqpsk_config()),
        Epoch(ARTM, random_records(rng, 60, 4000), dict(fine, random_bank=0.0)),
    ]
    symbols = with_thetas(bench, rng, epochs, gears=True)
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    bench.report(dut._log)
    on = sum(1 for symbol in symbols if symbol.gear[0] and symbol.config.get("artm_acq_enable"))
    dut._log.info("%d symbols, %d with the fine phase on, %d branch metrics, %d steps (%d not 0) and %d loop "
                  "inputs checked", len(symbols), on, bench.branches_checked, bench.steps_checked,
                  bench.steps_nonzero, bench.loops_checked)
    assert bench.steps_nonzero > 5000, f"only {bench.steps_nonzero} steps not 0"
    start = 20
    window = [cycle for cycle, _ in bench.accepted[start:start + 100]]
    rate = (window[-1] - window[0]) / (len(window) - 1)
    dut._log.info("ARTM with the fine phase: %.2f cycles per record at full speed", rate)
    assert rate <= 48, f"{rate:.2f} cycles per record"


@cocotb.test()
async def pcmfm_records(dut):
    """Noisy PCM/FM records with the h = 0.7 tables, a flush inside the epoch, an SOQPSK epoch that
    leaves the delay lines alone, and random tables."""
    bench, rng = await start_bench(dut, 22)
    noisy, registers = pcmfm_noisy_records(7, 200)
    epochs = [
        Epoch(PCMFM, noisy, {"pcmfm_registers": registers}, flush_at=(97,)),
        Epoch(TG, random_records(rng, 30, 8000), soqpsk_config()),
        Epoch(PCMFM, random_records(rng, 80, 20000), {"pcmfm_registers": random_pcmfm_registers(rng)}),
        Epoch(PCMFM, random_records(rng, 60, 32767), {"pcmfm_registers": random_pcmfm_registers(rng)},
              flush=False),
    ]
    symbols = with_thetas(bench, rng, epochs)
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    bench.report(dut._log)
    dut._log.info("%d symbols, %d branch metrics and %d loop inputs checked", len(symbols),
                  bench.branches_checked, bench.loops_checked)


@cocotb.test()
async def pcmfm_entry_saturation(dut):
    """PCM/FM tables at full scale on full-scale records, so that table entries clamp at both ends of 18 bits,
    with a table change without a flush and a flush inside an epoch."""
    bench, rng = await start_bench(dut, 77)
    epochs = [
        Epoch(PCMFM, random_records(rng, 60, 32767), {"pcmfm_registers": extreme_pcmfm_registers(rng)},
              flush_at=(31,)),
        Epoch(PCMFM, random_records(rng, 60, 32767), {"pcmfm_registers": extreme_pcmfm_registers(rng)},
              flush=False),
        Epoch(PCMFM, random_records(rng, 40, 4000), {"pcmfm_registers": extreme_pcmfm_registers(rng)}),
    ]
    symbols = with_thetas(bench, rng, epochs)
    clamped = clamped_entries(symbols)
    assert clamped["high"] > 0 and clamped["low"] > 0, f"the model clamps entries {clamped}"
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    dut._log.info("%d symbols, %d branch metrics and %d loop inputs checked, entries clamped by the model %s",
                  len(symbols), bench.branches_checked, bench.loops_checked, clamped)


@cocotb.test()
async def soqpsk_records(dut):
    """Random SOQPSK-MIL and SOQPSK-TG records on random quarter-turn phases."""
    bench, rng = await start_bench(dut, 33)
    epochs = [
        Epoch(MIL, random_records(rng, 150, 32767), soqpsk_config()),
        Epoch(TG, random_records(rng, 150, 3000), soqpsk_config(), flush_at=(40, 41)),
    ]
    symbols = with_thetas(bench, rng, epochs)
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    dut._log.info("%d symbols, %d branch metrics and %d loop inputs checked", len(symbols),
                  bench.branches_checked, bench.loops_checked)


@cocotb.test()
async def preparation_cycles(dut):
    """Records back to back and the ACS at full speed: cycles per record of every mode."""
    bench, rng = await start_bench(dut, 44, gap_max=0, pass_gap_max=0)
    artm, gain = artm_noisy_records(9, 120)
    pcmfm, registers = pcmfm_noisy_records(10, 120)
    epochs = [
        Epoch(ARTM, artm, {"artm_energy_gain": gain}),
        Epoch(PCMFM, pcmfm, {"pcmfm_registers": registers}),
        Epoch(MIL, random_records(rng, 120, 8000), soqpsk_config()),
    ]
    symbols = with_thetas(bench, rng, epochs)
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    bench.report(dut._log)
    budgets = {ARTM: 46, PCMFM: 22}
    for mode, budget in budgets.items():
        worst = max(bench.preparations[mode])
        assert worst <= budget, f"mode {mode}: preparation takes {worst} cycles"
    symbol_budgets = {ARTM: 48, PCMFM: 24, MIL: 24}
    start = 0
    for epoch in epochs:
        window = [cycle for cycle, mode in bench.accepted[start + 20:start + len(epoch.records)]]
        rate = (window[-1] - window[0]) / (len(window) - 1)
        dut._log.info("mode %d: %.2f cycles per record at full speed", epoch.mode, rate)
        assert rate <= symbol_budgets[epoch.mode], f"mode {epoch.mode}: {rate:.2f} cycles per record"
        start += len(epoch.records)


@cocotb.test()
async def carrier_phase_waits(dut):
    """Every mode with the loops now and then several symbols late, so that records wait for their carrier
    phase, and a carrier phase in every quadrant."""
    bench, rng = await start_bench(dut, 55, slow_theta=0.08)
    artm, gain = artm_noisy_records(12, 60)
    pcmfm, registers = pcmfm_noisy_records(13, 60)
    epochs = [
        Epoch(PCMFM, pcmfm, {"pcmfm_registers": registers}),
        Epoch(ARTM, artm, {"artm_energy_gain": gain}),
        Epoch(TG, random_records(rng, 60, 32767), soqpsk_config()),
        Epoch(PCMFM, random_records(rng, 40, 32767), {"pcmfm_registers": random_pcmfm_registers(rng)},
              flush=False),
    ]
    symbols = with_thetas(bench, rng, epochs)
    assert {theta >> 30 for theta in bench.thetas} == {0, 1, 2, 3}
    await bench.reset(symbols[0])
    await bench.run(symbols, limit=100000)
    dut._log.info("%d symbols, %d branch metrics and %d loop inputs checked, %d cycles waiting for Theta",
                  len(symbols), bench.branches_checked, bench.loops_checked, bench.theta_waits)
    assert bench.theta_waits > 0, "no record waited for its carrier phase"


@cocotb.test()
async def first_records_after_reset(dut):
    """A few records of every mode after each of several resets, some with Theta beats still queued: the
    first three records after a reset are turned by 0."""
    rng = random.Random(66)
    bench, _ = await start_bench(dut, 66)
    for mode in (MIL, ARTM, PCMFM, TG, ARTM):
        if mode == ARTM:
            records, gain = artm_noisy_records(rng.randrange(1000), 7)
            config = {"artm_energy_gain": gain}
        elif mode == PCMFM:
            records, registers = pcmfm_noisy_records(rng.randrange(1000), 7)
            config = {"pcmfm_registers": registers}
        else:
            records, config = random_records(rng, 7, 20000), soqpsk_config()
        bench.rng = rng
        symbols = with_thetas(bench, rng, [Epoch(mode, records, config)])
        await bench.reset(symbols[0])
        await bench.run(symbols, limit=20000)
    dut._log.info("%d branch metrics and %d loop inputs checked", bench.branches_checked, bench.loops_checked)


# Pytest entry point

def test_branch_metric():
    testcases = ["artm_records", "artm_fine_phase_records", "pcmfm_records", "pcmfm_entry_saturation", "soqpsk_records", "preparation_cycles", "carrier_phase_waits",
                 "first_records_after_reset"]
    cw_runner.build_and_run("cw_branch_metric_harness", BUILD_ROOT / "branch_metric", Path(__file__).stem,
                            testcases, 31, file_lists=["rtl/cw_branch_metric.f"],
                            sources=["dv/tb/branch_metric/cw_branch_metric_harness.sv"],
                            expected_count=len(testcases))
