import numpy as np
import pytest

from cwmodel import ber, channel, float_detector, pulses, waveforms

SOQPSK_MODES = [waveforms.SOQPSK_MIL, waveforms.SOQPSK_TG]


def _bits(count, seed=31):
    return np.random.default_rng(seed).integers(0, 2, count).astype(np.int8)


@pytest.mark.parametrize("mode", SOQPSK_MODES)
@pytest.mark.parametrize("output_sps", [4.0, 5.3, 8.0])
def test_noise_free_round_trip(mode, output_sps):
    bits = _bits(2000)
    sent = waveforms.transmit(mode, bits, 16)
    received = channel.apply_channel(sent, channel.ChannelConfig(output_sps=output_sps))
    interpolants = float_detector.ideal_interpolants(received.samples, output_sps)
    detector = float_detector.SoqpskPamDetector(pulses.soqpsk_pulses(mode))
    decided = detector.detect(interpolants, bits.size)
    assert np.array_equal(decided.alpha, sent.symbols)
    assert np.array_equal(decided.bits, bits)


def test_tg_short_pulses_round_trip():
    bits = _bits(2000)
    sent = waveforms.transmit(waveforms.SOQPSK_TG, bits, 16)
    received = channel.apply_channel(sent, channel.ChannelConfig(output_sps=4.0))
    short = pulses.soqpsk_pulses(waveforms.SOQPSK_TG, taps=(12, 12))
    decided = float_detector.detect_soqpsk(received.samples, waveforms.SOQPSK_TG, bits.size, pulse_set=short)
    assert np.array_equal(decided, bits)


@pytest.mark.parametrize("mode", SOQPSK_MODES)
def test_round_trip_with_known_impairments(mode):
    bits = _bits(3000)
    sent = waveforms.transmit(mode, bits, 16)
    config = channel.ChannelConfig(output_sps=6.7, timing_offset=0.61, rate_error_ppm=-100.0,
                                   carrier_phase=2.0, frequency_offset=0.013)
    received = channel.apply_channel(sent, config)
    t = np.arange(received.samples.size) / config.output_sps
    derotated = received.samples * np.exp(-1j * (config.carrier_phase + 2 * np.pi * config.frequency_offset * t))
    interpolants = float_detector.ideal_interpolants(derotated, config.output_sps, config.timing_offset,
                                                     config.rate_error_ppm)
    assert np.array_equal(float_detector.detect_soqpsk(interpolants, mode, bits.size), bits)


def test_unknown_start_state():
    bits = _bits(1000)
    sent = waveforms.transmit(waveforms.SOQPSK_MIL, bits, 4, initial_phase=np.pi / 2)
    detector = float_detector.SoqpskPamDetector(pulses.soqpsk_pulses(waveforms.SOQPSK_MIL), known_start=False)
    decided = detector.detect(sent.samples, bits.size)
    assert np.count_nonzero(decided.bits[20:] != bits[20:]) == 0


def test_early_late_sign():
    bits = _bits(4000)
    sent = waveforms.transmit(waveforms.SOQPSK_MIL, bits, 16)
    b0, _ = pulses.soqpsk_pseudo_symbols(sent.symbols)
    pulse_set = pulses.soqpsk_pulses(waveforms.SOQPSK_MIL)
    errors = []
    for delay in (-0.05, 0.05):
        received = channel.apply_channel(sent, channel.ChannelConfig(output_sps=4.0, timing_offset=delay, adc_peak=None))
        outputs = float_detector.matched_filter(received.samples, pulse_set, bits.size)
        errors.append(np.mean(np.real(outputs.early_late * np.conj(b0))))
    # a late signal leaves the interpolants early and gives a negative error
    assert errors[0] > 0 > errors[1]


def test_quick_ber_follows_bound():
    rng = np.random.default_rng(41)
    errors, count = ber.measure(waveforms.SOQPSK_MIL, 7.0, 20_000, rng)
    rate = errors / count
    assert 0.5 * ber.mil_pam_bound(7.0) < rate < 1.5 * ber.mil_pam_bound(7.0)


def test_ebn0_interpolation():
    assert ber.ebn0_at([8.0, 9.0], [1e-3, 1e-5], 1e-4) == pytest.approx(8.5)
    assert ber.ebn0_at([8.0, 9.0], [1e-3, 5e-4], 1e-4) is None
    assert ber.bound_ebn0_at(1e-4) == pytest.approx(9.07, abs=0.02)
