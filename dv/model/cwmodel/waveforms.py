"""Transmitters for SOQPSK-MIL, SOQPSK-TG, PCM/FM and ARTM CPM."""

from dataclasses import dataclass

import numpy as np

SOQPSK_MIL = "soqpsk_mil"
SOQPSK_TG = "soqpsk_tg"
PCM_FM = "pcm_fm"
ARTM_CPM = "artm_cpm"
MODES = (SOQPSK_MIL, SOQPSK_TG, PCM_FM, ARTM_CPM)

PCM_FM_NOMINAL_INDEX = 0.7
ARTM_INDEXES = (4 / 16, 5 / 16)

TG_T1 = 1.5
TG_T2 = 0.5
TG_RHO = 0.7
TG_B = 1.25

_GAUSS_NODES, _GAUSS_WEIGHTS = np.polynomial.legendre.leggauss(24)


# Frequency and phase pulses
#
# Time is in symbols throughout the package (t = 1.0 is one symbol period T).


class FrequencyPulse:
    """Frequency pulse f(t) on [0, L) with area 1/2, and its phase pulse q(t)."""

    length = 1

    def frequency(self, t):
        raise NotImplementedError

    def phase(self, t):
        raise NotImplementedError


class RectangularPulse(FrequencyPulse):
    def __init__(self, length=1):
        self.length = length

    def frequency(self, t):
        t = np.asarray(t, dtype=float)
        return np.where((t >= 0) & (t < self.length), 0.5 / self.length, 0.0)

    def phase(self, t):
        t = np.asarray(t, dtype=float)
        return np.clip(t, 0.0, self.length) / (2.0 * self.length)


class RaisedCosinePulse(FrequencyPulse):
    def __init__(self, length):
        self.length = length

    def frequency(self, t):
        t = np.asarray(t, dtype=float)
        inside = (t >= 0) & (t < self.length)
        value = (1.0 - np.cos(2.0 * np.pi * t / self.length)) / (2.0 * self.length)
        return np.where(inside, value, 0.0)

    def phase(self, t):
        t = np.clip(np.asarray(t, dtype=float), 0.0, self.length)
        return t / (2.0 * self.length) - np.sin(2.0 * np.pi * t / self.length) / (4.0 * np.pi)


class TelemetryGroupPulse(FrequencyPulse):
    """SOQPSK-TG frequency pulse, shifted to start at t = 0.

    The thesis writes the pulse centred on t = 0 over [-4T, 4T]. We delay it by
    L/2 = 4 symbols so that it has the usual CPM support [0, 8T).
    """

    length = 8

    def __init__(self, t1=TG_T1, t2=TG_T2, rho=TG_RHO, bandwidth=TG_B):
        self.t1 = t1
        self.t2 = t2
        self.rho = rho
        self.bandwidth = bandwidth
        self.scale = 1.0
        breakpoints = np.arange(self.length + 1, dtype=float)
        pieces = [self._integral(breakpoints[k], breakpoints[k + 1]) for k in range(self.length)]
        self._cumulative = np.concatenate(([0.0], np.cumsum(pieces)))
        self.scale = 0.5 / self._cumulative[-1]
        self._cumulative *= self.scale

    def frequency(self, t):
        t = np.asarray(t, dtype=float)
        tau = (t - self.length / 2) / 2.0
        x = self.rho * self.bandwidth * tau

        # cos(pi x) / (1 - 4 x^2) written with sinc to remove the poles at |x| = 1/2
        shaping = (np.pi / 4) * (np.sinc(x + 0.5) + np.sinc(x - 0.5))
        spectrum = np.sinc(self.bandwidth * tau)

        magnitude = np.abs(tau)
        taper = 0.5 + 0.5 * np.cos(np.pi / self.t2 * (magnitude - self.t1))
        window = np.where(magnitude < self.t1, 1.0, np.where(magnitude <= self.t1 + self.t2, taper, 0.0))
        inside = (t >= 0) & (t < self.length)
        return np.where(inside, self.scale * shaping * spectrum * window, 0.0)

    def _integral(self, start, stop):
        start = np.asarray(start, dtype=float)
        stop = np.asarray(stop, dtype=float)
        half = (stop - start)[..., None] / 2.0
        nodes = start[..., None] + half * (_GAUSS_NODES + 1.0)
        return np.sum(self.frequency(nodes) * _GAUSS_WEIGHTS, axis=-1) * half[..., 0]

    def phase(self, t):
        t = np.clip(np.asarray(t, dtype=float), 0.0, self.length)
        whole = np.minimum(np.floor(t), self.length - 1).astype(int)
        return self._cumulative[whole] + self._integral(whole.astype(float), t)


@dataclass(frozen=True)
class Modulation:
    """CPM parameters. Symbol n uses index indexes[n % len(indexes)]."""

    mode: str
    pulse: FrequencyPulse
    indexes: tuple
    bits_per_symbol: int


def modulation(mode, index=None):
    if mode == SOQPSK_MIL:
        return Modulation(mode, RectangularPulse(1), (0.5,), 1)
    if mode == SOQPSK_TG:
        return Modulation(mode, TelemetryGroupPulse(), (0.5,), 1)
    if mode == PCM_FM:
        return Modulation(mode, RaisedCosinePulse(2), (PCM_FM_NOMINAL_INDEX if index is None else index,), 1)
    if mode == ARTM_CPM:
        return Modulation(mode, RaisedCosinePulse(3), ARTM_INDEXES, 2)
    raise ValueError(f"unknown mode {mode!r}")


# SOQPSK precoders


def soqpsk_precode(bits, sign_state=0):
    """Differential precoder of the thesis, section 2.2.1, equations (2.11) and (2.12).

    Sign state 0 means the alphabet {0, +1}, sign state 1 the alphabet {0, -1}.
    We start every transmission in sign state 0.
    """
    bits = np.asarray(bits, dtype=np.int64)
    alpha = np.empty(bits.size, dtype=np.int64)
    state = sign_state
    for n, bit in enumerate(bits.tolist()):
        symbol = -bit if state else bit
        alpha[n] = symbol
        state = (state + symbol + 1) & 1
    return alpha


def soqpsk_precode_four_state(bits, previous=(0, 0)):
    """Double differential encoder (2.9) and precoder (2.10).

    previous is (u[-1], u[-2]). Returns the ternary symbols and, per symbol, the
    trellis state of the thesis' figure 2.3 as an integer (I bit is the MSB):
    (u[n-2], u[n-1]) for even n and (u[n-1], u[n-2]) for odd n.
    """
    bits = np.asarray(bits, dtype=np.int64)
    alpha = np.empty(bits.size, dtype=np.int64)
    states = np.empty(bits.size, dtype=np.int64)
    last, before_last = previous
    for n, bit in enumerate(bits.tolist()):
        encoded = bit ^ before_last
        if n % 2 == 0:
            states[n] = 2 * before_last + last
        else:
            states[n] = 2 * last + before_last
        sign = -1 if n % 2 == 0 else 1
        alpha[n] = sign * (2 * last - 1) * (encoded - before_last)
        before_last, last = last, encoded
    return alpha, states


# Equation (2.13): four-state precoder state to CPM phase state, in units of pi/2
FOUR_STATE_PHASE = np.array([3, 2, 0, 1])


def soqpsk_decode(alpha):
    """Precoder inversion: every ternary symbol gives the data bit |alpha|."""
    return np.abs(np.asarray(alpha)).astype(np.int8)


# PCM/FM and ARTM CPM mapping

# Gray mapping, first bit of the pair is the MSB: 00 -> -3, 01 -> -1, 11 -> +1, 10 -> +3
ARTM_GRAY_SYMBOL = np.array([-3, -1, 3, 1])


def pcmfm_map(bits):
    return 2 * np.asarray(bits, dtype=np.int64) - 1


def pcmfm_demap(symbols):
    return (np.asarray(symbols) > 0).astype(np.int8)


def artm_map(bits):
    bits = np.asarray(bits, dtype=np.int64)
    if bits.size % 2:
        raise ValueError("ARTM CPM takes an even number of bits")
    pairs = bits.reshape(-1, 2)
    return ARTM_GRAY_SYMBOL[2 * pairs[:, 0] + pairs[:, 1]]


def artm_demap(symbols):
    symbols = np.asarray(symbols, dtype=np.int64)
    first = (symbols > 0).astype(np.int8)
    second = (np.abs(symbols) == 1).astype(np.int8)
    return np.stack([first, second], axis=1).reshape(-1)


# CPM modulator


def cpm_phase(symbols, mod, samples_per_symbol, tail_symbols=None):
    """Phase 2 pi sum h_i alpha_i q(t - i) at t = k / samples_per_symbol.

    Symbol 0 starts at sample 0. The phase is 0 before it, and after the last
    symbol tail_symbols periods follow with no symbol (alpha = 0), long enough
    by default for the last frequency pulse and every PAM pulse to finish.
    """
    sps = int(samples_per_symbol)
    length = mod.pulse.length
    if tail_symbols is None:
        tail_symbols = length + 1
    symbols = np.asarray(symbols, dtype=float)
    total = symbols.size + tail_symbols
    indexes = np.asarray(mod.indexes)[np.arange(total) % len(mod.indexes)]
    weighted = np.concatenate((symbols, np.zeros(tail_symbols))) * indexes

    # polyphase convolution with the sampled phase pulse
    phase_pulse = mod.pulse.phase(np.arange(length * sps) / sps).reshape(length, sps)
    phase = np.empty((total, sps))
    for offset in range(sps):
        phase[:, offset] = np.convolve(weighted, phase_pulse[:, offset])[:total]

    # symbols whose pulse has finished contribute pi h alpha
    settled = np.concatenate((np.zeros(length), np.cumsum(weighted)[: total - length]))
    phase += 0.5 * settled[:, None]
    return 2.0 * np.pi * phase.reshape(-1)


@dataclass
class Waveform:
    mode: str
    samples: np.ndarray
    samples_per_symbol: int
    bits: np.ndarray
    symbols: np.ndarray
    bits_per_symbol: int

    @property
    def num_symbols(self):
        return self.symbols.size


def transmit(mode, bits, samples_per_symbol=16, index=None, initial_phase=0.0, tail_symbols=None):
    """Complex baseband of unit amplitude, symbol 0 starting at sample 0.

    index sets the PCM/FM modulation index (nominal 0.7) and is ignored by the
    other modes. ARTM CPM uses 4/16 on even symbols and 5/16 on odd ones.
    """
    mod = modulation(mode, index)
    bits = np.asarray(bits, dtype=np.int8)
    if mode in (SOQPSK_MIL, SOQPSK_TG):
        symbols = soqpsk_precode(bits)
    elif mode == PCM_FM:
        symbols = pcmfm_map(bits)
    else:
        symbols = artm_map(bits)

    phase = cpm_phase(symbols, mod, samples_per_symbol, tail_symbols)
    samples = np.exp(1j * (phase + initial_phase))
    return Waveform(mode, samples, int(samples_per_symbol), bits, symbols, mod.bits_per_symbol)
