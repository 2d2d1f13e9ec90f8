"""Bit-exact PCM/FM detector: feed-forward filter, hypothesis table and 4-state trellis."""

import argparse
import math
import sys
import time
from dataclasses import dataclass

import numpy as np

from . import ber, channel, pcmfm, pulses, waveforms
from .fixed_common import BLOCK_LENGTH, MARGIN_MAX, PHASE_WIDTH, PM_WIDTH, SINE_TABLE

NUM_STATES = 4
FEED_FORWARD_TAPS = 7
FEED_FORWARD_SHIFT = 13
EXPECTED_SHIFT = 13
ROTATION_SHIFT = 14
ENERGY_SHIFT = 14
HYPOTHESIS_WIDTH = 18
RECORD_WIDTH = 16
EARLY_LATE_DELAY = 5
RECORD_DELAY = 2
LEAD_RECORDS = FEED_FORWARD_TAPS - 1 - RECORD_DELAY

# Software scales the expected table so that its largest entry has this magnitude
EXPECTED_PEAK = 1 << 13
FEED_FORWARD_LIMIT = 32767

AGC_AMPLITUDE = math.sqrt(1 << 19)
TAP_START = 2

SINE = np.array(SINE_TABLE, dtype=np.int64)


# Integer helpers on arrays


def rsh(x, shift):
    return (x + (1 << (shift - 1))) >> shift if shift > 0 else x


def sat(x, width):
    top = 1 << (width - 1)
    return np.clip(x, -top, top - 1)


def wrap(x, width):
    return x & ((1 << width) - 1)


def wrap_signed(x, width):
    x = wrap(x, width)
    return x - ((x >> (width - 1)) << width)


def beats(a, b):
    return wrap_signed(a - b, PM_WIDTH) > 0


def cos_sin(phase):
    """cos and sin of a 16-bit phase from the NCO quarter-wave table, indexed by phase[15:6]."""
    p = (np.asarray(phase, dtype=np.int64) >> 6) & 0x3FF
    quadrant = p >> 8
    low = SINE[p & 0xFF]
    high = SINE[255 - (p & 0xFF)]
    cos = np.choose(quadrant, (high, -low, -high, low))
    sin = np.choose(quadrant, (low, high, -low, -high))
    return cos, sin


def best_state(metric):
    """Scan from state 0 and take a later state only when it beats the best so far."""
    best = np.zeros(metric.shape[0], dtype=np.int64)
    value = metric[:, 0].copy()
    for state in range(1, metric.shape[1]):
        better = beats(metric[:, state], value)
        best = np.where(better, state, best)
        value = np.where(better, metric[:, state], value)
    return best


def select(candidates):
    """Radix-2 or radix-4 select on the last axis: winner index, its metric and the margin distance."""
    winner = np.zeros(candidates.shape[:-1], dtype=np.int64)
    value = candidates[..., 0]
    for c in range(1, candidates.shape[-1]):
        better = beats(candidates[..., c], value)
        winner = np.where(better, c, winner)
        value = np.where(better, candidates[..., c], value)
    distance = wrap(value[..., None] - candidates, PM_WIDTH)
    lanes = np.arange(candidates.shape[-1])
    distance = np.where(lanes == winner[..., None], 1 << PM_WIDTH, distance)
    return winner, value, np.min(distance, axis=-1)


def margin_code(distance, margin_shift):
    return np.minimum(MARGIN_MAX, distance >> margin_shift)


# Matched filters as the MF bank computes them


def matched_filter(x, taps, start, shift, count):
    """y(m) = sat_16(rsh(sum_i x(4m + start + i) c[i], shift)) for m = 0 .. count - 1, x of shape (batch, length, 2).

    Interpolants past the end of x count as zero."""
    taps = np.asarray(taps, dtype=np.int64)
    needed = 4 * (count - 1) + start + taps.size
    if x.shape[1] < needed:
        x = np.concatenate([x, np.zeros((x.shape[0], needed - x.shape[1], 2), dtype=np.int64)], axis=1)
    positions = 4 * np.arange(count)[:, None] + start + np.arange(taps.size)[None, :]
    return sat(rsh(np.einsum("bmtc,t->bmc", x[:, positions], taps), shift), RECORD_WIDTH)


def quantize(samples, amplitude):
    """12-bit interpolants (batch, length, 2) from unit-amplitude complex samples."""
    scaled = amplitude * np.asarray(samples)
    pairs = np.stack([np.rint(scaled.real), np.rint(scaled.imag)], axis=-1)
    return np.clip(pairs, -2048, 2047).astype(np.int64)


# Registers


@dataclass
class PcmfmRegisters:
    feed_forward: np.ndarray
    expected: np.ndarray
    energy: np.ndarray
    phase_step: int


@dataclass
class PcmfmSettings:
    """Coefficient slots, MF settings and detector registers for one index and signal amplitude."""

    slots: dict
    amplitude: float
    tap_scale: float
    mf_shift: int
    record_gain: float
    registers: PcmfmRegisters
    tables: object


def mf_shift_for(taps, amplitude=AGC_AMPLITUDE):
    """Smallest shift that keeps a record of a signal at twice the nominal amplitude inside 16 bits."""
    worst = 2.0 * amplitude * np.sum(np.abs(taps))
    return max(0, int(math.ceil(math.log2(worst / 32767.0))))


def pcmfm_registers(tables, record_gain):
    """Register values from the floating-point design, with the record gain folded into f."""
    expected = tables.expected
    unit = EXPECTED_PEAK / np.max(np.abs(expected))
    largest_tap = np.max(np.abs(tables.feed_forward)) * unit / record_gain * 2**FEED_FORWARD_SHIFT
    if largest_tap > FEED_FORWARD_LIMIT:
        unit *= FEED_FORWARD_LIMIT / largest_tap
    feed_forward = pulses.round_half_away(tables.feed_forward * unit / record_gain * 2**FEED_FORWARD_SHIFT)
    table = np.stack([pulses.round_half_away(unit * expected.real), pulses.round_half_away(unit * expected.imag)],
                     axis=-1)
    energy = rsh(table[:, 0] ** 2 + table[:, 1] ** 2, ENERGY_SHIFT)
    phase_step = int(round(tables.index * 2**15)) & 0xFFFF
    return PcmfmRegisters(feed_forward, table, np.minimum(energy, 0xFFFF), phase_step)


def pcmfm_settings(index=waveforms.PCM_FM_NOMINAL_INDEX, amplitude=AGC_AMPLITUDE, tables=None):
    src = pcmfm.src_filter()
    images, tap_scale = pcmfm.coefficient_images(src)
    mf_shift = mf_shift_for(images[6])
    record_gain = amplitude * tap_scale / 2**mf_shift
    tables = pcmfm.design_tables(index, src) if tables is None else tables
    return PcmfmSettings(images, amplitude, tap_scale, mf_shift, record_gain, pcmfm_registers(tables, record_gain), tables)


def records_from_interpolants(x, settings, count):
    y = matched_filter(x, settings.slots[6], TAP_START, settings.mf_shift, count)
    early_late = matched_filter(x, settings.slots[7], TAP_START, settings.mf_shift, count)
    return y, early_late


# Trellis
#
# State E = 2 a[n] + a[n-1] after data symbol n = m - 2. Candidate c = a[n-2] comes from state
# 2 (E mod 2) + c on table entry 2E + c, whose low two bits are that predecessor.

ENDING = np.arange(NUM_STATES)[:, None]
CANDIDATE = np.arange(2)[None, :]
PREDECESSOR = 2 * (ENDING & 1) + CANDIDATE
ENTRY = 2 * ENDING + CANDIDATE
ONES = np.array([bin(e).count("1") for e in range(8)])


@dataclass
class PcmfmStep:
    decisions: np.ndarray
    margins: np.ndarray
    best_state: np.ndarray
    decision: np.ndarray
    correlation: np.ndarray
    timing_error: np.ndarray
    feed_forward: np.ndarray
    hypotheses: np.ndarray
    branch: np.ndarray


class PcmfmTrellis:
    """One record per step for a batch of independent channels with the same registers."""

    def __init__(self, registers, batch=1):
        self.registers = registers
        self.batch = batch
        self.records = np.zeros((batch, FEED_FORWARD_TAPS - 1, 2), dtype=np.int64)
        self.early_late = np.zeros((batch, EARLY_LATE_DELAY, 2), dtype=np.int64)
        self.flush()

    def flush(self):
        """Fresh trellis. The delay lines keep their records, because a flush does not change the stream."""
        self.metric = np.zeros((self.batch, NUM_STATES), dtype=np.int64)
        self.phase = np.zeros((self.batch, NUM_STATES), dtype=np.int64)

    def step(self, y, y_el, margin_shift=0, turn=0):
        """turn is r = R(m)[31:16] per channel of the batch. It adds to the state phases in the metrics, C and
        e_t, and never enters the survivor phases."""
        regs = self.registers
        turn = np.asarray(turn, dtype=np.int64).reshape(-1)[:, None] * np.ones((self.batch, 1), dtype=np.int64)

        # feed-forward filter
        history = np.concatenate([y[:, None, :], self.records], axis=1)
        accumulator = np.einsum("bkc,k->bc", history, np.asarray(regs.feed_forward, dtype=np.int64))
        v = sat(rsh(accumulator, FEED_FORWARD_SHIFT), RECORD_WIDTH)

        # hypothesis table w[e] = v conj(Z[e])
        zi = regs.expected[:, 0][None, :]
        zq = regs.expected[:, 1][None, :]
        vi = v[:, 0:1]
        vq = v[:, 1:2]
        wi = sat(rsh(vi * zi + vq * zq, EXPECTED_SHIFT), HYPOTHESIS_WIDTH)
        wq = sat(rsh(vq * zi - vi * zq, EXPECTED_SHIFT), HYPOTHESIS_WIDTH)

        # per-state rotation and branch metrics
        cos, sin = cos_sin(wrap(self.phase + turn, PHASE_WIDTH))
        start_cos = cos[:, PREDECESSOR]
        start_sin = sin[:, PREDECESSOR]
        real = rsh(wi[:, ENTRY] * start_cos + wq[:, ENTRY] * start_sin, ROTATION_SHIFT)
        branch = real - np.asarray(regs.energy, dtype=np.int64)[ENTRY][None]

        # add, compare, select
        candidates = wrap(self.metric[:, PREDECESSOR] + branch, PM_WIDTH)
        winner, metric, distance = select(candidates)
        start = PREDECESSOR[np.arange(NUM_STATES)[None, :], winner]
        step = (2 * winner - 1) * regs.phase_step
        phase = wrap(np.take_along_axis(self.phase, start, axis=1) + step, PHASE_WIDTH)
        margins = margin_code(distance, margin_shift)

        # zero-delay decision
        best = best_state(metric)
        index = np.arange(self.batch)
        decision = winner[index, best]
        source = PREDECESSOR[best, decision]
        entry = ENTRY[best, decision]
        c, s = cos[index, source], sin[index, source]
        w_i, w_q = wi[index, entry], wq[index, entry]
        correlation = np.stack([rsh(w_i * c + w_q * s, ROTATION_SHIFT), rsh(w_q * c - w_i * s, ROTATION_SHIFT)],
                               axis=-1)
        timing_phase = wrap(self.phase[index, source] + (2 * ONES[entry] - 3) * regs.phase_step + turn[:, 0],
                            PHASE_WIDTH)
        c, s = cos_sin(timing_phase)
        old = self.early_late[:, EARLY_LATE_DELAY - 1]
        timing_error = rsh(old[:, 0] * c + old[:, 1] * s, ROTATION_SHIFT)

        # state and delay lines
        self.metric = metric
        self.phase = phase
        self.records = history[:, : FEED_FORWARD_TAPS - 1]
        self.early_late = np.concatenate([y_el[:, None, :], self.early_late[:, : EARLY_LATE_DELAY - 1]], axis=1)
        return PcmfmStep(winner, margins, best, decision, correlation, timing_error, v, np.stack([wi, wq], -1),
                         branch)


def pcmfm_predecessor(state, decision, symbol=None):
    return 2 * (state & 1) + decision


def pcmfm_bits(states):
    return (np.asarray(states) >> 1).astype(np.int8)


# Survivor traceback


@dataclass
class TracedSymbols:
    states: np.ndarray
    margins: np.ndarray


def traceback(decisions, margins, best, depth, predecessor, first=0, last=None):
    """Block tracebacks every 8 symbols and the final traceback at the last symbol, as the survivor memory does.

    decisions and margins are (batch, symbols, states), best is (batch, symbols). predecessor(state, decision,
    symbol) gives the state before. Returns the traced state and margin of every symbol from first on."""
    batch, count, _ = decisions.shape
    last = count - 1 if last is None else last
    states = np.zeros((batch, count), dtype=np.int64)
    traced_margins = np.zeros((batch, count), dtype=np.int64)
    rows = np.arange(batch)
    handed_out = first

    def trace(end, stop):
        state = best[:, end].astype(np.int64)
        for symbol in range(end, handed_out - 1, -1):
            decision = decisions[rows, symbol, state]
            if symbol <= stop:
                states[:, symbol] = state
                traced_margins[:, symbol] = margins[rows, symbol, state]
            state = predecessor(state, decision, symbol)

    for end in range(first, last + 1):
        r = end - first
        if r % BLOCK_LENGTH == BLOCK_LENGTH - 1 and r >= depth + BLOCK_LENGTH - 1:
            trace(end, end - depth)
            handed_out = end - depth + 1
    trace(last, last)
    return TracedSymbols(states, traced_margins)


@dataclass
class PcmfmRun:
    steps: list
    decisions: np.ndarray
    margins: np.ndarray
    best: np.ndarray
    traced: TracedSymbols
    bits: np.ndarray


def run_pcmfm(y, y_el, registers, depth=32, margin_shift=0, flush_at=0, turns=None):
    """Run records (batch, count, 2) through the trellis, flushed at record flush_at, and trace it from there.
    turns (batch, count) are the carrier turns r in 2^-16 turn, 0 when not given. bits[:, m] is the bit of data
    symbol m - 2."""
    batch, count, _ = y.shape
    trellis = PcmfmTrellis(registers, batch)
    steps = []
    decisions = np.zeros((batch, count, NUM_STATES), dtype=np.int64)
    margins = np.zeros_like(decisions)
    best = np.zeros((batch, count), dtype=np.int64)
    for m in range(count):
        if m == flush_at:
            trellis.flush()
        turn = 0 if turns is None else turns[:, m]
        result = trellis.step(y[:, m], y_el[:, m], margin_shift, turn)
        decisions[:, m] = result.decisions
        margins[:, m] = result.margins
        best[:, m] = result.best_state
        steps.append(result)
    traced = traceback(decisions, margins, best, depth, pcmfm_predecessor, first=flush_at)
    return PcmfmRun(steps, decisions, margins, best, traced, pcmfm_bits(traced.states))


# Fixed point against floating point


def signal_amplitude(ebn0_db, bits_per_symbol, samples_per_symbol=4):
    """Signal amplitude in LSB once the AGC holds signal and white noise at the reference power."""
    noise = channel.noise_variance(samples_per_symbol, ebn0_db, bits_per_symbol)
    return AGC_AMPLITUDE / math.sqrt(1.0 + noise)


def compare(ebn0_db, num_bits, rng, index=waveforms.PCM_FM_NOMINAL_INDEX, depth=32, frame_symbols=8192,
            batch=32, guard_symbols=16):
    """(floating-point errors, fixed-point errors, counted bits) on the same noisy frames."""
    sps = 4
    settings = pcmfm_settings(index, signal_amplitude(ebn0_db, 1, sps))
    detector = pcmfm.PcmfmDetector(settings.tables, traceback_depth=depth)
    counted = frame_symbols - 2 * guard_symbols
    inner = slice(guard_symbols, frame_symbols - guard_symbols)
    record_count = frame_symbols + RECORD_DELAY
    float_errors = fixed_errors = done = 0
    while done < num_bits:
        frames = max(1, min(batch, -(-(num_bits - done) // counted)))
        outputs, received, sent = [], [], []
        for _ in range(frames):
            bits = rng.integers(0, 2, frame_symbols).astype(np.int8)
            wave = waveforms.transmit(waveforms.PCM_FM, bits, sps, index=index)
            noisy = channel.add_noise(wave.samples, sps, ebn0_db, 1, rng)
            outputs.append(pcmfm.feed_forward_outputs(noisy, detector.src, detector.tables, frame_symbols))
            received.append(noisy)
            sent.append(bits)
        decided = detector.detect_batch(np.stack(outputs))

        # The floating-point detector holds the first sample before the burst and starts its trellis at data
        # symbol 0, so the fixed-point records start with the same held carrier and the trellis is flushed there.
        length = max(r.size for r in received)
        held = np.stack([np.concatenate([np.full(4 * LEAD_RECORDS, r[0]), r, np.zeros(length - r.size)])
                         for r in received])
        y, y_el = records_from_interpolants(quantize(held, settings.amplitude), settings, record_count + LEAD_RECORDS)
        first = LEAD_RECORDS + RECORD_DELAY
        fixed = run_pcmfm(y, y_el, settings.registers, depth, flush_at=first).bits[:, first:]

        for floating, hard, bits in zip(decided, fixed, sent):
            float_errors += int(np.count_nonzero(waveforms.pcmfm_demap(floating[inner]) != bits[inner]))
            fixed_errors += int(np.count_nonzero(hard[inner] != bits[inner]))
            done += counted
    return float_errors, fixed_errors, done


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.fixed_pcmfm",
                                     description="BER of the fixed-point PCM/FM detector against the floating-point one")
    parser.add_argument("--index", type=float, default=waveforms.PCM_FM_NOMINAL_INDEX)
    parser.add_argument("--bits", type=float, default=1e6)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[7.0, 7.5, 8.0, 8.5])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--target", type=float, default=1e-4)
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    print(f"PCM/FM h = {args.index}, {int(args.bits)} bits per point")
    print(f"{'Eb/N0 dB':>9} {'bits':>9} {'float err':>9} {'float BER':>10} {'fixed err':>9} {'fixed BER':>10} "
          f"{'seconds':>8}")
    float_rates, fixed_rates = [], []
    for ebn0 in args.ebn0:
        start = time.time()
        float_errors, fixed_errors, count = compare(ebn0, int(args.bits), rng, args.index)
        float_rates.append(float_errors / count)
        fixed_rates.append(fixed_errors / count)
        print(f"{ebn0:9.2f} {count:9d} {float_errors:9d} {float_errors / count:10.3e} {fixed_errors:9d} "
              f"{fixed_errors / count:10.3e} {time.time() - start:8.1f}", flush=True)
    report_crossings(args.ebn0, float_rates, fixed_rates, args.target)
    return 0


def report_crossings(points, float_rates, fixed_rates, target):
    floating = ber.ebn0_at(points, float_rates, target)
    fixed = ber.ebn0_at(points, fixed_rates, target)
    if floating is None or fixed is None:
        print(f"BER {target:g} is not bracketed by the measured points")
        return None
    print(f"Eb/N0 at BER {target:g}: floating point {floating:.3f} dB, fixed point {fixed:.3f} dB, "
          f"loss {fixed - floating:+.3f} dB")
    return fixed - floating


if __name__ == "__main__":
    sys.exit(main())
