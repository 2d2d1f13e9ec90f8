"""PAM pulses and matched-filter coefficient images."""

from dataclasses import dataclass

import numpy as np

from . import waveforms

# Ternary SOQPSK is the product of two binary CPM signals with index h/2, so
# the Laurent pulse c0 of equation (3.8) is built with 1/4, not 1/2.
SOQPSK_COMPONENT_INDEX = 0.25

# Table 3.1 of the thesis, indexed by alpha + 1
SOQPSK_BETA0 = np.array([-1j, 1.0, 1j])
SOQPSK_BETA1 = np.array([np.exp(-1j * np.pi / 4), np.cos(np.pi / 4), np.exp(1j * np.pi / 4)])

TAP_PEAK = 16383
TAP_LIMIT = 32767


def _laurent_u(t, pulse, index):
    length = pulse.length
    t = np.asarray(t, dtype=float)
    rising = np.sin(2 * np.pi * index * pulse.phase(t)) / np.sin(np.pi * index)
    falling = np.sin(np.pi * index - 2 * np.pi * index * pulse.phase(t - length)) / np.sin(np.pi * index)
    value = np.where(t < length, rising, falling)
    return np.where((t >= 0) & (t < 2 * length), value, 0.0)


def soqpsk_c0(t, pulse, index=SOQPSK_COMPONENT_INDEX):
    """Equations (3.8) and (3.9), with u(t) over [0, 2L) as in Laurent's definition."""
    t = np.asarray(t, dtype=float)
    product = np.ones_like(t)
    for i in range(pulse.length):
        product = product * _laurent_u(t + i, pulse, index)
    return product


def soqpsk_g0(t, pulse):
    return soqpsk_c0(t, pulse) ** 2


def soqpsk_g1(t, pulse):
    # The factor 2 collects the two cross products c0(t - nT) c0(t - (n-1)T),
    # one from each binary component, so that Table 3.1 applies unscaled.
    t = np.asarray(t, dtype=float)
    return 2.0 * soqpsk_c0(t, pulse) * soqpsk_c0(t + 1.0, pulse)


def _laurent_u_derivative(t, pulse, index):
    length = pulse.length
    t = np.asarray(t, dtype=float)
    gain = 2 * np.pi * index / np.sin(np.pi * index)
    rising = gain * pulse.frequency(t) * np.cos(2 * np.pi * index * pulse.phase(t))
    falling = -gain * pulse.frequency(t - length) * np.cos(
        np.pi * index - 2 * np.pi * index * pulse.phase(t - length)
    )
    value = np.where(t < length, rising, falling)
    return np.where((t >= 0) & (t < 2 * length), value, 0.0)


def _g0_slope(t, pulse, index):
    factors = [_laurent_u(t + i, pulse, index) for i in range(pulse.length)]
    slope = np.zeros_like(t)
    for j in range(pulse.length):
        term = _laurent_u_derivative(t + j, pulse, index)
        for i, factor in enumerate(factors):
            if i != j:
                term = term * factor
        slope += term
    return 2.0 * soqpsk_c0(t, pulse, index) * slope


def soqpsk_g0_derivative(t, pulse, index=SOQPSK_COMPONENT_INDEX):
    """dg0/dt. Where g0 has a corner (t = T for SOQPSK-MIL) we take the mean of
    the two one-sided derivatives, evaluated just either side of t."""
    t = np.asarray(t, dtype=float)
    edge = 1e-9
    return 0.5 * (_g0_slope(t - edge, pulse, index) + _g0_slope(t + edge, pulse, index))


@dataclass
class PamPulses:
    """Sampled pulses. Tap i of a pulse sits at t = (start + i) / samples_per_symbol
    relative to the start of its symbol, so the matched-filter output of symbol n is
    y(n) = sum_i r[samples_per_symbol * n + start + i] * taps[i]."""

    mode: str
    samples_per_symbol: int
    g0: np.ndarray
    g1: np.ndarray
    early_late: np.ndarray
    g0_start: int = 0
    g1_start: int = 0

    @property
    def early_late_start(self):
        return self.g0_start


def soqpsk_pulses(mode, samples_per_symbol=4, taps=None):
    """g0, g1 and the early-minus-late pulse of SOQPSK-MIL or SOQPSK-TG.

    The early-minus-late pulse is (T/2) dg0/dt, the first-order value of
    g0(t + T/4) - g0(t - T/4). With taps = (g0 taps, g1 taps) each pulse is cut
    to the window of that length holding the most energy, and the early-late
    pulse takes the window of g0.
    """
    if mode not in (waveforms.SOQPSK_MIL, waveforms.SOQPSK_TG):
        raise ValueError(f"{mode!r} is not an SOQPSK mode")
    pulse = waveforms.modulation(mode).pulse
    sps = int(samples_per_symbol)
    length = pulse.length

    t0 = np.arange((length + 1) * sps) / sps
    t1 = np.arange(length * sps) / sps
    g0 = soqpsk_g0(t0, pulse)
    g1 = soqpsk_g1(t1, pulse)
    early_late = 0.5 * soqpsk_g0_derivative(t0, pulse)
    result = PamPulses(mode, sps, g0, g1, early_late)
    if taps is None:
        return result

    g0_taps, g1_taps = taps
    g0_start = best_window(g0, g0_taps)
    g1_start = best_window(g1, g1_taps)
    return PamPulses(
        mode,
        sps,
        g0[g0_start : g0_start + g0_taps],
        g1[g1_start : g1_start + g1_taps],
        early_late[g0_start : g0_start + g0_taps],
        g0_start,
        g1_start,
    )


def best_window(taps, length):
    """Start of the length-tap window with the most energy (first one on a tie)."""
    energy = np.convolve(np.asarray(taps) ** 2, np.ones(length), mode="valid")
    return int(np.argmax(energy))


def window_energy_fraction(taps, start, length):
    taps = np.asarray(taps)
    return float(np.sum(taps[start : start + length] ** 2) / np.sum(taps**2))


# Fixed-point images


def round_half_away(x):
    x = np.asarray(x, dtype=float)
    return (np.sign(x) * np.floor(np.abs(x) + 0.5)).astype(np.int64)


@dataclass
class FixedPointPulses:
    mode: str
    scale: float
    g0: np.ndarray
    g1: np.ndarray
    early_late: np.ndarray
    g0_start: int = 0
    g1_start: int = 0


def fixed_point_image(pulses, peak=TAP_PEAK):
    """16-bit taps, one scale for the whole set so that max |g0| maps to peak."""
    scale = peak / np.max(np.abs(pulses.g0))
    images = [round_half_away(scale * p) for p in (pulses.g0, pulses.g1, pulses.early_late)]
    for image in images:
        if np.max(np.abs(image)) > TAP_LIMIT:
            raise ValueError("tap overflows 16 bits")
    return FixedPointPulses(pulses.mode, scale, *(image.astype(np.int16) for image in images),
                            pulses.g0_start, pulses.g1_start)


# PAM representation of the SOQPSK signal


def soqpsk_pseudo_symbols(alpha, phase_state=0):
    """b0[n] and b1[n] = exp(j theta[n-1]) beta_k(alpha[n]).

    phase_state is theta[-1] in units of pi/2 (0 for our transmitter).
    """
    alpha = np.asarray(alpha, dtype=np.int64)
    before = phase_state + np.concatenate(([0], np.cumsum(alpha)[:-1]))
    rotation = 1j ** (before % 4)
    return rotation * SOQPSK_BETA0[alpha + 1], rotation * SOQPSK_BETA1[alpha + 1]


def soqpsk_pam_signal(alpha, mode, samples_per_symbol, num_samples):
    """Two-pulse PAM signal of equation (3.6) for our transmitter.

    The symbols before symbol 0 are taken as alpha = 0, which matches the
    transmitter holding phase 0 before t = 0.
    """
    pulses = soqpsk_pulses(mode, samples_per_symbol)
    sps = pulses.samples_per_symbol
    history = waveforms.modulation(mode).pulse.length + 1
    alpha = np.concatenate((np.zeros(history, dtype=np.int64), np.asarray(alpha, dtype=np.int64)))
    b0, b1 = soqpsk_pseudo_symbols(alpha)

    signal = np.zeros((alpha.size + history + 2) * sps, dtype=complex)
    for pseudo, taps in ((b0, pulses.g0), (b1, pulses.g1)):
        train = np.zeros(alpha.size * sps, dtype=complex)
        train[::sps] = pseudo
        shaped = np.convolve(train, taps)
        signal[: shaped.size] += shaped
    return signal[history * sps : history * sps + num_samples]


# Pulses for the other modes


def pcmfm_src_pulse(samples_per_symbol=4, rolloff=0.2, taps=32):
    """Square-root cosine receive filter for PCM/FM (thesis, section 5.1)."""
    # pcmfm and artm import this module, so they are imported on use
    from . import pcmfm

    return pcmfm.src_filter(samples_per_symbol, rolloff, taps)


def artm_pam_pulses(samples_per_symbol=4):
    """Averaged PAM pulses g0 (4T), g1 (3T), g2 (2T) of ARTM CPM (ARTM CPM paper, section III.D)."""
    from . import artm

    return artm.artm_pulse_set(samples_per_symbol)
