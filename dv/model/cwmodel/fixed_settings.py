"""Coefficient images and register settings for SOQPSK, shared by the model tests and the top-level testbench."""

import math
from functools import lru_cache

import numpy as np

from . import pulses, waveforms
from .fixed_common import (
    COUNTER_ONE,
    MODE_SOQPSK_MIL,
    MODE_SOQPSK_TG,
    MODE_SLOTS,
    ChannelConfig,
    build_image,
)

INTERPOLANTS_PER_SYMBOL = 4
MODE_NAMES = {MODE_SOQPSK_MIL: waveforms.SOQPSK_MIL, MODE_SOQPSK_TG: waveforms.SOQPSK_TG}

# Level plan: the AGC holds the complex input at an rms of 724 LSB (power 2^19), which leaves about 9 dB of
# headroom in the 12-bit path for noise at the lowest Eb/N0 of interest.
AGC_REFERENCE = 1 << 19
AGC_AMPLITUDE = math.sqrt(AGC_REFERENCE)
ADC_PEAK = 1400.0

# Loop targets, proportional gain per symbol. The FLL leaves a residual of about 1% of the symbol rate (the
# unwrapped SOQPSK phase is a random walk that no cross-product FLL averages out in a few hundred symbols), so
# the phase loop acquires at 0.04 rather than 0.02, still inside the 0.05 stability limit, and the frequency
# aid of PHASE_ACQ removes the rest. The tracking phase loop keeps a lock-in range of 0.25% (Kp / 8), because
# the aid leaves up to about 0.3% when the lock is declared. At 0.01 the phase slipped after TRACK began, the
# phase error biased the timing loop, and its integrator ran the symbol clock 500 to 2,400 ppm fast while the
# lock metric stayed above the lock-off threshold.
PHASE_KP_ACQ = 0.04
PHASE_KP_TRK = 0.02
TIMING_KP_ACQ = 0.02
TIMING_KP_TRK = 0.005
PHASE_DAMPING_ACQ = 0.5
DAMPING_TRK = 1 / math.sqrt(2)
FLL_GAIN = 1 / 1024
FREQ_AID_GAIN = 0.015

# The timing integrator stays off during acquisition, because it winds up on the unreliable decisions of a
# rotating phase and the tracking gains then take a thousand symbols to unwind it.
TIMING_KI_ACQ = 0.0

# Dwells in symbols. The lock detector waits for the aid to end, because the aid leaves a frequency jitter
# that only the phase loop integrator settles.
FREQ_DWELL = 300
FREQ_AID_DWELL = 250
PHASE_DWELL = 650
TRACK_DWELL = 128

# Lock thresholds as a fraction of the nominal decided correlation. The lock metric of a channel that is not
# locked peaks near 0.47 for SOQPSK-MIL and 0.51 for SOQPSK-TG, because the trellis picks the path with the
# largest real part, so LOCK_ON sits above that. LOCK_OFF sits below the dips of a held lock near the
# BER 1e-4 point.
LOCK_SHIFT = 7
LOCK_ON = {MODE_SOQPSK_MIL: 0.55, MODE_SOQPSK_TG: 0.6}
LOCK_OFF = 0.3
TRACEBACK_DEPTH = 32


# SOQPSK-TG windows: 12 taps of each pulse around its peak
TG_WINDOW = 12


@lru_cache(maxsize=None)
def soqpsk_taps(mode):
    """Integer g0, g1 and early-minus-late taps with the interpolant at which each window starts."""
    name = MODE_NAMES[mode]
    full = pulses.soqpsk_pulses(name, INTERPOLANTS_PER_SYMBOL)
    scale = pulses.TAP_PEAK / np.max(np.abs(full.g0))
    if mode == MODE_SOQPSK_MIL:
        starts = (0, 0)
        counts = (full.g0.size, full.g1.size)
    else:
        starts = (pulses.best_window(full.g0, TG_WINDOW), pulses.best_window(full.g1, TG_WINDOW))
        counts = (TG_WINDOW, TG_WINDOW)
    g0, early_late = (
        tuple(int(t) for t in pulses.round_half_away(scale * p[starts[0] : starts[0] + counts[0]]))
        for p in (full.g0, full.early_late)
    )
    g1 = tuple(int(t) for t in pulses.round_half_away(scale * full.g1[starts[1] : starts[1] + counts[1]]))
    return {"g0": g0, "g1": g1, "early_late": early_late, "g0_start": int(starts[0]), "g1_start": int(starts[1]),
            "scale": float(scale)}


def coefficient_slots(modes=(MODE_SOQPSK_MIL, MODE_SOQPSK_TG)):
    slots = {}
    for mode in modes:
        taps = soqpsk_taps(mode)
        first, second, _, derivative = MODE_SLOTS[mode]
        slots[first] = taps["g0"]
        slots[second] = taps["g1"]
        slots[derivative] = taps["early_late"]
    return slots


def coefficient_image(modes=(MODE_SOQPSK_MIL, MODE_SOQPSK_TG)):
    return build_image(coefficient_slots(modes))


def tap_counts(mode):
    taps = soqpsk_taps(mode)
    return [len(taps["g0"]), len(taps["g1"]), 0, len(taps["early_late"])]


def tap_starts(mode):
    taps = soqpsk_taps(mode)
    return [taps["g0_start"], taps["g1_start"], 0, taps["g0_start"]]


def mf_shift_for(mode, amplitude=AGC_AMPLITUDE):
    """Smallest shift that keeps y0 of a signal at twice the nominal amplitude inside 16 bits."""
    taps = soqpsk_taps(mode)
    worst = 2.0 * amplitude * np.sum(np.abs(taps["g0"]))
    return max(0, int(math.ceil(math.log2(worst / 32767.0))))


# Detector scales


def _reference_signal(mode, num_symbols=400, oversample=16, seed=7):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, num_symbols).astype(np.int8)
    sent = waveforms.transmit(MODE_NAMES[mode], bits, INTERPOLANTS_PER_SYMBOL * oversample)
    return sent, oversample


def _decided_values(mode, delay, mf_shift, amplitude):
    """Float C and e_t for every symbol with the true decisions, sampled `delay` symbols late."""
    sent, oversample = _reference_signal(mode)
    taps = soqpsk_taps(mode)
    sps = INTERPOLANTS_PER_SYMBOL * oversample
    shift = int(round(delay * sps))
    positions = np.arange(sent.samples.size // oversample) * oversample + shift
    inside = (positions >= 0) & (positions < sent.samples.size)
    x = np.zeros(positions.size, dtype=complex)
    x[inside] = amplitude * sent.samples[positions[inside]]
    g0 = np.array(taps["g0"], dtype=float)
    g1 = np.array(taps["g1"], dtype=float)
    el = np.array(taps["early_late"], dtype=float)

    alpha = sent.symbols
    b0, b1 = pulses.soqpsk_pseudo_symbols(alpha)
    correlations = []
    timing = []
    first = 4
    last = alpha.size - 12
    for n in range(first, last):
        base = INTERPOLANTS_PER_SYMBOL * n
        g0_base = base + taps["g0_start"]
        g1_base = base + taps["g1_start"]
        y0 = np.dot(x[g0_base : g0_base + g0.size], g0) / 2**mf_shift
        y1 = np.dot(x[g1_base : g1_base + g1.size], g1) / 2**mf_shift
        yel = np.dot(x[g0_base : g0_base + el.size], el) / 2**mf_shift
        rotation = b0[n] / pulses.SOQPSK_BETA0[alpha[n] + 1]
        h = y0 * np.conj(b0[n]) + y1 * np.conj(b1[n])
        correlations.append(h)
        timing.append(np.real(np.conj(rotation) * np.conj(pulses.SOQPSK_BETA0[alpha[n] + 1]) * yel))
    return np.array(correlations), np.array(timing)


@lru_cache(maxsize=None)
def detector_scales(mode, mf_shift=None, amplitude=AGC_AMPLITUDE):
    """Decided correlation amplitude and the slope of e_t per symbol of late sampling."""
    if mf_shift is None:
        mf_shift = mf_shift_for(mode, amplitude)
    correlations, _ = _decided_values(mode, 0.0, mf_shift, amplitude)
    step = 1 / 32
    _, late = _decided_values(mode, step, mf_shift, amplitude)
    _, early = _decided_values(mode, -step, mf_shift, amplitude)
    return {
        "correlation": float(np.mean(correlations.real)),
        "timing_slope": float((np.mean(late) - np.mean(early)) / (2 * step)),
        "mf_shift": mf_shift,
    }


def gain_code(target, unit):
    """(mantissa, shift) with mantissa * 2^-shift * unit closest to target, mantissa as large as possible."""
    if target <= 0:
        return 0, 0
    best = None
    for shift in range(32):
        mantissa = int(round(target / unit * 2**shift))
        if mantissa > 255:
            break
        if mantissa == 0:
            continue
        error = abs(mantissa * 2.0**-shift * unit - target)
        best = (mantissa, shift, error)
    if best is None:
        raise ValueError(f"gain {target} is out of range for unit {unit}")
    return best[0], best[1]


def integral_gain(kp, damping=DAMPING_TRK):
    return kp * kp / (4 * damping * damping)


def counter_registers(samples_per_symbol):
    step = int(round(INTERPOLANTS_PER_SYMBOL / samples_per_symbol * COUNTER_ONE))
    reciprocal = int(round(2**45 / step))
    return step, reciprocal


def soqpsk_config(mode=MODE_SOQPSK_MIL, samples_per_symbol=4, adc_peak=ADC_PEAK, **overrides):
    """Register values for an SOQPSK channel with both loops closed."""
    scales = detector_scales(mode)
    correlation = scales["correlation"]
    slope = scales["timing_slope"]
    sps = samples_per_symbol
    step, reciprocal = counter_registers(sps)

    # One unit of mantissa * 2^-shift is the loop gain per symbol of that register.
    # Phase: C_q = |C| phi, step in 2^-32 turn, integrator added once per sample.
    phase_unit = 2 * math.pi * correlation * 2.0**16 / 2.0**32
    # Timing: e_t = slope tau, a counter kick K moves every later interpolant by K / 2^33 symbols.
    timing_unit = slope * 2.0**16 / 2.0**33
    phase_kp_acq = gain_code(PHASE_KP_ACQ, phase_unit)
    phase_ki_acq = gain_code(integral_gain(PHASE_KP_ACQ, PHASE_DAMPING_ACQ), phase_unit * sps)
    phase_kp_trk = gain_code(PHASE_KP_TRK, phase_unit)
    phase_ki_trk = gain_code(integral_gain(PHASE_KP_TRK), phase_unit * sps)
    # Frequency aid: the folded cross product of two decided correlations is |C|^2 2 pi f / 2^14 for f in
    # cycles per symbol, and the integrator is added once per sample.
    frequency_unit = 2.0**16 * correlation**2 * 2 * math.pi * sps / 2.0**46
    phase_kf_acq = gain_code(FREQ_AID_GAIN, frequency_unit)
    timing_kp_acq = gain_code(TIMING_KP_ACQ, timing_unit)
    timing_ki_acq = gain_code(TIMING_KI_ACQ, timing_unit * sps)
    timing_kp_trk = gain_code(TIMING_KP_TRK, timing_unit)
    timing_ki_trk = gain_code(integral_gain(TIMING_KP_TRK), timing_unit * sps)

    # FLL: e_j is about A^2 * 2 pi * f for a residual f in cycles per sample
    fll_unit = AGC_REFERENCE * 2 * math.pi * 2.0**16 / 2.0**32
    fll_shift = int(round(math.log2(fll_unit / FLL_GAIN)))

    # AGC: d(power)/d(gain code) is about 2 * reference / gain
    gain_nominal = int(round(AGC_AMPLITUDE / adc_peak * 4096))
    agc_slope = 2 * AGC_REFERENCE / gain_nominal
    decay_shift = int(round(math.log2(agc_slope / 0.1)))

    values = dict(
        mode=mode,
        dc_shift=0,
        agc_enable=1,
        agc_gain_init=gain_nominal,
        agc_gain_min=gain_nominal // 8,
        agc_gain_max=min(0xFFFF, gain_nominal * 8),
        agc_reference=AGC_REFERENCE,
        agc_window_log2=6,
        agc_attack_shift=decay_shift - 1,
        agc_decay_shift=decay_shift,
        agc_track_subsample_log2=2,
        nco_frequency_init=0,
        fll_shift=fll_shift,
        counter_step=step,
        counter_reciprocal=reciprocal,
        parity_offset=0,
        tap_count=tap_counts(mode),
        tap_start=tap_starts(mode),
        mf_shift=scales["mf_shift"],
        traceback_depth=TRACEBACK_DEPTH,
        margin_shift=max(0, int(round(math.log2(correlation))) - 2),
        phase_kp_acq_mant=phase_kp_acq[0],
        phase_kp_acq_shift=phase_kp_acq[1],
        phase_ki_acq_mant=phase_ki_acq[0],
        phase_ki_acq_shift=phase_ki_acq[1],
        phase_kf_acq_mant=phase_kf_acq[0],
        phase_kf_acq_shift=phase_kf_acq[1],
        phase_kp_trk_mant=phase_kp_trk[0],
        phase_kp_trk_shift=phase_kp_trk[1],
        phase_ki_trk_mant=phase_ki_trk[0],
        phase_ki_trk_shift=phase_ki_trk[1],
        timing_kp_acq_mant=timing_kp_acq[0],
        timing_kp_acq_shift=timing_kp_acq[1],
        timing_ki_acq_mant=timing_ki_acq[0],
        timing_ki_acq_shift=timing_ki_acq[1],
        timing_kp_trk_mant=timing_kp_trk[0],
        timing_kp_trk_shift=timing_kp_trk[1],
        timing_ki_trk_mant=timing_ki_trk[0],
        timing_ki_trk_shift=timing_ki_trk[1],
        freq_dwell=FREQ_DWELL,
        phase_dwell=PHASE_DWELL,
        freq_aid_dwell=FREQ_AID_DWELL,
        track_dwell=TRACK_DWELL,
        lock_shift=LOCK_SHIFT,
        lock_on_threshold=int(round(LOCK_ON[mode] * correlation)),
        lock_off_threshold=int(round(LOCK_OFF * correlation)),
        ebn0_window_log2=8,
    )
    values.update(overrides)
    return ChannelConfig.from_dict(values)


def quick_lock(config):
    """Short dwells and an almost frozen FLL, for a carrier offset well below 1% of the symbol rate. The FLL
    at its normal gain wanders by about 1% of the symbol rate on random data, so a small offset locks sooner
    without it."""
    return config.copy(fll_shift=20, freq_dwell=64, phase_dwell=600, track_dwell=64)


def open_loop(config):
    """The same configuration with both loops, the FLL and the AGC updates switched off."""
    zero = {name: 0 for name in config.as_dict() if name.endswith("_mant")}
    return config.copy(agc_enable=0, fll_shift=31, freq_dwell=0, phase_dwell=0xFFFF,
                       lock_on_threshold=(1 << 20) - 1, **zero)
