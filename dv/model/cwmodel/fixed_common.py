"""Integer helpers, constants and the channel configuration of the fixed-point model."""

import math
import numbers
from dataclasses import dataclass, field, fields, replace

# cw_pkg constants
SAMPLE_SPACING = 5
INFLIGHT_MAX = 3
FEEDBACK_GAP = 6
FLL_DELAY = 4
AGC_DELAY = 4

SAMPLE_WIDTH = 12
INDEX_WIDTH = 16
SYMBOL_WIDTH = 16
NCO_WIDTH = 32
MU_MAX = (1 << 16) - 1
MF_WIDTH = 16
HYP_WIDTH = 18
PM_WIDTH = 24
CLASS_FLOOR = 1 << 18
PHASE_WIDTH = 16
MARGIN_MAX = 15
LOCK_WIDTH = 21
FREQ_OPERAND_SHIFT = 4
FREQ_ERROR_SHIFT = 6
FREQ_ERROR_WIDTH = 20
BLOCK_LENGTH = 8
MAX_TAPS = 32
# Both ARTM parity sets share the 128-tap cache
ARTM_TAPS_MAX = 16
TAP_WINDOW_MAX = 34
COEF_SLOTS = 16
COEF_DEPTH = 256
WORDS_PER_SLOT = MAX_TAPS // 2
OUT_FIFO_DEPTH = 128
DWELL_MAX = (1 << 16) - 1
THETA_WIDTH = 32
THETA_DELAY = 3
PHASE_SLOPE_LOG2 = 6

# ARTM acquisition: timing and parity estimate, cells and per-survivor phase
ARTM_EST_WIDTH = 16
ARTM_EST_SQUARE_SHIFT = 14
ARTM_EST_SUM_WIDTH = 32
ARTM_CELLS = 4
PSP_STEP_WIDTH = 12
PSP_RATE_MAX = 31
PSP_SLOPE_LOG2 = 8
PSP_SLOPE_SUM_WIDTH = 24
PSP_DWELL_EXTENSION = 512

COUNTER_ONE = 1 << 31
COUNTER_STEP_MIN = 11 << 26
COUNTER_STEP_MAX = 3 << 30

# cw_mode_e
MODE_SOQPSK_MIL = 0
MODE_SOQPSK_TG = 1
MODE_PCMFM = 2
MODE_ARTM = 3

# Loop delay L per mode, in symbols
LOOP_DELAYS = {
    MODE_SOQPSK_MIL: 8,
    MODE_SOQPSK_TG: 10,
    MODE_PCMFM: 12,
    MODE_ARTM: 8,
}
LOOP_DELAY_MAX = max(LOOP_DELAYS.values())


def loop_delay(mode):
    return LOOP_DELAYS[mode]


def artm_psp(config):
    """An ARTM epoch with the timing and parity estimate, the cells and per-survivor phase."""
    return config.mode == MODE_ARTM and bool(config.artm_acq_enable)


# cw_seq_state_e
SEQ_IDLE = 0
SEQ_FREQ_ACQ = 1
SEQ_PHASE_ACQ = 2
SEQ_TRACK = 3
SEQ_LOCKED = 4
SEQ_NAMES = {
    SEQ_IDLE: "IDLE",
    SEQ_FREQ_ACQ: "FREQ_ACQ",
    SEQ_PHASE_ACQ: "PHASE_ACQ",
    SEQ_TRACK: "TRACK",
    SEQ_LOCKED: "LOCKED",
}

# Pulse slots per mode: y[0], y[1], y[2], y_el (None for an unused pulse)
MODE_SLOTS = {
    MODE_SOQPSK_MIL: (0, 1, None, 2),
    MODE_SOQPSK_TG: (3, 4, None, 5),
    MODE_PCMFM: (6, None, None, 7),
}
ARTM_SLOTS = ((8, 9, 10, 11), (12, 13, 14, 15))


def sat(x, width):
    top = 1 << (width - 1)
    if x >= top:
        return top - 1
    if x < -top:
        return -top
    return x


def wrap(x, width):
    return x & ((1 << width) - 1)


def wrap_signed(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


def rsh(x, shift):
    if shift <= 0:
        return x
    return (x + (1 << (shift - 1))) >> shift


def clamp(x, low, high):
    return low if x < low else high if x > high else x


def to_signed(x, width):
    return wrap_signed(x, width)


# Sine table, quarter wave with half-step offset

SINE_AMPLITUDE = 16383
SINE_TABLE = tuple(int(round(SINE_AMPLITUDE * math.sin(2 * math.pi * (a + 0.5) / 1024))) for a in range(256))


def nco_cos_sin(phase):
    """cos and sin of the 32-bit phase word from the 256-entry quarter table."""
    p = (phase >> 22) & 0x3FF
    quadrant = p >> 8
    a = p & 0xFF
    low = SINE_TABLE[a]
    high = SINE_TABLE[255 - a]
    if quadrant == 0:
        return high, low
    if quadrant == 1:
        return -low, high
    if quadrant == 2:
        return -high, -low
    return low, -high


# Channel configuration (cw_chan_cfg_t)


@dataclass
class ChannelConfig:
    mode: int = MODE_SOQPSK_MIL
    dc_shift: int = 0
    agc_enable: int = 0
    agc_gain_init: int = 4096
    agc_gain_min: int = 0
    agc_gain_max: int = 0xFFFF
    agc_reference: int = 0
    agc_window_log2: int = 0
    agc_attack_shift: int = 0
    agc_decay_shift: int = 0
    agc_track_subsample_log2: int = 0
    nco_frequency_init: int = 0
    fll_shift: int = 0
    counter_step: int = COUNTER_ONE
    counter_reciprocal: int = 1 << 14
    parity_offset: int = 0
    tap_count: list = field(default_factory=lambda: [0, 0, 0, 0])
    tap_start: list = field(default_factory=lambda: [0, 0, 0, 0])
    mf_shift: int = 0
    traceback_depth: int = 32
    margin_shift: int = 0
    phase_kp_acq_mant: int = 0
    phase_kp_acq_shift: int = 0
    phase_ki_acq_mant: int = 0
    phase_ki_acq_shift: int = 0
    phase_kf_acq_mant: int = 0
    phase_kf_acq_shift: int = 0
    phase_kp_trk_mant: int = 0
    phase_kp_trk_shift: int = 0
    phase_ki_trk_mant: int = 0
    phase_ki_trk_shift: int = 0
    timing_kp_acq_mant: int = 0
    timing_kp_acq_shift: int = 0
    timing_ki_acq_mant: int = 0
    timing_ki_acq_shift: int = 0
    timing_kp_trk_mant: int = 0
    timing_kp_trk_shift: int = 0
    timing_ki_trk_mant: int = 0
    timing_ki_trk_shift: int = 0
    freq_dwell: int = 0
    phase_dwell: int = 0
    freq_aid_dwell: int = 0
    track_dwell: int = 0
    lock_shift: int = 0
    lock_on_threshold: int = 0
    lock_off_threshold: int = 0
    ebn0_window_log2: int = 0
    artm_energy_gain: int = 0
    pcmfm_feed_forward: list = field(default_factory=lambda: [0] * 7)
    pcmfm_expected: list = field(default_factory=lambda: [[0, 0] for _ in range(8)])
    pcmfm_energy: list = field(default_factory=lambda: [0] * 8)
    pcmfm_phase_step: int = 0
    timing_limit: int = 0
    freq_disc_enable: int = 0
    freq_disc_mant: int = 0
    freq_disc_shift: int = 0
    phase_slope_limit: int = 0
    artm_acq_enable: int = 0
    artm_est_length_log2: int = 0
    psp_shift: int = 0
    psp_gear_shift: int = 0
    cell_dwell: int = 0
    psp_gear_time: int = 0
    cell_threshold: int = 0

    @classmethod
    def from_dict(cls, values):
        known = {f.name for f in fields(cls)}
        unknown = set(values) - known
        if unknown:
            raise KeyError(f"unknown configuration fields {sorted(unknown)}")
        return cls(**values)

    def as_dict(self):
        values = {f.name: getattr(self, f.name) for f in fields(self)}
        for name in LIST_FIELDS:
            values[name] = _copy_list(values[name])
        return values

    def copy(self, **changes):
        changed = replace(self, **changes)
        for name in LIST_FIELDS:
            if name not in changes:
                setattr(changed, name, _copy_list(getattr(self, name)))
        return changed


LIST_FIELDS = ("tap_count", "tap_start", "pcmfm_feed_forward", "pcmfm_expected", "pcmfm_energy")


def _copy_list(values):
    return [list(v) if isinstance(v, (list, tuple)) else v for v in values]


FLUSHING_FIELDS = ("mode", "counter_step", "counter_reciprocal", "tap_count", "tap_start", "mf_shift",
                   "traceback_depth", "parity_offset", "artm_acq_enable")
RESTART_FIELDS = ("mode", "counter_step", "counter_reciprocal", "artm_acq_enable")


def as_config(config):
    if isinstance(config, ChannelConfig):
        return config
    return ChannelConfig.from_dict(dict(config))


def is_flushing_change(old, new):
    return any(getattr(old, name) != getattr(new, name) for name in FLUSHING_FIELDS)


def is_restart_change(old, new):
    return any(getattr(old, name) != getattr(new, name) for name in RESTART_FIELDS)


# Coefficient RAM image


def pack_slot(taps):
    """16 words for one slot, tap 2w in bits 15:0 and tap 2w+1 in bits 31:16."""
    taps = [int(t) for t in taps]
    if len(taps) > MAX_TAPS:
        raise ValueError("a slot holds at most 32 taps")
    taps = taps + [0] * (MAX_TAPS - len(taps))
    words = []
    for w in range(WORDS_PER_SLOT):
        low, high = taps[2 * w], taps[2 * w + 1]
        for tap in (low, high):
            if not -32768 <= tap <= 32767:
                raise ValueError(f"tap {tap} does not fit 16 bits")
        words.append((low & 0xFFFF) | ((high & 0xFFFF) << 16))
    return words


def unpack_slot(image, slot):
    taps = []
    for word in image[WORDS_PER_SLOT * slot : WORDS_PER_SLOT * (slot + 1)]:
        taps.append(wrap_signed(word & 0xFFFF, 16))
        taps.append(wrap_signed((word >> 16) & 0xFFFF, 16))
    return taps


def build_image(slots):
    """256-word RAM image from {slot: taps}, unused slots zero."""
    image = [0] * COEF_DEPTH
    for slot, taps in slots.items():
        image[WORDS_PER_SLOT * slot : WORDS_PER_SLOT * (slot + 1)] = pack_slot(taps)
    return image


# Input words


def unpack_axis_word(word):
    return wrap_signed(word & 0xFFF, 12), wrap_signed((word >> 16) & 0xFFF, 12)


def pack_axis_word(i, q):
    return (i & 0xFFF) | ((q & 0xFFF) << 16)


def as_sample_pairs(samples):
    """(i, q) integer pairs from complex values, pairs or 28-bit s_axis words."""
    pairs = []
    for sample in samples:
        if isinstance(sample, numbers.Integral):
            i, q = unpack_axis_word(int(sample))
        elif isinstance(sample, (tuple, list)):
            i, q = int(sample[0]), int(sample[1])
        else:
            i, q = int(round(sample.real)), int(round(sample.imag))
        if not (-2048 <= i <= 2047 and -2048 <= q <= 2047):
            raise ValueError(f"sample ({i}, {q}) is outside 12 bits")
        pairs.append((i, q))
    return pairs
