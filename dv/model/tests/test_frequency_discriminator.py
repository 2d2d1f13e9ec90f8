import math

import numpy as np

from cwmodel import channel, fixed_channel, fixed_common, fixed_settings, freq_disc, waveforms


def _interpolants(mode, frequency_offset, num_symbols=300, timing_offset=0.0, seed=5):
    """Noise-free interpolants at the AGC level, four per symbol."""
    bits = np.random.default_rng(seed).integers(0, 2, num_symbols).astype(np.int8)
    sent = waveforms.transmit(mode, bits, 16)
    config = channel.ChannelConfig(carrier_phase=0.4, frequency_offset=frequency_offset,
                                   timing_offset=timing_offset, output_sps=4, adc_peak=None)
    received = channel.apply_channel(sent, config).samples[: 4 * num_symbols] * fixed_settings.AGC_AMPLITUDE
    return [(int(round(v.real)), int(round(v.imag))) for v in received]


# CORDIC


def test_arctangent_table():
    assert freq_disc.ATAN_TABLE == (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)


def test_cordic_angle_against_atan2():
    for magnitude, tolerance in ((1000, 10), (250, 40), (8000, 10)):
        for angle in np.linspace(0, 2 * math.pi, 720, endpoint=False):
            i = int(round(magnitude * math.cos(angle)))
            q = int(round(magnitude * math.sin(angle)))
            exact = math.atan2(q, i) / (2 * math.pi) * 65536
            error = (freq_disc.cordic_angle(i, q) - exact + 32768) % 65536 - 32768
            assert abs(error) <= tolerance


def test_cordic_corners_fit_and_zero_is_fixed():
    # The width check inside cordic_angle fires on an overflow
    for i in (-8192, 8188, 0):
        for q in (-8192, 8188, 0):
            freq_disc.cordic_angle(i, q)
    assert freq_disc.cordic_angle(0, 0) == 18181
    assert freq_disc.cordic_angle(100, 0) in range(0, 40) or freq_disc.cordic_angle(100, 0) > 65536 - 40


# Turn, phase choice and fold


def test_fold():
    assert freq_disc.fold(100) == 100
    assert freq_disc.fold(16384) == 16384
    assert freq_disc.fold(16385) == 16383
    assert freq_disc.fold(-16385) == -16383
    assert freq_disc.fold(-32768) == 0
    assert freq_disc.fold(32767) == 1


def test_value_follows_the_carrier_offset_on_soqpsk_mil():
    for offset in (0.02, -0.02, 0.005):
        values = freq_disc.discriminate(_interpolants(waveforms.SOQPSK_MIL, offset))
        mean = np.mean([v.value for v in values[50:]])
        assert abs(mean / (2**18 * offset) - 1) < 0.25


def test_quietest_phase_follows_the_timing():
    # The boxcar centres the symbol instant 1.5 interpolants back, so a delay of 1/8 symbol gives phase 2
    for timing, expected in ((0.125, 2), (0.375, 3), (0.625, 0), (0.875, 1)):
        values = freq_disc.discriminate(_interpolants(waveforms.SOQPSK_MIL, 0.01, timing_offset=timing))
        assert {v.phase for v in values[100:]} == {expected}


def test_phase_choice_uses_the_quality_before_the_symbol():
    stage = freq_disc.FrequencyDiscriminator()
    stage.quality = [50, 10, 10, 60]
    stage.filled = freq_disc.FREQ_DISC_FILL_SYMBOLS
    out = None
    for k in range(4):
        out = stage.interpolant(k, (1000, 0))
    assert out.phase == 1
    assert out.quality == (50, 10, 10, 60)
    assert stage.quality == [50 + ((abs(out.turns[0]) - 50) >> 4), 10 + ((abs(out.turns[1]) - 10) >> 4),
                             10 + ((abs(out.turns[2]) - 10) >> 4), 60 + ((abs(out.turns[3]) - 60) >> 4)]


def test_two_symbols_after_a_clear_give_zero_and_hold_the_quality():
    stage = freq_disc.FrequencyDiscriminator()
    samples = _interpolants(waveforms.SOQPSK_MIL, 0.01, num_symbols=40)
    reference = freq_disc.discriminate(samples[:80])
    assert [v.value for v in reference[:2]] == [0, 0]
    assert any(v.value != 0 for v in reference[2:])
    for k, value in enumerate(samples[:80]):
        stage.interpolant(k, value)
    stage.clear()
    assert stage.quality == [0] * 4 and stage.history == [0] * 4 and stage.filled == 0
    values = [stage.interpolant(80 + k, value) for k, value in enumerate(samples[80:])]
    values = [v for v in values if v is not None]
    assert [v.value for v in values[:2]] == [0, 0]
    assert values[0].quality == values[1].quality == values[2].quality == (0, 0, 0, 0)
    assert values[2].phase == 0


def test_register_value():
    assert freq_disc.register_value(0.015, 4) == (246, 18)
    assert freq_disc.register_value(0.015, 8) == (246, 19)
    config = fixed_settings.soqpsk_config(fixed_common.MODE_SOQPSK_MIL, 4)
    assert (config.freq_disc_enable, config.freq_disc_mant, config.freq_disc_shift) == (1, 246, 18)


# The stage in the channel


def _channel_run(mode, frequency_offset, num_symbols, **changes):
    config = fixed_settings.soqpsk_config(mode, 4).copy(**changes)
    bits = np.random.default_rng(9).integers(0, 2, num_symbols).astype(np.int8)
    sent = waveforms.transmit(waveforms.SOQPSK_MIL if mode == fixed_common.MODE_SOQPSK_MIL else waveforms.SOQPSK_TG,
                              bits, 16)
    received = channel.apply_channel(sent, channel.ChannelConfig(frequency_offset=frequency_offset, output_sps=4,
                                                                 ebn0_db=20.0, seed=4))
    words = [(int(s.real), int(s.imag)) for s in received.samples]
    model = fixed_channel.FixedChannel(config, fixed_settings.coefficient_image())
    model.feed(words)
    return model, config


def test_steps_only_in_freq_acq_and_only_through_events():
    model, config = _channel_run(fixed_common.MODE_SOQPSK_MIL, 0.015, 700, freq_dwell=300, phase_dwell=700)
    trace = model.trace
    delay = fixed_common.loop_delay(config.mode)

    # gate by the state of the symbol that computed the step
    for correction in trace.events:
        n = correction.source
        if trace.states[n] != fixed_common.SEQ_FREQ_ACQ:
            assert correction.fll_step == 0
        else:
            value = trace.discriminator[n].value
            assert correction.fll_step == freq_disc.frequency_step(value, config)
    assert any(c.fll_step != 0 for c in trace.events)

    # F_fll moves only by the steps, at their application samples, and I_phase stays 0 up to the first event of
    # PHASE_ACQ
    frequency = np.array(trace.nco_frequency, dtype=np.int64)
    steps = {}
    for correction in trace.events:
        if correction.symbol is not None:
            steps[trace.application_index[correction.symbol]] = correction.fll_step
    changes = np.flatnonzero(np.diff(frequency)) + 1
    changes = changes[changes < trace.application_index[300 + delay]]
    assert changes.size > 100
    for j in changes:
        assert frequency[j] - frequency[j - 1] == steps[j - fixed_common.FLL_DELAY]
    assert all(correction.symbol is None or correction.symbol == correction.source + delay
               for correction in trace.events)

    # carrier pulled in during FREQ_ACQ
    exit_sample = trace.application_index[299 + delay] + fixed_common.FLL_DELAY
    assert abs(frequency[exit_sample] / 2**32 * 4 - 0.015) < 0.004


def test_disabled_stage_leaves_the_cross_product_fll():
    enabled, _ = _channel_run(fixed_common.MODE_SOQPSK_MIL, 0.01, 120)
    disabled, _ = _channel_run(fixed_common.MODE_SOQPSK_MIL, 0.01, 120, freq_disc_enable=0, freq_disc_mant=0)
    assert not disabled.trace.discriminator
    assert all(c.fll_step == 0 for c in disabled.trace.events)
    assert len(set(disabled.trace.nco_frequency)) > 100
    assert len(enabled.trace.discriminator) > 100
