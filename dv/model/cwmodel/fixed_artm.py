"""Bit-exact ARTM CPM detector: tilt, hypothesis table and the 32-state tilted-phase trellis."""

import argparse
import sys
import time
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import artm, channel, pulses, waveforms
from .fixed_common import PHASE_WIDTH, PM_WIDTH, PSP_STEP_WIDTH
from .fixed_pcmfm import (
    AGC_AMPLITUDE,
    cos_sin,
    HYPOTHESIS_WIDTH,
    ROTATION_SHIFT,
    TracedSymbols,
    best_state,
    margin_code,
    matched_filter,
    mf_shift_for,
    quantize,
    report_crossings,
    rsh,
    sat,
    select,
    signal_amplitude,
    traceback,
    wrap,
    wrap_signed,
)

NUM_STATES = 32
PHASE_STATES = 8
TILT_MODULUS = 32
WEIGHT_SHIFT = 12
ENERGY_SHIFT = 12
GAIN_SHIFT = 4
ENERGY_GAIN_LIMIT = 0xFFFF
PHASE_UNIT = 1 << 12
TILT_UNIT = 1 << 11
STEP_MAX = (1 << (PSP_STEP_WIDTH - 1)) - 1
STEP_MIN = -(1 << (PSP_STEP_WIDTH - 1))

# Rotation by exp(-j pi a / 16) with Q1.14 constants
ROTATION_COS = pulses.round_half_away(16384 * np.cos(np.pi * np.arange(TILT_MODULUS) / 16))
ROTATION_SIN = pulses.round_half_away(16384 * np.sin(np.pi * np.arange(TILT_MODULUS) / 16))

UNITS = np.arange(4)
LOW_COMPONENT = 2 * (UNITS & 1) - 1
HIGH_COMPONENT = 2 * (UNITS >> 1) - 1


def rotate(xi, xq, index):
    index = np.asarray(index) & (TILT_MODULUS - 1)
    c = ROTATION_COS[index]
    s = ROTATION_SIN[index]
    return rsh(xi * c + xq * s, ROTATION_SHIFT), rsh(xq * c - xi * s, ROTATION_SHIFT)


def rotation_trig(angle, sine_table):
    """cos and sin of a 16-bit angle: the NCO sine table, or cr and sr of the pi/16 grid from angle[15:11]."""
    angle = np.asarray(angle, dtype=np.int64)
    if sine_table:
        return cos_sin(angle)
    index = angle >> 11
    return ROTATION_COS[index], ROTATION_SIN[index]


def shift_round(x, shift):
    """rsh with a shift per element, 0 included."""
    return (x + ((1 << shift) >> 1)) >> shift


# Fixed constants


@lru_cache(maxsize=None)
def weight_table():
    """W2_p[c, u] in Q3.12 as (parity, c, u, component)."""
    table = np.zeros((2, 4, 4, 2), dtype=np.int64)
    for parity in (0, 1):
        before = artm.phase_step(parity ^ 1)
        weights = artm.hypothesis_weights(parity)[2] * np.exp(-1j * np.pi * before * UNITS[:, None] / 8)
        table[parity, ..., 0] = pulses.round_half_away(weights.real * 2**WEIGHT_SHIFT)
        table[parity, ..., 1] = pulses.round_half_away(weights.imag * 2**WEIGHT_SHIFT)
    table.setflags(write=False)
    return table


@lru_cache(maxsize=None)
def energy_constants():
    """dE_p[c, u] in unsigned Q4.12 as (parity, c, u)."""
    table = pulses.round_half_away(artm.energy_table(artm.artm_pulse_set()) * 2**ENERGY_SHIFT)
    table.setflags(write=False)
    return table


# Imaginary part that the tail of symbol n adds to the one-late hypothesis of symbol n - 1 on the right path,
# dI_p[u', u] in signed Q4.12 of G_e, from measure_psp_bias(). Rows u' = 0..3, columns u = 0..3.
PSP_BIAS_CONSTANTS = (
    ((-5294, 5486, 21613, 32006), (-12583, -2366, 13141, 22888), (-22888, -13141, 2366, 12583),
     (-32006, -21613, -5486, 5294)),
    ((4087, 12876, 23898, 32410), (-5003, 3068, 13222, 20757), (-20757, -13222, -3068, 5003),
     (-32410, -23898, -12876, -4087)),
)


def measure_psp_bias(symbols=32768, seed=11):
    """dI_p[u', u]: mean imaginary part of the one-late correlation of a clean, synchronized signal per parity
    and symbol pair, made antisymmetric (dI_p[3 - u', 3 - u] = -dI_p[u', u]) and scaled to G_e."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, 2 * symbols).astype(np.int8)
    wave = waveforms.transmit(waveforms.ARTM_CPM, bits, 4)
    settings = artm_settings()
    records = records_from_interpolants(quantize(wave.samples[None], settings.amplitude), settings, symbols)
    trellis = ArtmTrellis(settings.energy_gain)
    imaginary = np.zeros(symbols)
    for n in range(symbols):
        imaginary[n] = trellis.step(records[:, n], n & 1, 0, True).correlation[0, 1]
    units = (np.asarray(wave.symbols) + 3) // 2
    sums = np.zeros((2, 4, 4))
    counts = np.zeros((2, 4, 4))
    for n in range(64, symbols - 8):
        key = ((n - 1) & 1, units[n - 1], units[n])
        sums[key] += imaginary[n]
        counts[key] += 1
    mean = sums / counts
    mean = (mean - mean[:, ::-1, ::-1]) / 2
    return pulses.round_half_away(mean * 2**16 / settings.energy_gain).astype(np.int64)


@lru_cache(maxsize=None)
def psp_bias(energy_gain):
    """Ibias_p[u', u] = rsh(G_e * dI_p[u', u], 16) as (parity, u', u)."""
    constants = np.array(PSP_BIAS_CONSTANTS, dtype=np.int64)
    table = rsh(int(energy_gain) * constants, 16)
    table.setflags(write=False)
    return table


# Registers and MF settings


@dataclass
class ArtmSettings:
    slots: dict
    amplitude: float
    tap_scale: float
    mf_shift: int
    record_gain: float
    energy_gain: int


def energy_gain_code(record_gain):
    """G_e, half the record gain, in unsigned Q12.4."""
    return int(min(ENERGY_GAIN_LIMIT, round(record_gain / 2 * 2**GAIN_SHIFT)))


def artm_settings(amplitude=AGC_AMPLITUDE):
    images, tap_scale = artm.coefficient_images(artm.artm_pulse_set())
    mf_shift = mf_shift_for(max(np.sum(np.abs(images[8])), np.sum(np.abs(images[12]))))
    record_gain = amplitude * tap_scale / 2**mf_shift
    return ArtmSettings(images, amplitude, tap_scale, mf_shift, record_gain, energy_gain_code(record_gain))


def records_from_interpolants(x, settings, count, parity_offset=0):
    """Records (batch, count, 4, 2): y0, y1, y2 and y_el, each with the pulses of its symbol's parity."""
    records = np.zeros((x.shape[0], count, 4, 2), dtype=np.int64)
    for parity, slots in artm.ARTM_SLOTS.items():
        for pulse, slot in enumerate(slots):
            y = matched_filter(x, settings.slots[slot], 0, settings.mf_shift, count)
            chosen = ((np.arange(count) + parity_offset) & 1) == parity
            records[:, chosen, pulse] = y[:, chosen]
    return records


# Trellis
#
# State E = 4 phi + u. Candidate c = u[n-1] comes from 4 ((phi - k' c) mod 8) + c, and the top bit of the
# feedback phase holds t, the eighth bit of the full tilted phase.


def predecessors(parity):
    before = 5 - parity
    ending = np.arange(NUM_STATES)[:, None]
    candidate = UNITS[None, :]
    return 4 * (((ending >> 2) - before * candidate) % PHASE_STATES) + candidate


PREDECESSORS = np.stack([predecessors(0), predecessors(1)])


@dataclass
class ArtmStep:
    decisions: np.ndarray
    margins: np.ndarray
    best_state: np.ndarray
    decision: np.ndarray
    correlation: np.ndarray
    timing_error: np.ndarray
    hypotheses: np.ndarray
    energy: np.ndarray
    branch: np.ndarray
    tilt: int
    best_distance: np.ndarray = None
    psp_step: np.ndarray = None


class ArtmTrellis:
    def __init__(self, energy_gain, batch=1):
        self.energy_gain = int(energy_gain)
        self.batch = batch
        self.flush()

    def flush(self):
        self.metric = np.zeros((self.batch, NUM_STATES), dtype=np.int64)
        self.phase = np.zeros((self.batch, NUM_STATES), dtype=np.int64)
        self.tilt = 0
        self.previous = None
        self.best_phase = np.zeros(self.batch, dtype=np.int64)

    def hypotheses(self, records, parity):
        """G[c, u] as (batch, c, u, component) and the energy term Ebias[c, u]."""
        k = 4 + parity
        tilt = self.tilt
        y0, y1, y2 = (records[:, pulse] for pulse in range(3))

        first = rotate(y0[:, 0:1], y0[:, 1:2], tilt + k * (2 * UNITS - 3))
        low = rotate(y1[:, 0:1], y1[:, 1:2], tilt + k * LOW_COMPONENT)
        high = rotate(y1[:, 0:1], y1[:, 1:2], tilt + 2 * k * HIGH_COMPONENT)
        ti, tq = rotate(y2[:, 0], y2[:, 1], tilt)
        weights = weight_table()[parity]
        wi = weights[..., 0][None]
        wq = weights[..., 1][None]
        ti = ti[:, None, None]
        tq = tq[:, None, None]
        third_i = rsh(ti * wi + tq * wq, WEIGHT_SHIFT)
        third_q = rsh(tq * wi - ti * wq, WEIGHT_SHIFT)

        gi = sat((first[0] + low[0] + high[0])[:, None, :] + third_i, HYPOTHESIS_WIDTH)
        gq = sat((first[1] + low[1] + high[1])[:, None, :] + third_q, HYPOTHESIS_WIDTH)
        energy = rsh(self.energy_gain * energy_constants()[parity], GAIN_SHIFT + ENERGY_SHIFT)
        return np.stack([gi, gq], axis=-1), energy

    def step(self, records, parity, margin_shift=0, sine_table=False, psp_on=0, psp_rate=0):
        """records (batch, 4, 2) holds y0, y1, y2 and y_el of one symbol. sine_table is artm_acq_enable of the
        record's epoch, and psp_on and psp_rate its gear (scalars or one per channel of the batch)."""
        k = 4 + parity
        before = 5 - parity
        table, energy = self.hypotheses(records, parity)
        index = np.arange(self.batch)

        # branch metrics on the predecessor's full phase
        source = PREDECESSORS[parity]
        candidate = UNITS[None, :]
        data = (np.arange(NUM_STATES) & 3)[:, None]
        angle = wrap(self.phase[:, source] + PHASE_UNIT * ((source >> 2) + before * candidate)[None], PHASE_WIDTH)
        cos, sin = rotation_trig(angle, sine_table)
        gi = table[:, candidate, data, 0]
        gq = table[:, candidate, data, 1]
        real = rsh(gi * cos + gq * sin, ROTATION_SHIFT)
        branch = real - energy[candidate, data][None]

        # fine-phase step: the phase error of each predecessor's own symbol, one symbol late, less the part that
        # the candidate's symbol adds to it
        step = np.zeros_like(branch)
        if self.previous is not None and np.any(psp_on):
            error = self.late_errors(parity)
            on = np.asarray(psp_on, dtype=np.int64).reshape(-1, 1, 1) != 0
            rate = np.asarray(psp_rate, dtype=np.int64).reshape(-1, 1, 1)
            step = np.where(on, np.clip(shift_round(error, rate), STEP_MIN, STEP_MAX), 0)

        # add, compare, select
        candidates = wrap(self.metric[:, source] + branch, PM_WIDTH)
        winner, metric, distance = select(candidates)
        chosen = np.take_along_axis(angle, winner[..., None], axis=2)[..., 0]
        chosen_step = np.take_along_axis(step, winner[..., None], axis=2)[..., 0]
        phase = wrap(chosen - PHASE_UNIT * (np.arange(NUM_STATES) >> 2)[None] + chosen_step, PHASE_WIDTH)
        margins = margin_code(distance, margin_shift)

        # zero-delay decision
        best = best_state(metric)
        decision = winner[index, best]

        # The loop inputs are those of the previous symbol at the predecessor of the best state. The
        # zero-delay u[n] is wrong on about one symbol in five even without noise, which flattens both
        # error characteristics, while u[n-1] is settled one symbol later.
        correlation = np.zeros((self.batch, 2), dtype=np.int64)
        timing_error = np.zeros(self.batch, dtype=np.int64)
        fine_step = np.zeros(self.batch, dtype=np.int64)
        if self.previous is not None:
            old_table, old_records, old_tilt, old_parity, old_winner = self.previous
            state = source[best, decision]
            units = state & 3
            old_decision = old_winner[index, state]
            full = wrap(PHASE_UNIT * (state >> 2) + self.phase[index, state], PHASE_WIDTH)
            g = old_table[index, old_decision, units]
            cos_c, sin_c = rotation_trig(full, sine_table)
            correlation = np.stack([rsh(g[:, 0] * cos_c + g[:, 1] * sin_c, ROTATION_SHIFT),
                                    rsh(g[:, 1] * cos_c - g[:, 0] * sin_c, ROTATION_SHIFT)], axis=-1)
            if sine_table:
                # the tail of symbol n, as in the fine-phase error
                correlation[:, 1] -= psp_bias(self.energy_gain)[old_parity][units, best & 3]
            early_late = old_records[:, 3]
            angle_el = wrap(TILT_UNIT * (old_tilt + (4 + old_parity) * (2 * units - 3)) + full, PHASE_WIDTH)
            cos_t, sin_t = rotation_trig(angle_el, sine_table)
            timing_error = rsh(early_late[:, 0] * cos_t + early_late[:, 1] * sin_t, ROTATION_SHIFT)
            fine_step = wrap_signed(phase[index, best] - self.best_phase, PSP_STEP_WIDTH)

        result = ArtmStep(winner, margins, best, decision, correlation, timing_error, table, energy, branch,
                          self.tilt, distance[index, best], fine_step)
        self.previous = (table, records, self.tilt, parity, winner)
        self.metric = metric
        self.phase = phase
        self.best_phase = phase[index, best]
        self.tilt = (self.tilt - 3 * k) % TILT_MODULUS
        return result

    def late_errors(self, parity):
        """Phase error e(S, u) per predecessor S and candidate symbol u, (batch, 32, 4) by ending state and
        candidate. Each predecessor's hypothesis of symbol n - 1 is turned by its own full phase, and the
        imaginary part that the tail of symbol n adds is taken off with the constant of (parity, u[n-1], u[n])."""
        old_table, _, _, old_parity, old_winner = self.previous
        index = np.arange(self.batch)[:, None]
        states = np.arange(NUM_STATES)
        g = old_table[index, old_winner, (states & 3)[None]]
        full = wrap(PHASE_UNIT * (states >> 2)[None] + self.phase, PHASE_WIDTH)
        cos, sin = cos_sin(full)
        imaginary = rsh(g[..., 1] * cos - g[..., 0] * sin, ROTATION_SHIFT)
        bias = psp_bias(self.energy_gain)[old_parity]
        source = PREDECESSORS[parity]
        units = (np.arange(NUM_STATES) & 3)[:, None]
        return imaginary[:, source] - bias[(source & 3), units][None]


def artm_predecessor_of(parities):
    def predecessor(state, decision, symbol):
        return PREDECESSORS[parities[symbol]][state, decision]

    return predecessor


def artm_bits(states):
    """Two bits per traced state, u[1] and then u[1] xor u[0]."""
    units = np.asarray(states) & 3
    first = units >> 1
    second = first ^ (units & 1)
    return np.stack([first, second], axis=-1).reshape(units.shape[0], -1).astype(np.int8)


@dataclass
class ArtmRun:
    steps: list
    decisions: np.ndarray
    margins: np.ndarray
    best: np.ndarray
    traced: TracedSymbols
    bits: np.ndarray


def run_artm(records, energy_gain, depth=48, parity_offset=0, margin_shift=0):
    """Run records (batch, count, 4, 2) through a fresh trellis and trace it."""
    batch, count = records.shape[:2]
    parities = (np.arange(count) + parity_offset) & 1
    trellis = ArtmTrellis(energy_gain, batch)
    steps = []
    decisions = np.zeros((batch, count, NUM_STATES), dtype=np.int64)
    margins = np.zeros_like(decisions)
    best = np.zeros((batch, count), dtype=np.int64)
    for n in range(count):
        result = trellis.step(records[:, n], int(parities[n]), margin_shift)
        decisions[:, n] = result.decisions
        margins[:, n] = result.margins
        best[:, n] = result.best_state
        steps.append(result)
    traced = traceback(decisions, margins, best, depth, artm_predecessor_of(parities))
    return ArtmRun(steps, decisions, margins, best, traced, artm_bits(traced.states))


# Fixed point against floating point


def compare(ebn0_db, num_bits, rng, depth=48, frame_symbols=4096, batch=32, guard_symbols=16):
    """(floating-point errors, fixed-point errors, counted bits) on the same noisy frames."""
    sps = 4
    settings = artm_settings(signal_amplitude(ebn0_db, 2, sps))
    detector = artm.ArtmDetector(traceback_depth=depth, known_start=False)
    counted = 2 * (frame_symbols - 2 * guard_symbols)
    inner = slice(2 * guard_symbols, 2 * (frame_symbols - guard_symbols))
    float_errors = fixed_errors = done = 0
    while done < num_bits:
        frames = max(1, min(batch, -(-(num_bits - done) // counted)))
        tables, received, sent = [], [], []
        for _ in range(frames):
            bits = rng.integers(0, 2, 2 * frame_symbols).astype(np.int8)
            wave = waveforms.transmit(waveforms.ARTM_CPM, bits, sps)
            noisy = channel.add_noise(wave.samples, sps, ebn0_db, 2, rng)
            tables.append(detector.tables(noisy, frame_symbols))
            received.append(noisy)
            sent.append(bits)
        decided = detector.detect_batch(np.stack(tables))

        length = max(r.size for r in received)
        x = quantize(np.stack([np.pad(r, (0, length - r.size)) for r in received]), settings.amplitude)
        records = records_from_interpolants(x, settings, frame_symbols)
        fixed = run_artm(records, settings.energy_gain, depth).bits

        for symbols, hard, bits in zip(decided, fixed, sent):
            float_errors += int(np.count_nonzero(waveforms.artm_demap(symbols)[inner] != bits[inner]))
            fixed_errors += int(np.count_nonzero(hard[inner] != bits[inner]))
            done += counted
    return float_errors, fixed_errors, done


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.fixed_artm",
                                     description="BER of the fixed-point ARTM CPM detector against the floating-point one")
    parser.add_argument("--bits", type=float, default=1e6)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[9.0, 9.5, 10.0, 10.5])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--traceback-depth", type=int, default=48)
    parser.add_argument("--target", type=float, default=1e-4)
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    print(f"ARTM CPM, {int(args.bits)} bits per point, D = {args.traceback_depth}")
    print(f"{'Eb/N0 dB':>9} {'bits':>9} {'float err':>9} {'float BER':>10} {'fixed err':>9} {'fixed BER':>10} "
          f"{'seconds':>8}")
    float_rates, fixed_rates = [], []
    for ebn0 in args.ebn0:
        start = time.time()
        float_errors, fixed_errors, count = compare(ebn0, int(args.bits), rng, args.traceback_depth)
        float_rates.append(float_errors / count)
        fixed_rates.append(fixed_errors / count)
        print(f"{ebn0:9.2f} {count:9d} {float_errors:9d} {float_errors / count:10.3e} {fixed_errors:9d} "
              f"{fixed_errors / count:10.3e} {time.time() - start:8.1f}", flush=True)
    report_crossings(args.ebn0, float_rates, fixed_rates, args.target)
    return 0


if __name__ == "__main__":
    sys.exit(main())
