"""Bit-exact model of the sample-rate front end: DC remover, AGC, NCO, derotator and FLL."""

import math
from dataclasses import dataclass
from typing import Optional

from cwmodel.fixed_front import agc_clamp

SAMPLE_BITS = 12
INDEX_BITS = 16
NCO_BITS = 32
DC_FRACTION = 16
GAIN_FRACTION = 12
ROTATION_FRACTION = 14
FLL_FRACTION = 16
AGC_DELAY = 4
FLL_DELAY = 4
FEEDBACK_GAP = 6
# Loop delay in symbols of SOQPSK-MIL, SOQPSK-TG, PCM/FM and ARTM
LOOP_DELAYS = (8, 10, 12, 8)
LOOP_DELAY = LOOP_DELAYS[0]
MODE_ARTM = 3

SINE_TABLE = [
    math.floor(16383 * math.sin(2 * math.pi * (a + 0.5) / 1024) + 0.5) for a in range(256)
]


def saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def wrap(value, bits):
    return value & ((1 << bits) - 1)


def to_signed(value, bits):
    value = wrap(value, bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def is_full_scale(value):
    return value in (-(1 << (SAMPLE_BITS - 1)), (1 << (SAMPLE_BITS - 1)) - 1)


@dataclass(frozen=True)
class FrontConfig:
    dc_shift: int = 0
    agc_enable: bool = False
    agc_gain_init: int = 4096
    agc_gain_min: int = 0
    agc_gain_max: int = 65535
    agc_reference: int = 0
    agc_window_log2: int = 4
    agc_attack_shift: int = 2
    agc_decay_shift: int = 4
    agc_track_subsample_log2: int = 0
    nco_frequency_init: int = 0
    fll_shift: int = 16
    mode: int = 0
    freq_disc_enable: bool = False


@dataclass(frozen=True)
class LoopEvent:
    count: int
    nco_frequency: int = 0
    counter_step: int = 0
    counter_kick: int = 0
    fll_step: int = 0
    fll_enable: bool = True
    agc_subsample: bool = False
    flush: bool = False
    parity_flip: bool = False
    slip: int = 0


@dataclass(frozen=True)
class SampleEvent:
    correction: Optional[LoopEvent] = None
    epoch_switch: bool = False


@dataclass
class FrontResult:
    dc: tuple
    input_saturated: bool
    agc: tuple
    agc_saturated: bool
    gain: int
    freq: tuple
    fll_frequency: int


class DcRemover:
    def __init__(self):
        self.accumulator = [0, 0]

    def process(self, sample, config):
        output = []
        for component, x in enumerate(sample):
            shift = config.dc_shift
            if shift == 0:
                self.accumulator[component] = 0
                output.append(x)
                continue
            d = self.accumulator[component]
            output.append(saturate(x - (d >> DC_FRACTION), SAMPLE_BITS))
            d = d + (((x << DC_FRACTION) - d) >> shift)
            assert -(1 << 28) <= d < (1 << 28)
            self.accumulator[component] = d
        return tuple(output)


class Agc:
    """Gain rules beyond the numerics text, as built: the gain is agc_gain_init for every sample with
    agc_enable clear and for the first enabled sample after reset or after a disabled one (a restart), and
    the gain chain restarts from that value. A window is evaluated only if no epoch switch fell after its
    first sample."""

    def __init__(self):
        self.subsample = False
        self.previous_enable = False
        self.gain = None
        self.pending = []
        self.measuring = False
        self.subsample_shift = 0
        self.power_sum = 0
        self.chain = 0

    def process(self, index, sample, config, event):
        if event.correction is not None:
            self.subsample = event.correction.agc_subsample
        enable = config.agc_enable
        restart = enable and not self.previous_enable
        self.previous_enable = enable
        if restart:
            assert not self.pending
            self.chain = config.agc_gain_init

        # Gain in effect
        due = None
        if self.pending and self.pending[0][0] == index:
            due = self.pending.pop(0)
        if not enable or restart:
            self.gain = config.agc_gain_init
        elif due is not None:
            self.gain = due[1]
        gain = self.gain
        output = tuple(saturate(round_shift(x * gain, GAIN_FRACTION), SAMPLE_BITS) for x in sample)

        # Window and subsampling
        window_log2 = config.agc_window_log2
        window_length = 1 << window_log2
        position = index % window_length
        if not enable:
            self.measuring = False
        elif position == 0:
            self.measuring = True
            limit = min(config.agc_track_subsample_log2, window_log2)
            self.subsample_shift = limit if self.subsample else 0
        elif event.epoch_switch:
            self.measuring = False
        add = self.measuring and index % (1 << self.subsample_shift) == 0
        last = self.measuring and position == window_length - 1
        if add:
            power = output[0] ** 2 + output[1] ** 2
            self.power_sum = power if position == 0 else self.power_sum + power

        if last:
            average = self.power_sum >> (window_log2 - self.subsample_shift)
            error = config.agc_reference - average
            shift = config.agc_attack_shift if error < 0 else config.agc_decay_shift
            value = agc_clamp(self.chain + (error >> shift), config.agc_gain_min, config.agc_gain_max)
            self.chain = value
            self.pending.append((index + AGC_DELAY + 1, value))
        return output, gain


def cos_sin(phase):
    address = phase >> 22
    quadrant = address >> 8
    a = address & 0xFF
    rising = SINE_TABLE[a]
    falling = SINE_TABLE[255 - a]
    return [
        (falling, rising),
        (-rising, falling),
        (-falling, -rising),
        (rising, -falling),
    ][quadrant]


class FrequencyAcquisition:
    def __init__(self, config):
        self.phase = 0
        self.fll = config.nco_frequency_init
        self.phase_integral = 0
        self.fll_enable = True
        self.previous = (0, 0)
        self.pending = {}

    def process(self, index, sample, config, event):
        # Cross-product update of sample index - 4, then the discriminator step that rode on that sample
        if index in self.pending:
            update, disc_step = self.pending.pop(index)
            self.fll = saturate(self.fll + update, NCO_BITS)
            self.fll = saturate(self.fll + disc_step, NCO_BITS)
        disc_step = 0
        if event.correction is not None:
            self.phase_integral = event.correction.nco_frequency
            self.fll_enable = event.correction.fll_enable
            disc_step = event.correction.fll_step
        fll_frequency = self.fll

        # Derotation by the phase of this sample
        cosine, sine = cos_sin(self.phase)
        x_i, x_q = sample
        y_i = saturate(round_shift(x_i * cosine + x_q * sine, ROTATION_FRACTION), SAMPLE_BITS)
        y_q = saturate(round_shift(x_q * cosine - x_i * sine, ROTATION_FRACTION), SAMPLE_BITS)

        frequency = saturate(fll_frequency + self.phase_integral, NCO_BITS)
        self.phase = wrap(self.phase + frequency, NCO_BITS)

        # Cross-product FLL and discriminator step, visible to the NCO four samples later. The update is 0
        # where the discriminator runs, and the step counts whether the FLL runs or not.
        discriminator = config.mode in (0, 1) and config.freq_disc_enable
        update = 0
        if self.fll_enable and not discriminator:
            error = y_q * self.previous[0] - y_i * self.previous[1]
            update = (error << FLL_FRACTION) >> config.fll_shift
        if update or disc_step:
            self.pending[index + FLL_DELAY] = (update, disc_step)
        self.previous = (y_i, y_q)
        return (y_i, y_q), fll_frequency


def run_front(samples, events, configs):
    """Expected outputs of every stage for samples 0 .. len(samples) - 1 in release order."""
    dc_remover = DcRemover()
    agc = Agc()
    frequency_acquisition = FrequencyAcquisition(configs[0])
    results = []
    for index, (sample, event, config) in enumerate(zip(samples, events, configs)):
        dc = dc_remover.process(sample, config)
        agc_output, gain = agc.process(index, dc, config, event)
        freq_output, fll_frequency = frequency_acquisition.process(index, agc_output, config, event)
        results.append(
            FrontResult(
                dc=dc,
                input_saturated=any(is_full_scale(x) for x in sample),
                agc=agc_output,
                agc_saturated=any(is_full_scale(y) for y in agc_output),
                gain=gain,
                freq=freq_output,
                fll_frequency=fll_frequency,
            )
        )
    return results
