"""Frequency discriminator of SOQPSK acquisition, bit-exact."""

import math
from dataclasses import dataclass, field

from .fixed_common import MODE_SOQPSK_MIL, MODE_SOQPSK_TG, sat, wrap, wrap_signed
from .fixed_detector import loop_gain

# cw_pkg constants
FREQ_DISC_TAPS = 4
FREQ_DISC_ITERATIONS = 14
FREQ_DISC_GUARD = 2
FREQ_DISC_CORDIC_WIDTH = 18
FREQ_DISC_QUALITY_SHIFT = 4
FREQ_DISC_FILL_SYMBOLS = 2
ANGLE_WIDTH = 16
QUARTER_TURN = 1 << (ANGLE_WIDTH - 2)
HALF_TURN = 1 << (ANGLE_WIDTH - 1)

# Arctangent of 2^-i in 2^-16 turn, rounded to nearest (no entry is a tie)
ATAN_TABLE = tuple(int(math.floor(math.atan(2.0**-i) * 2**ANGLE_WIDTH / (2 * math.pi) + 0.5))
                   for i in range(FREQ_DISC_ITERATIONS))


def stage_runs(config):
    return config.mode in (MODE_SOQPSK_MIL, MODE_SOQPSK_TG) and bool(config.freq_disc_enable)


def symbol_runs(config, fll_run):
    """Whether a symbol runs the stage, from its epoch and the FLL run flag in effect at its basepoint."""
    return stage_runs(config) and bool(fll_run)


def cordic_angle(i, q):
    """Angle of (i, q) in 2^-16 turn, wrapped to 16 bits."""
    # pre-rotation into the right half-plane
    if i < 0:
        x, y, z = -i, -q, HALF_TURN
    else:
        x, y, z = i, q, 0
    x <<= FREQ_DISC_GUARD
    y <<= FREQ_DISC_GUARD

    for k, step in enumerate(ATAN_TABLE):
        if y >= 0:
            x, y, z = x + (y >> k), y - (x >> k), z + step
        else:
            x, y, z = x - (y >> k), y + (x >> k), z - step
        assert sat(x, FREQ_DISC_CORDIC_WIDTH) == x and sat(y, FREQ_DISC_CORDIC_WIDTH) == y
    return wrap(z, ANGLE_WIDTH)


def fold(turn):
    """Folds a turn past a quarter turn back towards 0, so a value near the wrap counts for little."""
    if turn > QUARTER_TURN:
        return HALF_TURN - turn
    if turn < -QUARTER_TURN:
        return -HALF_TURN - turn
    return turn


@dataclass
class SymbolValue:
    symbol: int
    turns: tuple
    quality: tuple
    phase: int
    value: int


@dataclass
class FrequencyDiscriminator:
    """State of the stage. It sees only the interpolants of the symbols that run it, and starts cleared."""

    window: list = field(default_factory=lambda: [(0, 0)] * (FREQ_DISC_TAPS - 1))
    history: list = field(default_factory=lambda: [0] * 4)
    quality: list = field(default_factory=lambda: [0] * 4)
    turns: list = field(default_factory=lambda: [0] * 4)
    filled: int = 0

    def clear(self):
        """Start or restart: the boxcar, the angles and the quality filters go back to 0."""
        self.window = [(0, 0)] * (FREQ_DISC_TAPS - 1)
        self.history = [0] * 4
        self.quality = [0] * 4
        self.filled = 0

    def interpolant(self, k, value):
        """Takes interpolant k. Returns the SymbolValue of symbol k // 4 at its phase-3 interpolant."""
        phase = k % 4

        # prefilter
        total_i = value[0] + sum(v[0] for v in self.window)
        total_q = value[1] + sum(v[1] for v in self.window)
        self.window = [tuple(value)] + self.window[:-1]

        # turn against the same phase one symbol earlier
        angle = cordic_angle(total_i, total_q)
        self.turns[phase] = wrap_signed(4 * (angle - self.history[phase]), ANGLE_WIDTH)
        self.history[phase] = angle
        if phase != 3:
            return None

        # pick the quietest phase, then update the quality filters
        best = min(range(4), key=lambda p: (self.quality[p], p))
        quality = tuple(self.quality)

        # the first two symbols after a clear fill the boxcar and the angles, and give 0
        if self.filled < FREQ_DISC_FILL_SYMBOLS:
            self.filled += 1
            return SymbolValue(k // 4, tuple(self.turns), quality, best, 0)
        for p in range(4):
            self.quality[p] += (abs(self.turns[p]) - self.quality[p]) >> FREQ_DISC_QUALITY_SHIFT
        return SymbolValue(k // 4, tuple(self.turns), quality, best, fold(self.turns[best]))


def frequency_step(value, config):
    return loop_gain(value, config.freq_disc_mant, config.freq_disc_shift)


def discriminate(interpolants, first_index=0):
    """Per-symbol values of an interpolant stream (pairs I, Q) that starts at interpolant first_index with the
    stage just cleared and running throughout. The first two values are 0."""
    stage = FrequencyDiscriminator()
    values = []
    for offset, value in enumerate(interpolants):
        out = stage.interpolant(first_index + offset, value)
        if out is not None:
            values.append(out)
    return values


def register_value(loop_gain_per_symbol, samples_per_symbol, slope=1.0):
    """FREQ_DISC mantissa and shift for a loop gain per symbol, with the largest mantissa that fits."""
    target = loop_gain_per_symbol / (slope * samples_per_symbol * 4)
    shift = 0
    while shift < 31 and target * 2**(shift + 1) <= 255.5:
        shift += 1
    mant = int(round(target * 2**shift))
    return min(mant, 255), shift
