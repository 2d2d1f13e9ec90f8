"""ARTM CPM: averaged PAM pulses, tilted-phase trellis and a floating-point 32-state detector."""

import argparse
import functools
import itertools
import sys
import time
from dataclasses import dataclass

import numpy as np

from . import ber, channel, pulses as pam, waveforms
from .pcmfm import INTERPOLANTS_PER_SYMBOL, BlockTraceback, hold_edges

# Index of an even symbol is 4/16 and of an odd one 5/16
INDEX_SIXTEENTHS = (4, 5)
MEMORY = 3
SYMBOL_VALUES = np.array([-3, -1, 1, 3])

# Tilted phase in units of pi/8, common tilt in units of pi/16
TILTED_PHASES = 16
PHASE_STATES = 8
NUM_STATES = PHASE_STATES * 4
TILT_MODULUS = 32
TILT_STEP = (-12, -15)

AVERAGED_LENGTHS = (4, 3, 2)
GRAM_POINTS = 256


def symbol_index(symbol, parity=0):
    """Modulation index of symbol n (counted from a symbol of the given parity)."""
    return (INDEX_SIXTEENTHS[0] + ((np.asarray(symbol) + parity) & 1)) / 16.0


def binary_components(alpha):
    """alpha = gamma0 + 2 gamma1 with gamma0, gamma1 in {-1, +1}."""
    alpha = np.asarray(alpha, dtype=np.int64)
    high = np.where(alpha > 0, 1, -1)
    return alpha - 2 * high, high


# Exact PAM decomposition
#
# The quaternary signal is the product of two binary CPM signals with indexes h
# and 2h. In interval n each binary factor expands over the symbols n-2 .. n
# into terms A (symbol not yet applied) and B (symbol applied) with
#   exp(j gamma x) = A + B exp(j pi h gamma),
#   A = sin(pi h - x) / sin(pi h),  B = sin(x) / sin(pi h),  x = 2 pi h q(t - iT).
# A pulse is the run of intervals over which one set of applied symbols stays
# the same in both factors. A set is written (last, holes): every symbol up to
# last, less the holes, which can only be last-1 and last-2.


@dataclass(frozen=True)
class PamLabel:
    sets: tuple
    length: int


def _set_span(last, holes):
    end = last + MEMORY
    if holes:
        end = min(end, min(holes) + MEMORY - 1)
    return last, end


def pam_labels():
    """The 48 pulses starting at symbol 0, longest first."""
    choices = []
    for last in range(-MEMORY, MEMORY + 1):
        for holes in ((), (last - 1,), (last - 2,), (last - 1, last - 2)):
            choices.append((last, holes))
    labels = []
    for first, second in itertools.product(choices, choices):
        start = max(_set_span(*first)[0], _set_span(*second)[0])
        end = min(_set_span(*first)[1], _set_span(*second)[1])
        if start == 0 and end >= 0:
            labels.append(PamLabel((first, second), end + 1))
    labels.sort(key=lambda label: -label.length)
    return labels


def _applied(symbol, last, holes):
    return (symbol <= last) & ~np.isin(symbol, holes)


def pam_pulse(label, t, parity):
    """Pulse of a symbol of the given parity, t in symbols from the start of that symbol."""
    phase_pulse = waveforms.modulation(waveforms.ARTM_CPM).pulse
    t = np.asarray(t, dtype=float)
    interval = np.floor(t).astype(np.int64)
    value = np.where((t >= 0) & (t < label.length), 1.0, 0.0)
    for weight, (last, holes) in zip((1, 2), label.sets):
        for back in range(MEMORY):
            symbol = interval - back
            angle = np.pi * weight * symbol_index(symbol, parity)
            x = 2.0 * angle * phase_pulse.phase(t - symbol)
            term_a = np.sin(angle - x) / np.sin(angle)
            term_b = np.sin(x) / np.sin(angle)
            value = value * np.where(_applied(symbol, last, holes), term_b, term_a)
    return value


def pam_phase_offset(label, alpha_window, parity):
    """Pseudo-symbol phase over theta[n-3]; alpha_window rows are (alpha[n-2], alpha[n-1], alpha[n])."""
    alpha_window = np.asarray(alpha_window, dtype=np.int64)
    components = binary_components(alpha_window)
    offset = np.zeros(alpha_window.shape[:-1])
    for weight, (last, holes), gamma in zip((1, 2), label.sets, components):
        for position, symbol in enumerate(range(1 - MEMORY, 1)):
            if _applied(symbol, last, holes):
                offset = offset + np.pi * weight * symbol_index(symbol, parity) * gamma[..., position]
    return offset


def _burst_phase(alpha):
    """theta[n] = pi sum_(i <= n) h_i alpha_i, with theta[-1] = 0 at index 0."""
    alpha = np.asarray(alpha, dtype=float)
    return np.concatenate(([0.0], np.cumsum(np.pi * symbol_index(np.arange(alpha.size)) * alpha)))


def _windows(alpha, first):
    """Rows (alpha[n-2], alpha[n-1], alpha[n]) for n = first .. len - 1."""
    return np.stack([alpha[first - 2 + k : alpha.size - 2 + k] for k in range(MEMORY)], axis=1)


def pam_signal(alpha, samples_per_symbol, num_pulses=48):
    """Sum of the num_pulses longest PAM pulses (48 is exact).

    Symbols before 0 are absent (alpha = 0) in the transmitter and have no pair
    of binary components, so the sum leaves out the pulses of symbols 0 and 1
    and is exact from the start of symbol 5 on.
    """
    alpha = np.asarray(alpha, dtype=np.int64)
    sps = int(samples_per_symbol)
    theta = _burst_phase(alpha)
    first = 2
    symbols = np.arange(first, alpha.size)
    window = _windows(alpha, first)
    signal = np.zeros((alpha.size + MEMORY + 2) * sps, dtype=complex)
    for label in pam_labels()[:num_pulses]:
        for parity in (0, 1):
            chosen = symbols % 2 == parity
            pseudo = np.exp(1j * (theta[symbols[chosen] - 2] + pam_phase_offset(label, window[chosen], parity)))
            shape = pam_pulse(label, np.arange(label.length * sps) / sps, parity)
            train = np.zeros(signal.size, dtype=complex)
            train[symbols[chosen] * sps] = pseudo
            signal += np.convolve(train, shape)[: signal.size]
    return signal


# Averaged pulses
#
# The 4T pulse is kept, the two 3T pulses and the nine 2T pulses each become one
# pulse. Within a class the shape is the best rank-one fit to the pulses,
# g_j ~ w_j gbar, with the weights scaled to a mean of 1. The averaged
# pseudo-symbol is sum_j w_j b_j, which for pulses of 2T and longer depends only
# on theta[n-2], alpha[n-1] and alpha[n].


def _classes():
    labels = [label for label in pam_labels() if label.length >= 2]
    return [[label for label in labels if label.length == length] for length in AVERAGED_LENGTHS]


@functools.lru_cache(maxsize=None)
def averaged_weights(parity):
    """Weights w_j of every class, the principal eigenvector of the class Gram matrix."""
    grid = (np.arange(4 * GRAM_POINTS) + 0.5) / GRAM_POINTS
    weights = []
    for labels in _classes():
        shapes = np.array([pam_pulse(label, grid, parity) for label in labels])
        vector = np.linalg.eigh(shapes @ shapes.T)[1][:, -1]
        vector = vector / np.mean(vector)
        vector.setflags(write=False)
        weights.append(vector)
    return tuple(weights)


@dataclass
class AveragedPulses:
    """Averaged pulses of one parity, sampled at t = i / samples_per_symbol."""

    parity: int
    samples_per_symbol: int
    weights: tuple
    shapes: list
    early_late: np.ndarray

    @property
    def g0(self):
        return self.shapes[0]


def averaged_pulse(k, t, parity, weights=None):
    if weights is None:
        weights = averaged_weights(parity)
    labels = _classes()[k]
    total = sum(w * pam_pulse(label, t, parity) for w, label in zip(weights[k], labels))
    return total / np.sum(weights[k] ** 2)


def averaged_pulses(parity, samples_per_symbol=INTERPOLANTS_PER_SYMBOL):
    """g0 (4T), g1 (3T), g2 (2T) and the early-minus-late pulse (T/2) dg0/dt."""
    sps = int(samples_per_symbol)
    weights = averaged_weights(parity)
    shapes = [averaged_pulse(k, np.arange(length * sps) / sps, parity, weights)
              for k, length in enumerate(AVERAGED_LENGTHS)]
    t = np.arange(AVERAGED_LENGTHS[0] * sps) / sps
    step = 1e-6
    slope = (averaged_pulse(0, t + step, parity, weights) - averaged_pulse(0, t - step, parity, weights)) / (2 * step)
    return AveragedPulses(parity, sps, weights, shapes, 0.5 * slope)


@functools.lru_cache(maxsize=None)
def pseudo_symbol_weights(parity):
    """beta[k, u1, u0] = a_k[n] exp(-j theta[n-2]) for alpha[n-1] = 2 u1 - 3, alpha[n] = 2 u0 - 3.

    parity is that of symbol n. Row k = 0 is exp(j pi (h[n-1] alpha[n-1] + h[n] alpha[n])).
    """
    weights = averaged_weights(parity)
    previous, current = np.meshgrid(SYMBOL_VALUES, SYMBOL_VALUES, indexing="ij")
    oldest = np.full_like(previous, SYMBOL_VALUES[0])
    window = np.stack((oldest, previous, current), axis=-1)

    # every pulse of 2T or longer has applied alpha[n-2] in both components
    reference = np.pi * symbol_index(-2, parity) * SYMBOL_VALUES[0]
    beta = np.zeros((3, 4, 4), dtype=complex)
    for k, labels in enumerate(_classes()):
        for w, label in zip(weights[k], labels):
            beta[k] += w * np.exp(1j * (pam_phase_offset(label, window, parity) - reference))
    beta.setflags(write=False)
    return beta


def averaged_signal(alpha, pulse_sets, samples_per_symbol):
    """Three-pulse approximation with the pulses of symbol 2 on."""
    alpha = np.asarray(alpha, dtype=np.int64)
    sps = int(samples_per_symbol)
    theta = _burst_phase(alpha)
    first = 2
    symbols = np.arange(first, alpha.size)
    units = (alpha + 3) // 2
    signal = np.zeros((alpha.size + MEMORY + 2) * sps, dtype=complex)
    for parity in (0, 1):
        beta = pseudo_symbol_weights(parity)
        chosen = symbols[symbols % 2 == parity]
        for k in range(3):
            pseudo = np.exp(1j * theta[chosen - 1]) * beta[k, units[chosen - 1], units[chosen]]
            train = np.zeros(signal.size, dtype=complex)
            train[chosen * sps] = pseudo
            signal += np.convolve(train, pulse_sets[parity].shapes[k])[: signal.size]
    return signal


# Tilted phase and trellis
#
# With u = (alpha + 3) / 2 the tilted phase thetat[n] = 2 pi sum h_i u_i takes 16
# values (units of pi/8). The true phase is theta[n] = thetat[n] + pi tau[n] / 16,
# where the tilt tau steps by -48 h (-12 or -15) after every symbol.
# State (phi, u) at symbol n holds phi = thetat[n-2] mod 8 and u = u[n-1],
# numbered 4 phi + u. Every survivor also keeps its full thetat[n-2].


def phase_step(parity):
    """Tilted-phase step per unit of u for a symbol of the given parity, in pi/8."""
    return INDEX_SIXTEENTHS[parity & 1]


def tilt_sequence(num_symbols, parity_offset=0):
    """tau before each symbol (the value used to rotate that symbol's record), from 0 at the flush."""
    steps = np.array(TILT_STEP)[(np.arange(num_symbols) + parity_offset) & 1]
    return np.concatenate(([0], np.cumsum(steps)[:-1])) % TILT_MODULUS


def predecessors(parity):
    """pred[E, c]: starting state of candidate c of ending state E, for a symbol n of this parity.

    Candidate c is u[n-1] and the data symbol of the branch is u[n] = E mod 4.
    """
    step = phase_step(parity ^ 1)
    ending = np.arange(NUM_STATES)[:, None]
    candidate = np.arange(4)[None, :]
    phase = (ending // 4 - step * candidate) % PHASE_STATES
    return 4 * phase + candidate


def hypothesis_weights(parity):
    """Pseudo-symbol weights over thetat[n-2] and the tilt tau[n-1] that rotates the record.

    theta[n-2] = thetat[n-2] + pi tau[n-2] / 16 and tau[n-2] = tau[n-1] - step[n-1],
    so the weights of beta gain exp(-j pi step[n-1] / 16).
    """
    return pseudo_symbol_weights(parity) * np.exp(-1j * np.pi * TILT_STEP[parity ^ 1] / 16)


@dataclass
class ArtmPulseSet:
    """Even and odd averaged pulses, the layout of coefficient slots 8 to 15."""

    samples_per_symbol: int
    even: AveragedPulses
    odd: AveragedPulses

    def __getitem__(self, parity):
        return self.odd if parity & 1 else self.even


def artm_pulse_set(samples_per_symbol=INTERPOLANTS_PER_SYMBOL):
    return ArtmPulseSet(int(samples_per_symbol), averaged_pulses(0, samples_per_symbol),
                        averaged_pulses(1, samples_per_symbol))


ARTM_SLOTS = {0: (8, 9, 10, 11), 1: (12, 13, 14, 15)}


def coefficient_images(pulse_set, peak=pam.TAP_PEAK):
    """16-bit taps per coefficient slot and the common scale.

    One scale serves both parities, so that even and odd records carry the same
    gain into the path metrics. It maps the larger of the two max |g0| to peak.
    """
    scale = peak / max(np.max(np.abs(pulse_set[p].g0)) for p in (0, 1))
    images = {}
    for parity, slots in ARTM_SLOTS.items():
        pulses = pulse_set[parity]
        for slot, taps in zip(slots, list(pulses.shapes) + [pulses.early_late]):
            image = pam.round_half_away(scale * taps)
            if np.max(np.abs(image)) > pam.TAP_LIMIT:
                raise ValueError("tap overflows 16 bits")
            images[slot] = image.astype(np.int16)
    return images, scale


# Energy term
#
# The averaged pulses do not keep the envelope constant, so the energy of the
# approximate signal depends on the data and the metric needs -|s|^2 / 2. The
# energy added by symbol n (its own pulses, and their overlap with the pulses
# of symbols n-1 .. n-3) depends almost only on alpha[n-1] and alpha[n]. We
# average it over alpha[n-4] .. alpha[n-2], which leaves an rms error below 0.3%.


def _overlap(first, second, delay):
    """sum_i first[i] second[i + delay] for a pulse starting delay samples after the second one."""
    length = min(first.size, second.size - delay)
    return float(first[:length] @ second[delay : delay + length]) if length > 0 else 0.0


def energy_table(pulse_set):
    """energy[parity, u1, u0] in the sampled units of the matched filters."""
    sps = pulse_set.samples_per_symbol
    beta = [pseudo_symbol_weights(0), pseudo_symbol_weights(1)]
    table = np.zeros((2, 4, 4))
    for parity in (0, 1):
        gram = np.array([[[_overlap(a, b, sps * d) for b in pulse_set[parity ^ (d & 1)].shapes]
                          for a in pulse_set[parity].shapes] for d in range(MEMORY + 1)])
        for u1, u0 in itertools.product(range(4), repeat=2):
            current = beta[parity][:, u1, u0]
            for older in itertools.product(range(4), repeat=MEMORY):
                # history is u[n] .. u[n-4], earlier pseudo-symbols are taken over theta[n-2]
                history = (u0, u1) + older
                energy = np.real(np.conj(current) @ gram[0] @ current)
                angle = 0.0
                for d in range(1, MEMORY + 1):
                    angle -= np.pi * symbol_index(-d - 1, parity) * SYMBOL_VALUES[history[d + 1]]
                    previous = np.exp(1j * angle) * beta[parity ^ (d & 1)][:, history[d + 1], history[d]]
                    energy += 2 * np.real(np.conj(current) @ gram[d] @ previous)
                table[parity, u1, u0] += energy / 4**MEMORY
    return table


# Detector


def matched_filter(interpolants, pulse_set, num_symbols, parity_offset=0):
    """y[n, k] for k = 0, 1, 2 and the early-late record, each with the pulses of symbol n's parity."""
    sps = pulse_set.samples_per_symbol
    span = AVERAGED_LENGTHS[0] * sps
    x = hold_edges(interpolants, 0, sps * num_symbols + span)
    records = np.zeros((num_symbols, 4), dtype=complex)
    for parity in (0, 1):
        symbols = np.arange((parity + parity_offset) & 1, num_symbols, 2)
        taps = pulse_set[parity].shapes + [pulse_set[parity].early_late]
        for k, shape in enumerate(taps):
            frames = x[(sps * symbols)[:, None] + np.arange(shape.size)[None, :]]
            records[symbols, k] = frames @ shape
    return records


def hypothesis_tables(records, parity_offset=0):
    """H[n, c, u] = sum_k y_k[n] exp(-j pi tau / 16) conj(betat_k[c, u]), 16 per symbol."""
    num_symbols = records.shape[0]
    parity = (np.arange(num_symbols) + parity_offset) & 1
    rotation = np.exp(-1j * np.pi * tilt_sequence(num_symbols, parity_offset) / 16)
    weights = np.stack([hypothesis_weights(0), hypothesis_weights(1)])
    rotated = records[:, :3] * rotation[:, None]
    return np.einsum("nk,nkcu->ncu", rotated, np.conj(weights[parity]))


@dataclass
class ArtmDecisions:
    symbols: np.ndarray
    bits: np.ndarray


class ArtmDetector:
    """32-state detector on the tilted phase with per-survivor phase feedback (p' = 8).

    The branch metric of candidate c into ending state E = 4 phi + u is
    Re[exp(-j pi thetat / 8) H[n, c, u]] - energy[parity, c, u] / 2, with thetat the
    starting survivor's tilted phase. With known_start the trellis starts in state 0
    with thetat = 0, which matches our transmitter, and otherwise every state starts
    at 0 with thetat = phi.
    """

    def __init__(self, pulse_set=None, traceback_depth=48, traceback_block=8, known_start=True, parity_offset=0):
        self.pulse_set = artm_pulse_set() if pulse_set is None else pulse_set
        self.energy = energy_table(self.pulse_set)
        self.traceback_depth = traceback_depth
        self.traceback_block = traceback_block
        self.known_start = known_start
        self.parity_offset = parity_offset

    def tables(self, interpolants, num_symbols):
        records = matched_filter(interpolants, self.pulse_set, num_symbols, self.parity_offset)
        return hypothesis_tables(records, self.parity_offset)

    def detect(self, interpolants, num_symbols):
        symbols = self.detect_batch(self.tables(interpolants, num_symbols)[None])[0]
        return ArtmDecisions(symbols, waveforms.artm_demap(symbols))

    def detect_batch(self, tables):
        """tables[b, n, c, u] for a batch of frames; returns the symbols, shape (b, n)."""
        batch, num_symbols = tables.shape[:2]
        predecessor = np.stack([predecessors(0), predecessors(1)])
        candidate = np.arange(4)[None, :]
        data = np.arange(NUM_STATES)[:, None] % 4
        offset = 0.5 * self.energy[:, candidate, data]
        step = np.array([phase_step(1), phase_step(0)])

        metric = np.zeros((batch, NUM_STATES))
        tilted = np.tile(np.arange(NUM_STATES) // 4, (batch, 1))
        if self.known_start:
            metric[:, 1:] = -np.inf
            tilted[:] = 0
        history = np.zeros((batch, num_symbols, NUM_STATES), dtype=np.uint8)
        symbols = np.zeros((batch, num_symbols), dtype=np.int64)
        traceback = BlockTraceback(history, symbols, self.traceback_depth, self.traceback_block,
                                   lambda states: SYMBOL_VALUES[states % 4])

        for n in range(num_symbols):
            parity = (n + self.parity_offset) & 1
            source = predecessor[parity]
            start = tilted[:, source]
            branch = np.real(np.exp(-1j * np.pi / 8 * start) * tables[:, n][:, candidate, data]) - offset[parity]
            candidates = metric[:, source] + branch
            best = np.argmax(candidates, axis=2)
            chosen = np.take_along_axis(candidates, best[..., None], axis=2)[..., 0]
            metric = chosen - np.max(chosen, axis=1, keepdims=True)
            tilted = (np.take_along_axis(start, best[..., None], axis=2)[..., 0] + step[parity] * best) % TILTED_PHASES
            history[:, n] = source[np.arange(NUM_STATES)[None, :], best]
            traceback.step(n, metric)
        traceback.finish(metric)
        return symbols


# Bit error rate


def mlsd_bound(ebn0_db):
    """First two terms of the union bound for the optimum detector (ARTM CPM paper, section II.B)."""
    x = 10.0 ** (ebn0_db / 10.0)
    scale = 2 * 2 * 4**5
    return (7 * 72 * ber.q_function(np.sqrt(1.29 * x)) + 4 * 648 * ber.q_function(np.sqrt(1.66 * x))) / scale


def mlsd_bound_ebn0_at(target, low=4.0, high=16.0):
    for _ in range(60):
        middle = 0.5 * (low + high)
        if mlsd_bound(middle) > target:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def measure(ebn0_db, num_bits, rng, frame_symbols=4096, batch=32, guard_symbols=16, detector=None):
    """(errors, counted bits). Each frame carries guard symbols at both ends that are not counted."""
    detector = ArtmDetector() if detector is None else detector
    num_bits = int(num_bits)
    sps = detector.pulse_set.samples_per_symbol
    counted = 2 * (frame_symbols - 2 * guard_symbols)
    errors = 0
    done = 0
    while done < num_bits:
        frames = max(1, min(batch, -(-(num_bits - done) // counted)))
        tables = []
        sent = []
        for _ in range(frames):
            bits = rng.integers(0, 2, 2 * frame_symbols).astype(np.int8)
            wave = waveforms.transmit(waveforms.ARTM_CPM, bits, sps)
            received = channel.add_noise(wave.samples, sps, ebn0_db, 2, rng)
            tables.append(detector.tables(received, frame_symbols))
            sent.append(bits)
        decided = detector.detect_batch(np.stack(tables))
        for symbols, bits in zip(decided, sent):
            decoded = waveforms.artm_demap(symbols)
            inner = slice(2 * guard_symbols, 2 * (frame_symbols - guard_symbols))
            errors += int(np.count_nonzero(decoded[inner] != bits[inner]))
            done += counted
    return errors, done


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.artm", description="BER of the ARTM CPM detector")
    parser.add_argument("--bits", type=float, default=1e6)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[8.0, 9.0, 10.0, 11.0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--traceback-depth", type=int, default=48)
    parser.add_argument("--target", type=float, default=1e-4)
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    detector = ArtmDetector(traceback_depth=args.traceback_depth)
    print(f"ARTM CPM, {int(args.bits)} bits per point, D = {args.traceback_depth}")
    print(f"{'Eb/N0 dB':>9} {'errors':>8} {'BER':>10} {'MLSD':>10} {'seconds':>8}")
    rates = []
    for ebn0 in args.ebn0:
        start = time.time()
        errors, count = measure(ebn0, int(args.bits), rng, detector=detector)
        rates.append(errors / count)
        print(f"{ebn0:9.2f} {errors:8d} {errors / count:10.3e} {mlsd_bound(ebn0):10.3e} {time.time() - start:8.1f}")
    crossing = ber.ebn0_at(args.ebn0, rates, args.target)
    if crossing is None:
        print(f"BER {args.target:g} is not bracketed by the measured points")
    else:
        print(f"Eb/N0 at BER {args.target:g}: {crossing:.2f} dB")
    print(f"MLSD bound at BER {args.target:g}: {mlsd_bound_ebn0_at(args.target):.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
