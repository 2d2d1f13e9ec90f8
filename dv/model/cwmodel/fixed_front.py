"""Sample-rate units of the fixed-point channel: DC remover, AGC, NCO with FLL, interpolator."""

from collections import deque

from .fixed_common import (
    AGC_DELAY,
    COUNTER_ONE,
    COUNTER_STEP_MAX,
    COUNTER_STEP_MIN,
    FLL_DELAY,
    MODE_SOQPSK_MIL,
    MODE_SOQPSK_TG,
    MU_MAX,
    clamp,
    nco_cos_sin,
    rsh,
    sat,
    to_signed,
    wrap,
)

SAMPLE_MAX = 2047
SAMPLE_MIN = -2048
FARROW_SIXTH = 10923



def agc_clamp(gain, gain_min, gain_max):
    """The minimum first and then the maximum, so the maximum wins when the two cross."""
    return min(max(gain, gain_min), gain_max)


class DcRemover:
    def __init__(self):
        self.accumulator = [0, 0]

    def process(self, x, shift):
        if shift == 0:
            self.accumulator = [0, 0]
            return x
        out = []
        for k in (0, 1):
            d = self.accumulator[k]
            out.append(sat(x[k] - (d >> 16), 12))
            self.accumulator[k] = d + (((x[k] << 16) - d) >> shift)
        return tuple(out)


class Agc:
    def __init__(self, config):
        self.gain = config.agc_gain_init
        self.gain_in_use = config.agc_gain_init
        self.pending = deque()
        self.power = 0
        self.subsample = 0
        self.window_valid = True
        self.saturations = 0
        self.updates = []

    def process(self, j, x, config, subsample_active, epoch_switch=False):
        while self.pending and self.pending[0][0] <= j:
            self.gain_in_use = self.pending.popleft()[1]

        if not config.agc_enable:
            self.gain = self.gain_in_use = config.agc_gain_init
            self.pending.clear()
            self.power = 0
            self.window_valid = False
        gain = self.gain_in_use

        yi = sat(rsh(x[0] * gain, 12), 12)
        yq = sat(rsh(x[1] * gain, 12), 12)
        if yi in (SAMPLE_MIN, SAMPLE_MAX) or yq in (SAMPLE_MIN, SAMPLE_MAX):
            self.saturations += 1
        if not config.agc_enable:
            return (yi, yq)

        # power detector
        window_log2 = config.agc_window_log2
        position = j & ((1 << window_log2) - 1)
        if position == 0:
            self.subsample = min(config.agc_track_subsample_log2, window_log2) if subsample_active else 0
            self.power = 0
            self.window_valid = True
        elif epoch_switch:
            self.window_valid = False
        if j & ((1 << self.subsample) - 1) == 0:
            self.power += yi * yi + yq * yq
        if position == (1 << window_log2) - 1 and self.window_valid:
            average = self.power >> (window_log2 - self.subsample)
            error = config.agc_reference - average
            shift = config.agc_attack_shift if error < 0 else config.agc_decay_shift
            self.gain = agc_clamp(self.gain + (error >> shift), config.agc_gain_min, config.agc_gain_max)
            self.pending.append((j + 1 + AGC_DELAY, self.gain))
            self.updates.append((j, average, self.gain))
        return (yi, yq)


class FrequencyAcquisition:
    """NCO, derotator and cross-product FLL."""

    def __init__(self, config):
        self.phase = 0
        self.fll_start = to_signed(config.nco_frequency_init, 32)
        self.fll = self.fll_start
        self.fll_in_use = self.fll_start
        self.fll_history = deque(maxlen=FLL_DELAY)
        self.previous = (0, 0)
        self.phase_integrator = 0
        self.fll_enable = True

    def process(self, x, config, fll_step=0):
        fll_in_use = self.fll_history[0] if len(self.fll_history) == FLL_DELAY else self.fll_start
        self.fll_in_use = fll_in_use
        frequency = sat(fll_in_use + self.phase_integrator, 32)

        # derotator
        phase = self.phase
        cos, sin = nco_cos_sin(phase)
        yi = sat(rsh(x[0] * cos + x[1] * sin, 14), 12)
        yq = sat(rsh(x[1] * cos - x[0] * sin, 14), 12)
        self.phase = wrap(phase + frequency, 32)

        # cross-product FLL, replaced by the frequency discriminator where that runs
        error = yq * self.previous[0] - yi * self.previous[1]
        discriminator = config.mode in (MODE_SOQPSK_MIL, MODE_SOQPSK_TG) and config.freq_disc_enable
        if self.fll_enable and not discriminator:
            self.fll = sat(self.fll + ((error << 16) >> config.fll_shift), 32)
        self.fll = sat(self.fll + fll_step, 32)
        self.fll_history.append(self.fll)
        self.previous = (yi, yq)
        return (yi, yq), phase, frequency


def farrow(a, c0, c1, c2, mu):
    v3 = -a + 3 * c0 - 3 * c1 + c2
    v2 = 3 * a - 6 * c0 + 3 * c1
    v1 = -2 * a - 3 * c0 + 6 * c1 - c2
    v0 = 6 * c0
    t2 = v2 + rsh(v3 * mu, 16)
    t1 = v1 + rsh(t2 * mu, 16)
    t0 = v0 + rsh(t1 * mu, 16)
    return sat(rsh(t0 * FARROW_SIXTH, 16), 12)


class InterpolatorCounter:
    """Modulo-1 decrementing counter, one decision per basepoint."""

    def __init__(self):
        self.eta = 0
        self.timing_integrator = 0

    def step(self, config, kick):
        """Returns the list of mu values for this basepoint."""
        step = clamp(config.counter_step + self.timing_integrator + kick, COUNTER_STEP_MIN, COUNTER_STEP_MAX)
        eta = self.eta
        d = eta - step
        reciprocal = config.counter_reciprocal
        if d >= 0:
            self.eta = d
            return step, ()
        if d >= -COUNTER_ONE:
            self.eta = d + COUNTER_ONE
            return step, (min((eta * reciprocal) >> 29, MU_MAX),)
        self.eta = d + 2 * COUNTER_ONE
        return step, (
            min((eta * reciprocal) >> 29, MU_MAX),
            min(((eta + COUNTER_ONE) * reciprocal) >> 29, MU_MAX),
        )
