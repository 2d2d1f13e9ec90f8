"""Floating-point 2-state PAM detector for SOQPSK-MIL and SOQPSK-TG."""

from dataclasses import dataclass

import numpy as np

from . import channel, pulses as pam, waveforms

INTERPOLANTS_PER_SYMBOL = 4

# Branches of the sign-state trellis (thesis, figure 2.4), grouped by ending state:
# (starting state, alpha, data bit)
BRANCHES = (
    ((0, 1, 1), (1, 0, 0)),
    ((0, 0, 0), (1, -1, 1)),
)


def ideal_interpolants(samples, samples_per_symbol, timing_offset=0.0, rate_error_ppm=0.0):
    """Four interpolants per symbol from the known timing, interpolant 4n at the start of symbol n."""
    step = samples_per_symbol / (INTERPOLANTS_PER_SYMBOL * (1.0 + rate_error_ppm * 1e-6))
    first = timing_offset * samples_per_symbol
    count = int(np.floor((len(samples) - 1 - first) / step)) + 1
    positions = first + step * np.arange(count)
    index = np.round(positions).astype(np.int64)
    if np.allclose(positions, index, rtol=0.0, atol=1e-9):
        return np.asarray(samples, dtype=complex)[index]
    return channel.interpolate(samples, positions)


def correlate(interpolants, taps, start, num_symbols, step=INTERPOLANTS_PER_SYMBOL):
    """y(n) = sum_i x[step n + start + i] taps[i] for n = 0 .. num_symbols - 1."""
    taps = np.asarray(taps, dtype=float)
    needed = step * (num_symbols - 1) + start + taps.size
    x = np.zeros(max(needed, len(interpolants)), dtype=complex)
    x[: len(interpolants)] = interpolants
    full = np.correlate(x[start:needed], taps, mode="valid")
    return full[::step][:num_symbols]


@dataclass
class MatchedFilterOutputs:
    y0: np.ndarray
    y1: np.ndarray
    early_late: np.ndarray


def matched_filter(interpolants, pulse_set, num_symbols):
    step = pulse_set.samples_per_symbol
    return MatchedFilterOutputs(
        correlate(interpolants, pulse_set.g0, pulse_set.g0_start, num_symbols, step),
        correlate(interpolants, pulse_set.g1, pulse_set.g1_start, num_symbols, step),
        correlate(interpolants, pulse_set.early_late, pulse_set.early_late_start, num_symbols, step),
    )


def branch_metrics(outputs):
    """z[n, phase, alpha + 1] = Re[exp(-j phase pi/2) (y0 beta0* + y1 beta1*)], equation (3.10)."""
    combined = (
        outputs.y0[:, None] * np.conj(pam.SOQPSK_BETA0)[None, :]
        + outputs.y1[:, None] * np.conj(pam.SOQPSK_BETA1)[None, :]
    )
    rotations = (1j ** -np.arange(4))[None, :, None]
    return np.real(rotations * combined[:, None, :])


@dataclass
class Decisions:
    alpha: np.ndarray
    bits: np.ndarray
    final_state: int
    final_phase: int


class SoqpskPamDetector:
    """Viterbi over the sign state with a per-survivor phase, thesis sections 3.3 and 3.4.

    Every traceback_block symbols the survivor of the best state is traced back and
    the symbols that are at least traceback_depth old are released. Phases are in
    units of pi/2. With known_start the search starts from sign state 0 and phase 0,
    as our transmitter does, and otherwise from both states with equal metrics.
    """

    def __init__(self, pulse_set, traceback_depth=32, traceback_block=8, known_start=True):
        self.pulse_set = pulse_set
        self.traceback_depth = traceback_depth
        self.traceback_block = traceback_block
        self.known_start = known_start

    def detect(self, interpolants, num_symbols):
        outputs = matched_filter(interpolants, self.pulse_set, num_symbols)
        return self.detect_from_metrics(branch_metrics(outputs))

    def detect_from_metrics(self, metrics):
        num_symbols = metrics.shape[0]
        table = metrics.reshape(num_symbols, 12).tolist()
        depth = self.traceback_depth
        block = self.traceback_block

        metric = [0.0, -np.inf if self.known_start else 0.0]
        phase = [0, 0]
        survivor_state = []
        survivor_alpha = []
        alpha_out = np.zeros(num_symbols, dtype=np.int8)
        released = 0

        for n in range(num_symbols):
            row = table[n]
            new_metric = [0.0, 0.0]
            new_phase = [0, 0]
            states = [0, 0]
            alphas = [0, 0]
            for end in (0, 1):
                (s_a, a_a, _), (s_b, a_b, _) = BRANCHES[end]
                cand_a = metric[s_a] + row[3 * phase[s_a] + a_a + 1]
                cand_b = metric[s_b] + row[3 * phase[s_b] + a_b + 1]
                if cand_b > cand_a:
                    new_metric[end] = cand_b
                    new_phase[end] = (phase[s_b] + a_b) & 3
                    states[end] = s_b
                    alphas[end] = a_b
                else:
                    new_metric[end] = cand_a
                    new_phase[end] = (phase[s_a] + a_a) & 3
                    states[end] = s_a
                    alphas[end] = a_a

            # keep metrics near zero, the comparison only needs differences
            top = max(new_metric)
            metric = [new_metric[0] - top, new_metric[1] - top]
            phase = new_phase
            survivor_state.append(states)
            survivor_alpha.append(alphas)

            if (n + 1) % block == 0 and n + 1 - depth > released:
                best = 0 if metric[0] >= metric[1] else 1
                released = self._trace(survivor_state, survivor_alpha, n, best, released, n + 1 - depth, alpha_out)

        best = 0 if metric[0] >= metric[1] else 1
        self._trace(survivor_state, survivor_alpha, num_symbols - 1, best, released, num_symbols, alpha_out)
        return Decisions(alpha_out, waveforms.soqpsk_decode(alpha_out), best, phase[best])

    @staticmethod
    def _trace(survivor_state, survivor_alpha, last, state, first_open, stop, alpha_out):
        for n in range(last, first_open - 1, -1):
            if n < stop:
                alpha_out[n] = survivor_alpha[n][state]
            state = survivor_state[n][state]
        return stop


def detect_soqpsk(interpolants, mode, num_symbols, pulse_set=None, traceback_depth=32, traceback_block=8):
    """Data bits from four interpolants per symbol with perfect timing and carrier."""
    if pulse_set is None:
        pulse_set = pam.soqpsk_pulses(mode, INTERPOLANTS_PER_SYMBOL)
    detector = SoqpskPamDetector(pulse_set, traceback_depth, traceback_block)
    return detector.detect(interpolants, num_symbols).bits
