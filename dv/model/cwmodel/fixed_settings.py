"""Coefficient images and register settings, shared by the model tests and the top-level testbench."""

import math
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import fixed_artm, fixed_pcmfm, pcmfm, pulses, waveforms
from .fixed_common import (
    COUNTER_ONE,
    PHASE_SLOPE_LOG2,
    MODE_ARTM,
    MODE_PCMFM,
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

# Loop targets, proportional gain per symbol. The acquisition integrator takes the frequency over from the
# proportional path in about PHASE_TAKEOVER_ACQ symbols (Ki = Kp / PHASE_TAKEOVER_ACQ), and PHASE_SLOPE is the
# carrier, in symbol rates, that the proportional path may still carry when TRACK starts (0 turns the rule off).
PHASE_KP_ACQ = 0.04
PHASE_KP_TRK = 0.005
TIMING_KP_ACQ = 0.02
TIMING_KP_TRK = 0.005
PHASE_TAKEOVER_ACQ = 25
PHASE_SLOPE = 0.0
DAMPING_TRK = 1 / math.sqrt(2)
FLL_GAIN = 1 / 1024

# The timing integrator stays off during acquisition, because it winds up on the unreliable decisions of a
# rotating phase and the tracking gains then take a thousand symbols to unwind it.
TIMING_KI_ACQ = 0.0

# Defaults that other modes start from. SOQPSK uses the settings below.
FREQ_AID_GAIN = 0.0
FREQ_AID_DWELL = 0
FREQ_DWELL = 600
PHASE_DWELL = 800
TRACK_DWELL = 128
LOCK_SHIFT = 7
LOCK_ON = 0.72
LOCK_OFF = 0.4
TIMING_LIMIT_PPM = 0
FREQ_DISC_GAIN = 0.0

# SOQPSK acquisition. The frequency discriminator pulls the carrier in during FREQ_ACQ in place of the
# cross-product FLL, which wanders by about 1% of the symbol rate on SOQPSK data, and the frequency aid stays
# off because it can settle away from the carrier. The tracking phase loop of SOQPSK-MIL runs at 0.02 to hold
# what PHASE_ACQ leaves. LOCK_OFF sits well above the 0.3 a held lock would need, so that a lock
# whose phase slips and whose symbol clock runs fast (M between 0.3 and 0.55) drops back to FREQ_ACQ, while a
# held lock near BER 1e-4 stays above 0.6. At 8 samples per symbol the FLL gain per sample is halved to keep
# its time constant at 256 symbols where the FLL runs. A held lock at BER 1e-4 kept |I_timing| below 251 ppm
# of the symbol rate, so the timing limit of 300 ppm ends only locks whose clock runs further off than the
# source can. SOQPSK-MIL takes 700 ppm, because a true lock that enters TRACK with the timing about 0.2 symbol
# off overshoots to about 470 ppm while it settles, and its lock-off threshold of 0.5 drops the false locks
# that 300 ppm caught.
#
# The carrier phase Theta turns the records three symbols after the proportional step, so the phase loop
# acquires at 0.2 with 51 to 56 degrees of margin and pulls in 2 % of the symbol rate on its own
# (cwmodel.phase_pull_in). TRACK waits until the proportional path carries less than 0.1 % of the symbol rate
# (0.05 % in SOQPSK-TG).
SOQPSK_ACQUISITION = dict(FREQ_DISC_GAIN=0.015, FREQ_AID_GAIN=0.0, FREQ_AID_DWELL=0, FREQ_DWELL=500,
                          PHASE_DWELL=500, PHASE_KP_ACQ=0.2, PHASE_TAKEOVER_ACQ=25, PHASE_SLOPE=0.001,
                          PHASE_KP_TRK=0.02, TIMING_LIMIT_PPM=300)
DISCRIMINATOR_ACQUISITION = SOQPSK_ACQUISITION

# The former SOQPSK settings with the cross-product FLL and the frequency aid, for comparison runs
AID_ACQUISITION = dict(FREQ_AID_GAIN=0.015, FREQ_AID_DWELL=300, FREQ_DWELL=300, PHASE_DWELL=700,
                       PHASE_KP_ACQ=0.04, PHASE_TAKEOVER_ACQ=25, PHASE_SLOPE=0.0, PHASE_KP_TRK=0.02,
                       TIMING_LIMIT_PPM=300)

# SOQPSK-TG tracks at 0.01. With the loops open the TG channel makes the bit errors of the float detector, and
# at 0.02 the loop noise added half as many again at 9.5 dB, which 0.01 halves. TRACK then starts from the
# frequency that the noisy acquisition integrator last held (up to 0.1 % off at Kp / 25), and at 0.01 that
# swung the phase by 20 to 25 degrees and dropped M below LOCK_OFF. So TG acquires at Kp / 50, and TRACK waits
# for a proportional path below 0.05 %, well inside the 0.125 % lock-in range of the tracking loop.
SOQPSK_BY_MODE = {
    MODE_SOQPSK_MIL: dict(LOCK_ON=0.55, LOCK_OFF=0.5, TIMING_LIMIT_PPM=700),
    MODE_SOQPSK_TG: dict(LOCK_ON=0.6, LOCK_OFF=0.5, PHASE_KP_TRK=0.01, PHASE_TAKEOVER_ACQ=50,
                         PHASE_SLOPE=0.0005),
}
SOQPSK_BY_RATE = {
    (MODE_SOQPSK_MIL, 8): dict(FLL_GAIN=1 / 2048),
    (MODE_SOQPSK_TG, 8): dict(FLL_GAIN=1 / 2048),
}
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


def soqpsk_acquisition(mode, samples_per_symbol):
    """Loop targets, dwells and thresholds of SOQPSK acquisition for one mode and rate."""
    targets = dict(SOQPSK_ACQUISITION)
    targets.update(SOQPSK_BY_MODE[mode])
    targets.update(SOQPSK_BY_RATE.get((mode, samples_per_symbol), {}))
    return targets


def soqpsk_config(mode=MODE_SOQPSK_MIL, samples_per_symbol=4, adc_peak=ADC_PEAK, acquisition=None, **overrides):
    """Register values for an SOQPSK channel with both loops closed."""
    scales = detector_scales(mode)
    targets = soqpsk_acquisition(mode, samples_per_symbol)
    targets.update(acquisition or {})
    values = loop_registers(scales["correlation"], scales["timing_slope"], samples_per_symbol, adc_peak, targets)
    values.update(
        mode=mode,
        tap_count=tap_counts(mode),
        tap_start=tap_starts(mode),
        mf_shift=scales["mf_shift"],
    )
    values.update(overrides)
    return ChannelConfig.from_dict(values)


def loop_registers(correlation, slope, samples_per_symbol, adc_peak, acquisition):
    """Front end, loop, sequencer and output fields for a detector whose decided correlation averages
    `correlation` and whose e_t grows by `slope` per symbol of late sampling."""
    sps = samples_per_symbol
    step, reciprocal = counter_registers(sps)
    targets = dict(PHASE_KP_ACQ=PHASE_KP_ACQ, PHASE_KP_TRK=PHASE_KP_TRK, TIMING_KP_ACQ=TIMING_KP_ACQ,
                   TIMING_KP_TRK=TIMING_KP_TRK, PHASE_TAKEOVER_ACQ=PHASE_TAKEOVER_ACQ, PHASE_SLOPE=PHASE_SLOPE,
                   TIMING_KI_ACQ=TIMING_KI_ACQ,
                   FREQ_AID_GAIN=FREQ_AID_GAIN, FREQ_AID_DWELL=FREQ_AID_DWELL, FREQ_DWELL=FREQ_DWELL,
                   PHASE_DWELL=PHASE_DWELL, TRACK_DWELL=TRACK_DWELL, LOCK_SHIFT=LOCK_SHIFT, LOCK_ON=LOCK_ON,
                   LOCK_OFF=LOCK_OFF, FLL_GAIN=FLL_GAIN, TIMING_LIMIT_PPM=TIMING_LIMIT_PPM,
                   FREQ_DISC_GAIN=FREQ_DISC_GAIN)
    targets.update(acquisition)
    acquisition = targets

    # One unit of mantissa * 2^-shift is the loop gain per symbol of that register.
    # Phase: C_q = |C| phi, step in 2^-32 turn, integrator added once per sample.
    phase_unit = 2 * math.pi * correlation * 2.0**16 / 2.0**32
    # Timing: e_t = slope tau, a counter kick K moves every later interpolant by K / 2^33 symbols.
    timing_unit = slope * 2.0**16 / 2.0**33
    phase_kp_acq = gain_code(acquisition["PHASE_KP_ACQ"], phase_unit)
    phase_ki_acq = gain_code(acquisition["PHASE_KP_ACQ"] / acquisition["PHASE_TAKEOVER_ACQ"], phase_unit * sps)
    phase_kp_trk = gain_code(acquisition["PHASE_KP_TRK"], phase_unit)
    phase_ki_trk = gain_code(integral_gain(acquisition["PHASE_KP_TRK"]), phase_unit * sps)
    # Frequency aid: the folded cross product of two decided correlations is |C|^2 2 pi f / 2^14 for f in
    # cycles per symbol, and the integrator is added once per sample.
    frequency_unit = 2.0**16 * correlation**2 * 2 * math.pi * sps / 2.0**46
    phase_kf_acq = gain_code(acquisition["FREQ_AID_GAIN"], frequency_unit)
    timing_kp_acq = gain_code(acquisition["TIMING_KP_ACQ"], timing_unit)
    timing_ki_acq = gain_code(acquisition["TIMING_KI_ACQ"], timing_unit * sps)
    timing_kp_trk = gain_code(acquisition["TIMING_KP_TRK"], timing_unit)
    timing_ki_trk = gain_code(integral_gain(acquisition["TIMING_KP_TRK"]), timing_unit * sps)

    # Frequency discriminator: D is 2^18 f at unit slope, and a step moves F_fll once per sample
    freq_disc = gain_code(acquisition["FREQ_DISC_GAIN"], 4.0 * sps)

    # FLL: e_j is about A^2 * 2 pi * f for a residual f in cycles per sample
    fll_unit = AGC_REFERENCE * 2 * math.pi * 2.0**16 / 2.0**32
    fll_shift = int(round(math.log2(fll_unit / acquisition["FLL_GAIN"])))

    # AGC: d(power)/d(gain code) is about 2 * reference / gain
    gain_nominal = int(round(AGC_AMPLITUDE / adc_peak * 4096))
    agc_slope = 2 * AGC_REFERENCE / gain_nominal
    decay_shift = int(round(math.log2(agc_slope / 0.1)))

    return dict(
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
        freq_dwell=acquisition["FREQ_DWELL"],
        phase_dwell=acquisition["PHASE_DWELL"],
        freq_aid_dwell=acquisition["FREQ_AID_DWELL"],
        track_dwell=acquisition["TRACK_DWELL"],
        lock_shift=acquisition["LOCK_SHIFT"],
        lock_on_threshold=int(round(acquisition["LOCK_ON"] * correlation)),
        lock_off_threshold=int(round(acquisition["LOCK_OFF"] * correlation)),
        ebn0_window_log2=8,
        timing_limit=int(round(acquisition["TIMING_LIMIT_PPM"] * 1e-6 * step)),
        freq_disc_enable=int(acquisition["FREQ_DISC_GAIN"] > 0),
        freq_disc_mant=freq_disc[0],
        freq_disc_shift=freq_disc[1],
        phase_slope_limit=slope_limit(acquisition["PHASE_SLOPE"]),
    )


def slope_limit(carrier):
    """PHASE_SLOPE_LIMIT for a carrier in symbol rates: its turn over one slope window in 2^-32 turn."""
    return int(round(carrier * (1 << PHASE_SLOPE_LOG2) * 2**32))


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


# ARTM CPM

# The slope rule stays off in ARTM. Its detector saturates near +-pi/16 (a tracking lock-in near Kp / 32), and
# C_q carries a data-dependent part of about 0.45 of C_i even on a clean signal, so the window sum stays noisy.
# At 0.06 % and at 0.016 % of the symbol rate the rule held a lock on the right parity past the dwell of the
# parity retry, and the channel reacquired. The acquisition phase gain of 0.06 (59 degrees of margin) locks the
# parity retry from 0.1 % with the FLL frozen, where 0.08 and 0.1 ran out of dwell and 0.04 lost the right parity.
ARTM_PHASE_KP_ACQ = 0.06
ARTM_PHASE_SLOPE = 0.0
ARTM_PHASE_TAKEOVER_ACQ = 50
ARTM_PHASE_KP_TRK = 0.02
ARTM_DAMPING_TRK = 1.0
ARTM_TIMING_KP_ACQ = 0.04
ARTM_TIMING_KP_TRK = 0.005
ARTM_FLL_GAIN = 1 / 4096
ARTM_FREQ_DWELL = 600
ARTM_PHASE_DWELL = 300
ARTM_TRACK_DWELL = 128
ARTM_LOCK_SHIFT = 7
ARTM_LOCK_ON = 0.5
ARTM_LOCK_OFF = 0.38
ARTM_TRACEBACK_DEPTH = 48


@lru_cache(maxsize=None)
def artm_images():
    return fixed_artm.artm_settings()


def artm_coefficient_slots():
    return {slot: tuple(int(t) for t in taps) for slot, taps in artm_images().slots.items()}


def artm_tap_counts():
    slots = artm_images().slots
    return [len(slots[slot]) for slot in (8, 9, 10, 11)]


def _artm_decided_values(delay, amplitude=AGC_AMPLITUDE, num_symbols=400, oversample=16, seed=7):
    """Fixed-point C and e_t of a clean ARTM signal sampled `delay` symbols late, one symbol late as the loops
    take them."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, 2 * num_symbols).astype(np.int8)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, INTERPOLANTS_PER_SYMBOL * oversample)
    shift = int(round(delay * INTERPOLANTS_PER_SYMBOL * oversample))
    positions = np.arange(sent.samples.size // oversample) * oversample + shift
    inside = (positions >= 0) & (positions < sent.samples.size)
    x = np.zeros(positions.size, dtype=complex)
    x[inside] = sent.samples[positions[inside]]
    settings = fixed_artm.artm_settings(amplitude)
    records = fixed_artm.records_from_interpolants(fixed_pcmfm.quantize(x[None], amplitude), settings,
                                                   num_symbols)
    run = fixed_artm.run_artm(records, settings.energy_gain)
    steps = run.steps[8:-8]
    correlation = np.array([s.correlation[0] for s in steps], dtype=float)
    timing = np.array([s.timing_error[0] for s in steps], dtype=float)
    return correlation, timing, settings


@lru_cache(maxsize=None)
def artm_scales(amplitude=AGC_AMPLITUDE):
    """Decided correlation amplitude and the slope of e_t per symbol of late sampling."""
    correlation, _, settings = _artm_decided_values(0.0, amplitude)
    step = 1 / 32
    _, late, _ = _artm_decided_values(step, amplitude)
    _, early, _ = _artm_decided_values(-step, amplitude)
    return {
        "correlation": float(np.mean(correlation[:, 0])),
        "timing_slope": float((np.mean(late) - np.mean(early)) / (2 * step)),
        "mf_shift": settings.mf_shift,
        "energy_gain": settings.energy_gain,
    }


# ARTM acquisition with the timing and parity estimate, cells and per-survivor phase (artm_acq_enable = 1)
ARTM_PSP = dict(FREQ_DWELL=600, EST_LENGTH_LOG2=9, CELL_DWELL=600, CELL_THRESHOLD=0.686, PSP_SHIFT=2,
                PSP_GEAR_SHIFT=2, PSP_GEAR_TIME=0, PSP_KF=1 / 32, PSP_SLOPE=0.0003, PHASE_DWELL=2000,
                TRACK_DWELL=64, LOCK_ON=0.72, LOCK_OFF=0.45)


def psp_slope_limit(carrier):
    """PHASE_SLOPE_LIMIT of ARTM-PSP for a carrier in symbol rates: its turn over 256 symbols in 2^-16 turn."""
    return int(round(carrier * 256 * 2**16))


def artm_config(samples_per_symbol=8, adc_peak=ADC_PEAK, artm_acq_enable=1, **overrides):
    """Register values for an ARTM CPM channel with both loops closed. artm_acq_enable = 0 gives the former
    acquisition (cross-product FLL, parity retry, phase loop) with its settings."""
    if not artm_acq_enable:
        return _artm_config_former(samples_per_symbol, adc_peak, **overrides)
    scales = artm_scales()
    correlation = scales["correlation"]
    psp = ARTM_PSP
    kf = gain_code(psp["PSP_KF"], samples_per_symbol)
    values = dict(
        artm_acq_enable=1,
        artm_est_length_log2=psp["EST_LENGTH_LOG2"],
        freq_dwell=psp["FREQ_DWELL"],
        cell_dwell=psp["CELL_DWELL"],
        cell_threshold=int(round(psp["CELL_THRESHOLD"] * correlation)),
        psp_shift=psp["PSP_SHIFT"],
        psp_gear_shift=psp["PSP_GEAR_SHIFT"],
        psp_gear_time=psp["PSP_GEAR_TIME"],
        phase_kf_acq_mant=kf[0],
        phase_kf_acq_shift=kf[1],
        phase_kp_acq_mant=0,
        phase_kp_acq_shift=0,
        phase_ki_acq_mant=0,
        phase_ki_acq_shift=0,
        phase_slope_limit=psp_slope_limit(psp["PSP_SLOPE"]),
        phase_dwell=psp["PHASE_DWELL"],
        track_dwell=psp["TRACK_DWELL"],
        lock_on_threshold=int(round(psp["LOCK_ON"] * correlation)),
        lock_off_threshold=int(round(psp["LOCK_OFF"] * correlation)),
    )
    values.update(overrides)
    return _artm_config_former(samples_per_symbol, adc_peak, **values)


def _artm_config_former(samples_per_symbol=8, adc_peak=ADC_PEAK, **overrides):
    scales = artm_scales()
    correlation = scales["correlation"]
    sps = samples_per_symbol
    values = soqpsk_config(MODE_SOQPSK_MIL, sps, adc_peak).as_dict()

    phase_unit = 2 * math.pi * correlation * 2.0**16 / 2.0**32
    timing_unit = scales["timing_slope"] * 2.0**16 / 2.0**33
    gains = {
        "phase_kp_acq": gain_code(ARTM_PHASE_KP_ACQ, phase_unit),
        "phase_ki_acq": gain_code(ARTM_PHASE_KP_ACQ / ARTM_PHASE_TAKEOVER_ACQ, phase_unit * sps),
        "phase_kf_acq": (0, 0),
        "phase_kp_trk": gain_code(ARTM_PHASE_KP_TRK, phase_unit),
        "phase_ki_trk": gain_code(integral_gain(ARTM_PHASE_KP_TRK, ARTM_DAMPING_TRK), phase_unit * sps),
        "timing_kp_acq": gain_code(ARTM_TIMING_KP_ACQ, timing_unit),
        "timing_ki_acq": (0, 0),
        "timing_kp_trk": gain_code(ARTM_TIMING_KP_TRK, timing_unit),
        "timing_ki_trk": gain_code(integral_gain(ARTM_TIMING_KP_TRK), timing_unit * sps),
    }
    for name, (mantissa, shift) in gains.items():
        values[f"{name}_mant"] = mantissa
        values[f"{name}_shift"] = shift

    fll_unit = AGC_REFERENCE * 2 * math.pi * 2.0**16 / 2.0**32
    values.update(
        mode=MODE_ARTM,
        fll_shift=int(round(math.log2(fll_unit / ARTM_FLL_GAIN))),
        tap_count=artm_tap_counts(),
        tap_start=[0, 0, 0, 0],
        mf_shift=scales["mf_shift"],
        artm_energy_gain=scales["energy_gain"],
        traceback_depth=ARTM_TRACEBACK_DEPTH,
        margin_shift=max(0, int(round(math.log2(correlation))) - 2),
        freq_dwell=ARTM_FREQ_DWELL,
        phase_dwell=ARTM_PHASE_DWELL,
        freq_aid_dwell=0,
        track_dwell=ARTM_TRACK_DWELL,
        lock_shift=ARTM_LOCK_SHIFT,
        lock_on_threshold=int(round(ARTM_LOCK_ON * correlation)),
        lock_off_threshold=int(round(ARTM_LOCK_OFF * correlation)),
        timing_limit=0,
        phase_slope_limit=slope_limit(ARTM_PHASE_SLOPE),
    )
    values.update(overrides)
    return ChannelConfig.from_dict(values)


def artm_coefficient_image(modes=(MODE_SOQPSK_MIL, MODE_SOQPSK_TG)):
    """RAM image with the SOQPSK slots and both ARTM parity sets."""
    slots = coefficient_slots(modes)
    slots.update(artm_coefficient_slots())
    return build_image(slots)


# PCM/FM

# At 20 Msym/s the MF bank has too few products per symbol for two 32-tap windows, so software writes the
# centre 24 taps of the SRC filter and the centre 20 of its early-late pulse. A window off centre would bias
# the timing error.
PCMFM_FULL_WINDOWS = (32, 32)
PCMFM_SHORT_WINDOWS = (24, 20)
PCMFM_SLOTS = (6, 7)

# PCM/FM acquisition. A held lock at 7.5 dB, the Eb/N0 of BER 1e-4, keeps M near 0.63 of the decided
# correlation, so LOCK_ON sits at 0.5 with a 256-symbol lock filter. TRACK could then begin before the phase
# integrator has pulled in, and a tracking phase gain of 0.01 let the phase slip there, so it runs at 0.02 and
# the slope rule holds TRACK back as in SOQPSK. The phase loop acquires at 0.15 (69 degrees of margin), where
# with the aid it pulls in 4 % of the symbol rate at 12 dB.
PCMFM_ACQUISITION = dict(FREQ_AID_GAIN=0.015, FREQ_AID_DWELL=250, FREQ_DWELL=300, PHASE_DWELL=650, LOCK_ON=0.5,
                         LOCK_SHIFT=8, PHASE_KP_ACQ=0.15, PHASE_TAKEOVER_ACQ=50, PHASE_SLOPE=0.001,
                         PHASE_KP_TRK=0.02)


@dataclass(frozen=True)
class PcmfmFilters:
    src: object
    slots: dict
    tap_count: tuple
    tap_start: tuple
    tap_scale: float
    mf_shift: int


@lru_cache(maxsize=None)
def pcmfm_filters(short=False):
    """SRC and early-late windows in slots 6 and 7. The design filter of a short window is the window itself,
    so the tables match the records the channel computes."""
    full = pcmfm.src_filter()
    images, scale = pcmfm.coefficient_images(full)
    counts = PCMFM_SHORT_WINDOWS if short else PCMFM_FULL_WINDOWS
    offsets = [(taps.size - count) // 2 for taps, count in zip((full.taps, full.early_late), counts)]
    slots = {slot: tuple(int(t) for t in images[slot][offset : offset + count])
             for slot, offset, count in zip(PCMFM_SLOTS, offsets, counts)}
    starts = tuple(full.start + offset for offset in offsets)
    src = pcmfm.SrcFilter(full.samples_per_symbol, full.rolloff, full.taps[offsets[0] : offsets[0] + counts[0]],
                          full.early_late[offsets[1] : offsets[1] + counts[1]], starts[0])
    mf_shift = fixed_pcmfm.mf_shift_for(np.array(slots[6]))
    return PcmfmFilters(src, slots, counts, starts, float(scale), mf_shift)


def pcmfm_coefficient_slots(short=False):
    return dict(pcmfm_filters(short).slots)


def pcmfm_coefficient_image(short=False, with_soqpsk=True):
    slots = coefficient_slots() if with_soqpsk else {}
    slots.update(pcmfm_coefficient_slots(short))
    return build_image(slots)


@lru_cache(maxsize=None)
def pcmfm_tables(index, short=False):
    return pcmfm.design_tables(index, pcmfm_filters(short).src)


@lru_cache(maxsize=None)
def pcmfm_detector_registers(index=waveforms.PCM_FM_NOMINAL_INDEX, short=False, amplitude=AGC_AMPLITUDE):
    filters = pcmfm_filters(short)
    record_gain = amplitude * filters.tap_scale / 2**filters.mf_shift
    return fixed_pcmfm.pcmfm_registers(pcmfm_tables(index, short), record_gain)


def pcmfm_fields(index=waveforms.PCM_FM_NOMINAL_INDEX, short=False, amplitude=AGC_AMPLITUDE):
    registers = pcmfm_detector_registers(index, short, amplitude)
    return dict(
        pcmfm_feed_forward=[int(v) for v in registers.feed_forward],
        pcmfm_expected=[[int(v) for v in pair] for pair in registers.expected],
        pcmfm_energy=[int(v) for v in registers.energy],
        pcmfm_phase_step=int(registers.phase_step),
    )


def _pcmfm_decided_values(index, short, delay, num_symbols=600, oversample=16, seed=7):
    """C and e_t of the bit-exact detector on a clean signal sampled `delay` symbols late."""
    filters = pcmfm_filters(short)
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, num_symbols).astype(np.int8)
    sps = INTERPOLANTS_PER_SYMBOL * oversample
    sent = waveforms.transmit(waveforms.PCM_FM, bits, sps, index=index).samples
    shift = int(round(delay * sps))
    positions = np.arange(sent.size // oversample) * oversample + shift
    inside = (positions >= 0) & (positions < sent.size)
    x = np.zeros(positions.size, dtype=complex)
    x[inside] = sent[positions[inside]]
    interpolants = fixed_pcmfm.quantize(x[None], AGC_AMPLITUDE)
    count = num_symbols - 12
    y = fixed_pcmfm.matched_filter(interpolants, filters.slots[6], filters.tap_start[0], filters.mf_shift, count)
    y_el = fixed_pcmfm.matched_filter(interpolants, filters.slots[7], filters.tap_start[1], filters.mf_shift,
                                      count)
    run = fixed_pcmfm.run_pcmfm(y, y_el, pcmfm_detector_registers(index, short))
    steps = run.steps[32:]
    correlation = np.array([step.correlation[0] for step in steps], dtype=float)
    timing = np.array([step.timing_error[0] for step in steps], dtype=float)
    return correlation[:, 0] + 1j * correlation[:, 1], timing


@lru_cache(maxsize=None)
def pcmfm_scales(index=waveforms.PCM_FM_NOMINAL_INDEX, short=False):
    correlations, _ = _pcmfm_decided_values(index, short, 0.0)
    step = 1 / 32
    _, late = _pcmfm_decided_values(index, short, step)
    _, early = _pcmfm_decided_values(index, short, -step)
    return {
        "correlation": float(np.mean(correlations.real)),
        "timing_slope": float((np.mean(late) - np.mean(early)) / (2 * step)),
        "mf_shift": pcmfm_filters(short).mf_shift,
    }


def pcmfm_config(index=waveforms.PCM_FM_NOMINAL_INDEX, samples_per_symbol=4, short=None, adc_peak=ADC_PEAK,
                 acquisition=None, **overrides):
    """Register values for a PCM/FM channel with both loops closed. The short windows are the default at 4
    samples per symbol (20 Msym/s), the full ones at lower rates."""
    if short is None:
        short = samples_per_symbol <= 4
    scales = pcmfm_scales(index, short)
    targets = dict(PCMFM_ACQUISITION)
    if acquisition:
        targets.update(acquisition)
    filters = pcmfm_filters(short)
    values = loop_registers(scales["correlation"], scales["timing_slope"], samples_per_symbol, adc_peak, targets)
    values.update(
        mode=MODE_PCMFM,
        tap_count=[filters.tap_count[0], 0, 0, filters.tap_count[1]],
        tap_start=[filters.tap_start[0], 0, 0, filters.tap_start[1]],
        mf_shift=filters.mf_shift,
        **pcmfm_fields(index, short),
    )
    values.update(overrides)
    return ChannelConfig.from_dict(values)
