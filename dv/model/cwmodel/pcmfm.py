"""PCM/FM: SRC receive filter, feed-forward filter and the 4-state decision-feedback detector."""

import argparse
import itertools
import sys
import time
from dataclasses import dataclass

import numpy as np

from . import ber, channel, pulses as pam, waveforms

INTERPOLANTS_PER_SYMBOL = 4

SRC_ROLLOFF = 0.2
SRC_TAPS = 32
# Record m is centred on t = m + 4.5, where the main PAM pulse of b[m + 3] peaks.
# An even start would sample every pulse half a symbol away from its peak.
SRC_START = 2

FEED_FORWARD_TAPS = 7
RESPONSE_TAPS = 4
NUM_STATES = 4
DESIGN_EBN0_DB = 9.0
# The design error is flat for delays 1 and 2 at every index we tried (0.6 to
# 0.8), so the delay is a constant rather than part of the tables.
FEED_FORWARD_DELAY = 2

_GAUSS_NODES, _GAUSS_WEIGHTS = np.polynomial.legendre.leggauss(64)


# SRC receive filter


def _src_integral(t, rolloff, weight):
    """2 int_0^(1+r)/2 H(f) weight(f, t) df for the square-root raised-cosine spectrum H."""
    t = np.asarray(t, dtype=float)
    flat = (1.0 - rolloff) / 2.0
    total = np.zeros_like(t)
    for low, high in ((0.0, flat), (flat, (1.0 + rolloff) / 2.0)):
        half = (high - low) / 2.0
        f = low + half * (_GAUSS_NODES + 1.0)
        spectrum = np.where(f <= flat, 1.0, np.cos(np.pi / (2.0 * rolloff) * (f - flat)))
        values = spectrum[None, :] * weight(f[None, :], t.reshape(-1, 1))
        total += 2.0 * half * (values @ _GAUSS_WEIGHTS).reshape(t.shape)
    return total


def src_impulse(t, rolloff=SRC_ROLLOFF):
    """Square-root raised-cosine impulse response, scaled to 1 at t = 0, t in symbols."""
    peak = _src_integral(np.zeros(1), rolloff, lambda f, t: np.cos(2 * np.pi * f * t))[0]
    return _src_integral(t, rolloff, lambda f, t: np.cos(2 * np.pi * f * t)) / peak


def src_derivative(t, rolloff=SRC_ROLLOFF):
    peak = _src_integral(np.zeros(1), rolloff, lambda f, t: np.cos(2 * np.pi * f * t))[0]
    return _src_integral(t, rolloff, lambda f, t: -2 * np.pi * f * np.sin(2 * np.pi * f * t)) / peak


@dataclass
class SrcFilter:
    """Receive filter and its early-minus-late pulse (T/2) dh/dt, tap i at t = (i - taps/2) / sps.

    Record m is y(m) = sum_i x[sps m + start + i] taps[i].
    """

    samples_per_symbol: int
    rolloff: float
    taps: np.ndarray
    early_late: np.ndarray
    start: int

    @property
    def centre(self):
        return (self.start + self.taps.size // 2) / self.samples_per_symbol


def src_filter(samples_per_symbol=INTERPOLANTS_PER_SYMBOL, rolloff=SRC_ROLLOFF, taps=SRC_TAPS, start=SRC_START):
    sps = int(samples_per_symbol)
    t = (np.arange(taps) - taps // 2) / sps
    return SrcFilter(sps, rolloff, src_impulse(t, rolloff), 0.5 * src_derivative(t, rolloff), start)


def coefficient_images(src, peak=pam.TAP_PEAK):
    """Slots 6 (SRC) and 7 (early-late), one scale mapping max |SRC| to peak."""
    scale = peak / np.max(np.abs(src.taps))
    images = {}
    for slot, taps in ((6, src.taps), (7, src.early_late)):
        image = pam.round_half_away(scale * taps)
        if np.max(np.abs(image)) > pam.TAP_LIMIT:
            raise ValueError("tap overflows 16 bits")
        images[slot] = image.astype(np.int16)
    return images, scale


# Exact second-order statistics of binary CPM
#
# With equiprobable alpha = +-1 and b[m] = exp(j pi h sum_(i <= m) alpha_i), every
# moment below is a product over symbols of cos(pi h (difference of the phase
# weights)), so the receiver tables follow from h alone, with no simulation.


def _phase_weight(t):
    return 2.0 * waveforms.RaisedCosinePulse(2).phase(t)


def _moment(index, first_times, second_times=None, reference=None):
    """E[s(t1) s*(t2)] (reference None) or E[s(t1) b*[reference]], broadcasting the times."""
    first_times = np.asarray(first_times, dtype=float)
    other = first_times if second_times is None else np.asarray(second_times, dtype=float)
    low = int(np.floor(min(first_times.min(), other.min()))) - 3
    high = int(np.ceil(max(first_times.max(), other.max()))) + 1
    if reference is not None:
        low = min(low, reference - 1)
        high = max(high, reference + 1)
    product = np.ones(np.broadcast(first_times, other).shape)
    for symbol in range(low, high + 1):
        weight = _phase_weight(first_times - symbol)
        if reference is None:
            weight = weight - _phase_weight(other - symbol)
        else:
            weight = weight - float(symbol <= reference)
        product = product * np.cos(np.pi * index * weight)
    return product


def record_statistics(index, src, noise_variance, lags):
    """E[y(0) y*(-k)] for k in lags and a function d -> E[y(0) b*[-d]]."""
    sps = src.samples_per_symbol
    times = (src.start + np.arange(src.taps.size)) / sps
    taps = src.taps
    autocorrelation = {}
    for k in lags:
        moments = _moment(index, times[:, None], times[None, :] - k)
        value = taps @ moments @ taps
        shift = sps * abs(k)
        if shift < taps.size:
            value += noise_variance * np.dot(taps[: taps.size - shift], taps[shift:])
        autocorrelation[k] = value

    def cross(d):
        return taps @ _moment(index, times, reference=-d)

    return autocorrelation, cross


@dataclass
class PcmfmTables:
    """Everything the detector needs for one index h.

    The feed-forward output v(m) = sum_k feed_forward[k] y(m - k) drives the
    trellis step of data symbol n = m - delay. Its expected value given the data
    is b[n-3] expected[e] with e = 4 bit(a[n]) + 2 bit(a[n-1]) + bit(a[n-2]).
    """

    index: float
    delay: int
    feed_forward: np.ndarray
    response: np.ndarray
    expected: np.ndarray
    energy: np.ndarray
    phase_step: float
    error_variance: float


def design_tables(index=waveforms.PCM_FM_NOMINAL_INDEX, src=None, design_ebn0_db=DESIGN_EBN0_DB):
    """MMSE decision-feedback design with a 7-tap feed-forward filter and a 4-tap response."""
    src = src_filter() if src is None else src
    noise = channel.noise_variance(src.samples_per_symbol, design_ebn0_db, 1)
    lags = range(-FEED_FORWARD_TAPS + 1, FEED_FORWARD_TAPS)
    autocorrelation, cross = record_statistics(index, src, noise, lags)
    rho = np.cos(np.pi * index)
    taps = FEED_FORWARD_TAPS
    feedback = RESPONSE_TAPS - 1

    # unknowns: feed-forward taps, then the feedback taps on b[n-1] .. b[n-3]
    delay = FEED_FORWARD_DELAY
    size = taps + feedback
    matrix = np.zeros((size, size))
    target = np.zeros(size)
    for i in range(taps):
        for j in range(taps):
            matrix[i, j] = autocorrelation[j - i]
        for l in range(1, feedback + 1):
            matrix[i, taps + l - 1] = matrix[taps + l - 1, i] = -cross(delay + l - i)
        target[i] = cross(delay - i)
    for l in range(1, feedback + 1):
        for k in range(1, feedback + 1):
            matrix[taps + l - 1, taps + k - 1] = rho ** abs(l - k)
        target[taps + l - 1] = -(rho**l)
    feed_forward = np.linalg.solve(matrix, target)[:taps]

    # refit the response to the chosen filter, so the expected values are unbiased
    correlation = np.array([[rho ** abs(l - k) for k in range(RESPONSE_TAPS)] for l in range(RESPONSE_TAPS)])
    projection = np.array([sum(feed_forward[i] * cross(delay + l - i) for i in range(taps))
                           for l in range(RESPONSE_TAPS)])
    response = np.linalg.solve(correlation, projection)
    power = feed_forward @ np.array([[autocorrelation[j - i] for j in range(taps)] for i in range(taps)]) @ feed_forward
    error_variance = power - projection @ response

    expected = expected_table(index, response)
    return PcmfmTables(index, delay, feed_forward, response, expected, np.abs(expected) ** 2,
                       np.pi * index, error_variance)


def expected_table(index, response):
    """expected[e] = sum_l response[l] b[n-l] / b[n-3], e = 4 bit(a[n]) + 2 bit(a[n-1]) + bit(a[n-2])."""
    table = np.zeros(8, dtype=complex)
    for entry in range(8):
        oldest, previous, current = (2 * ((entry >> shift) & 1) - 1 for shift in (0, 1, 2))
        sums = (oldest + previous + current, oldest + previous, oldest, 0)
        table[entry] = sum(r * np.exp(1j * np.pi * index * s) for r, s in zip(response, sums))
    return table


# Detector
#
# State E = 2 bit(a[n]) + bit(a[n-1]) after symbol n. Ending state E has the
# candidates c = bit(a[n-2]) = 0, 1 from state 2 (E mod 2) + c, on the branch
# with expected entry 2 E + c. Every survivor keeps the continuous phase of its
# reference phasor b[n-3] and steps it by pi h a[n-2] when it wins.

PREDECESSOR = np.array([[2 * (ending & 1) + c for c in (0, 1)] for ending in range(NUM_STATES)])
ENTRY = np.array([[2 * ending + c for c in (0, 1)] for ending in range(NUM_STATES)])


def hold_edges(samples, before, length):
    """samples[k - before] for k = 0 .. before + length - 1, holding the first and last sample outside."""
    samples = np.asarray(samples, dtype=complex)
    position = np.clip(np.arange(before + length) - before, 0, samples.size - 1)
    return samples[position]


def src_records(interpolants, src, first, count):
    sps = src.samples_per_symbol
    before = max(0, -(sps * first + src.start))
    x = hold_edges(interpolants, before, sps * (first + count) + src.start + src.taps.size)
    offsets = before + sps * np.arange(first, first + count) + src.start
    frames = x[offsets[:, None] + np.arange(src.taps.size)[None, :]]
    return frames @ src.taps, frames @ src.early_late


def feed_forward_outputs(interpolants, src, tables, num_symbols):
    """v(n + delay) for data symbols n = 0 .. num_symbols - 1."""
    taps = tables.feed_forward.size
    first = tables.delay - (taps - 1)
    records, _ = src_records(interpolants, src, first, num_symbols + taps - 1)
    return np.convolve(records, tables.feed_forward, mode="valid")


class BlockTraceback:
    """Block traceback over a batch of trellises, as the survivor memory does it.

    history[b, n, E] is the starting state of the survivor that ends in E after
    symbol n. Every block symbols the survivor of the best state is traced and
    the symbols at least depth old are written to output.
    """

    def __init__(self, history, output, depth, block, symbol_of_state):
        self.history = history
        self.output = output
        self.depth = depth
        self.block = block
        self.symbol_of_state = symbol_of_state
        self.released = 0

    def step(self, n, metric):
        if (n + 1) % self.block == 0 and n + 1 - self.depth > self.released:
            self._trace(n, metric, n + 1 - self.depth)

    def finish(self, metric):
        self._trace(self.history.shape[1] - 1, metric, self.history.shape[1])

    def _trace(self, last, metric, stop):
        frames = np.arange(self.history.shape[0])
        state = np.argmax(metric, axis=1)
        for n in range(last, self.released - 1, -1):
            if n < stop:
                self.output[:, n] = self.symbol_of_state(state)
            state = self.history[frames, n, state].astype(np.int64)
        self.released = stop


@dataclass
class PcmfmDecisions:
    symbols: np.ndarray
    bits: np.ndarray


class PcmfmDetector:
    """4-state reduced-state detector with per-survivor decision feedback (thesis, section 5.2)."""

    def __init__(self, tables=None, src=None, traceback_depth=32, traceback_block=8):
        self.src = src_filter() if src is None else src
        self.tables = design_tables(src=self.src) if tables is None else tables
        self.traceback_depth = traceback_depth
        self.traceback_block = traceback_block

    def detect(self, interpolants, num_symbols):
        outputs = feed_forward_outputs(interpolants, self.src, self.tables, num_symbols)
        symbols = self.detect_batch(outputs[None])[0]
        return PcmfmDecisions(symbols, waveforms.pcmfm_demap(symbols))

    def detect_batch(self, outputs):
        batch, num_symbols = outputs.shape
        expected = np.conj(self.tables.expected[ENTRY])
        energy = 0.5 * self.tables.energy[ENTRY]
        step = self.tables.phase_step * (2 * np.arange(2) - 1)

        metric = np.zeros((batch, NUM_STATES))
        phase = np.zeros((batch, NUM_STATES))
        history = np.zeros((batch, num_symbols, NUM_STATES), dtype=np.uint8)
        symbols = np.zeros((batch, num_symbols), dtype=np.int64)
        traceback = BlockTraceback(history, symbols, self.traceback_depth, self.traceback_block,
                                   lambda states: 2 * (states >> 1) - 1)

        for n in range(num_symbols):
            start = phase[:, PREDECESSOR]
            rotated = outputs[:, n, None, None] * np.exp(-1j * start)
            candidates = metric[:, PREDECESSOR] + np.real(rotated * expected) - energy
            best = np.argmax(candidates, axis=2)
            chosen = np.take_along_axis(candidates, best[..., None], axis=2)[..., 0]
            metric = chosen - np.max(chosen, axis=1, keepdims=True)
            phase = np.mod(np.take_along_axis(start, best[..., None], axis=2)[..., 0] + step[best], 2 * np.pi)
            history[:, n] = PREDECESSOR[np.arange(NUM_STATES)[None, :], best]
            traceback.step(n, metric)
        traceback.finish(metric)
        return symbols


# Reference and bit error rate


def distance(index, difference):
    """Normalised squared distance (thesis, equation 6.1) of a merging symbol difference sequence."""
    pulse = waveforms.RaisedCosinePulse(2)
    difference = np.asarray(difference, dtype=float)
    span = difference.size + pulse.length
    t = (np.arange(span * 256) + 0.5) / 256
    phase = np.zeros_like(t)
    for i, gamma in enumerate(difference):
        phase += 2 * np.pi * index * gamma * pulse.phase(t - i)
    return float(np.mean(1.0 - np.cos(phase)) * span)


def minimum_distance(index, longest=6):
    """Smallest squared distance over merging difference sequences of up to longest symbols."""
    best = np.inf
    for length in range(2, longest + 1):
        for middle in itertools.product((-2, 0, 2), repeat=length - 2):
            for last in (-2, 2):
                difference = (2,) + middle + (last,)
                if abs(np.sin(np.pi * index * sum(difference) / 2)) > 1e-9:
                    continue
                best = min(best, distance(index, difference))
    return best


def measure(ebn0_db, num_bits, rng, index=waveforms.PCM_FM_NOMINAL_INDEX, detector=None,
            frame_symbols=8192, batch=16, guard_symbols=16):
    """(errors, counted bits). Each frame carries guard symbols at both ends that are not counted."""
    detector = PcmfmDetector(design_tables(index)) if detector is None else detector
    num_bits = int(num_bits)
    sps = detector.src.samples_per_symbol
    counted = frame_symbols - 2 * guard_symbols
    inner = slice(guard_symbols, frame_symbols - guard_symbols)
    errors = 0
    done = 0
    while done < num_bits:
        frames = max(1, min(batch, -(-(num_bits - done) // counted)))
        outputs = []
        sent = []
        for _ in range(frames):
            bits = rng.integers(0, 2, frame_symbols).astype(np.int8)
            wave = waveforms.transmit(waveforms.PCM_FM, bits, sps, index=index)
            received = channel.add_noise(wave.samples, sps, ebn0_db, 1, rng)
            outputs.append(feed_forward_outputs(received, detector.src, detector.tables, frame_symbols))
            sent.append(bits)
        decided = detector.detect_batch(np.stack(outputs))
        for symbols, bits in zip(decided, sent):
            errors += int(np.count_nonzero(waveforms.pcmfm_demap(symbols[inner]) != bits[inner]))
            done += counted
    return errors, done


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.pcmfm", description="BER of the PCM/FM detector")
    parser.add_argument("--index", type=float, default=waveforms.PCM_FM_NOMINAL_INDEX)
    parser.add_argument("--table-index", type=float, help="index the tables are computed for (default --index)")
    parser.add_argument("--bits", type=float, default=1e6)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[6.0, 7.0, 8.0, 9.0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--target", type=float, default=1e-4)
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    table_index = args.index if args.table_index is None else args.table_index
    tables = design_tables(table_index)
    detector = PcmfmDetector(tables)
    d2 = minimum_distance(args.index)
    print(f"PCM/FM h = {args.index}, tables for h = {table_index}, {int(args.bits)} bits per point")
    print(f"delay {tables.delay}, feed-forward {np.round(tables.feed_forward, 4)}, "
          f"response {np.round(tables.response, 4)}, d2min {d2:.3f}")
    print(f"{'Eb/N0 dB':>9} {'errors':>8} {'BER':>10} {'Q(d)':>10} {'seconds':>8}")
    rates = []
    for ebn0 in args.ebn0:
        start = time.time()
        errors, count = measure(ebn0, int(args.bits), rng, args.index, detector)
        rates.append(errors / count)
        reference = ber.q_function(np.sqrt(d2 * 10 ** (ebn0 / 10)))
        print(f"{ebn0:9.2f} {errors:8d} {errors / count:10.3e} {reference:10.3e} {time.time() - start:8.1f}")
    crossing = ber.ebn0_at(args.ebn0, rates, args.target)
    if crossing is None:
        print(f"BER {args.target:g} is not bracketed by the measured points")
    else:
        print(f"Eb/N0 at BER {args.target:g}: {crossing:.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
