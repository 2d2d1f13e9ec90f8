"""Received SOQPSK, ARTM and PCM/FM signals and channel settings shared by the top-level tests and their model runs."""

from dataclasses import dataclass, field

import numpy as np

from cwmodel import acquisition, channel, waveforms
from cwmodel import fixed_channel, fixed_common, fixed_settings, lock_sweep

SAMPLES_PER_SYMBOL = 4


@dataclass
class Signal:
    bits: np.ndarray
    words: list
    samples_per_symbol: int
    impairments: dict = field(default_factory=dict)

    @property
    def pairs(self):
        return [fixed_common.unpack_axis_word(w) for w in self.words]


def soqpsk_signal(num_symbols, seed, mode=waveforms.SOQPSK_MIL, ebn0_db=None, frequency_offset=0.0,
                  rate_error_ppm=0.0, carrier_phase=None, timing_offset=None, phase_step=None,
                  samples_per_symbol=SAMPLES_PER_SYMBOL, index=None):
    """12-bit samples of a random frame (SOQPSK unless mode says otherwise). Phase and timing are drawn from
    the seed when not given. phase_step = (symbol, radians) turns the carrier from that symbol on."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, num_symbols).astype(np.int8)
    if carrier_phase is None:
        carrier_phase = float(rng.uniform(0, 2 * np.pi))
    if timing_offset is None:
        timing_offset = float(rng.uniform(0, 1))
    impairments = dict(carrier_phase=carrier_phase, frequency_offset=frequency_offset, timing_offset=timing_offset,
                       rate_error_ppm=rate_error_ppm, ebn0_db=ebn0_db)
    sent = waveforms.transmit(mode, bits, 16, index=index)
    config = channel.ChannelConfig(output_sps=samples_per_symbol, seed=seed, adc_peak=None, **impairments)
    received = channel.apply_channel(sent, config, rng).samples
    if phase_step is not None:
        symbol, radians = phase_step
        received[int(round(symbol * samples_per_symbol)) :] *= np.exp(1j * radians)
    codes, _ = channel.adc(received, fixed_settings.ADC_PEAK)
    words = [fixed_common.pack_axis_word(int(s.real), int(s.imag)) for s in codes]
    return Signal(bits, words, samples_per_symbol, impairments)


def acquisition_signal(mode, index, seed, num_symbols, ebn0_db=12.0):
    """Start `index` of make acquisition with sweep seed `seed`, cut to its first num_symbols symbols."""
    start = acquisition.draw_start(index, seed)

    # The sweep draws the frame at its full length, so we do too and cut afterwards to keep its noise
    total = acquisition.LOCK_TARGET + acquisition.HOLD_SYMBOLS + acquisition.CHUNK_SYMBOLS
    pairs = acquisition.received_words(mode, start, total, ebn0_db, seed)

    # received_words does not return the bits, so we repeat its first draw from the same generator
    bits = np.random.default_rng([seed, index, 1]).integers(0, 2, total).astype(np.int8)
    words = [fixed_common.pack_axis_word(i, q) for i, q in pairs[: num_symbols * start.samples_per_symbol]]
    impairments = dict(carrier_phase=start.carrier_phase, frequency_offset=start.frequency_offset,
                       timing_offset=start.timing_offset, rate_error_ppm=start.rate_error_ppm, ebn0_db=ebn0_db)
    return Signal(bits, words, start.samples_per_symbol, impairments)


def pcmfm_signal(num_symbols, seed, index=waveforms.PCM_FM_NOMINAL_INDEX, samples_per_symbol=SAMPLES_PER_SYMBOL,
                 **impairments):
    return soqpsk_signal(num_symbols, seed, mode=waveforms.PCM_FM, index=index,
                         samples_per_symbol=samples_per_symbol, **impairments)


def channel_config(mode=fixed_common.MODE_SOQPSK_MIL, samples_per_symbol=SAMPLES_PER_SYMBOL, **overrides):
    """Register settings of every top-level test, from the loop targets of the model package."""
    return fixed_settings.soqpsk_config(mode, samples_per_symbol, **overrides)


def quick_lock_config(mode=fixed_common.MODE_SOQPSK_MIL, samples_per_symbol=SAMPLES_PER_SYMBOL, **overrides):
    return fixed_settings.quick_lock(channel_config(mode, samples_per_symbol)).copy(**overrides)


def coefficient_image():
    return fixed_settings.coefficient_image()


def model(words, config, epochs=()):
    return fixed_channel.run_channel(words, config, coefficient_image(), epochs=epochs)


# ARTM CPM

ARTM_SAMPLES_PER_SYMBOL = 8


def artm_signal(num_symbols, seed, samples_per_symbol=ARTM_SAMPLES_PER_SYMBOL, **impairments):
    """12-bit samples of a random ARTM CPM frame, two bits per symbol (see cwmodel.lock_sweep.artm_signal)."""
    received = lock_sweep.artm_signal(num_symbols, seed, samples_per_symbol, **impairments)
    return Signal(received.bits, received.words, samples_per_symbol, received.impairments)


def artm_config(samples_per_symbol=ARTM_SAMPLES_PER_SYMBOL, **overrides):
    return fixed_settings.artm_config(samples_per_symbol, **overrides)


def artm_quick_config(samples_per_symbol=ARTM_SAMPLES_PER_SYMBOL, **overrides):
    """Frozen FLL and short dwells, for a carrier offset well below 1% of the symbol rate, with the former ARTM
    acquisition (artm_acq_enable = 0), whose PHASE_ACQ locks within a few hundred symbols of a start this close."""
    values = dict(artm_acq_enable=0, fll_shift=31, freq_dwell=64, phase_dwell=600, track_dwell=64)
    values.update(overrides)
    return artm_config(samples_per_symbol, **values)


def artm_coefficient_image():
    return fixed_settings.artm_coefficient_image()


def artm_model(words, config, epochs=()):
    return fixed_channel.run_channel(words, config, artm_coefficient_image(), epochs=epochs)


def pcmfm_config(index=waveforms.PCM_FM_NOMINAL_INDEX, samples_per_symbol=SAMPLES_PER_SYMBOL, **overrides):
    """PCM/FM settings, with the short windows of 20 Msym/s at 4 samples per symbol."""
    return fixed_settings.pcmfm_config(index, samples_per_symbol, **overrides)


def pcmfm_coefficient_image(short):
    return fixed_settings.pcmfm_coefficient_image(short)


def pcmfm_model(words, config, epochs=()):
    short = config.tap_count[0] < fixed_settings.PCMFM_FULL_WINDOWS[0]
    return fixed_channel.run_channel(words, config, pcmfm_coefficient_image(short), epochs=epochs)
