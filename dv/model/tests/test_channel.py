import numpy as np
import pytest

from cwmodel import channel, waveforms


@pytest.fixture
def sent():
    bits = np.random.default_rng(21).integers(0, 2, 600)
    return waveforms.transmit(waveforms.SOQPSK_TG, bits, 16)


def _float_channel(**settings):
    return channel.ChannelConfig(adc_peak=None, **settings)


@pytest.mark.parametrize("samples_per_symbol, ebn0_db, bits_per_symbol", [(4, 10.0, 1), (16, 6.0, 1), (8, 12.0, 2)])
def test_noise_variance(samples_per_symbol, ebn0_db, bits_per_symbol):
    rng = np.random.default_rng(3)
    noise = channel.add_noise(np.zeros(200_000, dtype=complex), samples_per_symbol, ebn0_db, bits_per_symbol, rng)
    expected = samples_per_symbol / (bits_per_symbol * 10 ** (ebn0_db / 10))
    assert np.var(noise) == pytest.approx(expected, rel=0.02)
    assert np.var(noise.real) == pytest.approx(expected / 2, rel=0.02)


def test_interpolate_tone():
    n = np.arange(2000)
    tone = np.exp(2j * np.pi * 0.07 * n)
    positions = np.sort(np.random.default_rng(4).uniform(100, 1900, 500))
    got = channel.interpolate(tone, positions)
    assert np.max(np.abs(got - np.exp(2j * np.pi * 0.07 * positions))) < 1e-4


def test_identity_channel(sent):
    out = channel.apply_channel(sent, _float_channel(output_sps=4.0))
    reference = sent.samples[::4][: out.samples.size]
    assert out.samples.size == sent.samples.size // 4
    assert np.max(np.abs(out.samples - reference)) < 0.01


@pytest.mark.parametrize("output_sps", [4.0, 5.3, 8.0])
def test_timing_and_rate(sent, output_sps):
    delay = 0.37
    ppm = 100.0
    out = channel.apply_channel(sent, _float_channel(output_sps=output_sps, timing_offset=delay, rate_error_ppm=ppm))
    t = np.arange(out.samples.size) / output_sps
    source = (1 + ppm * 1e-6) * (t - delay) * 16
    inside = (source > 16 * 10) & (source < sent.samples.size - 16 * 10)
    reference = channel.interpolate(sent.samples, source[inside])
    assert np.max(np.abs(out.samples[inside] - reference)) < 0.01


def test_carrier(sent):
    plain = channel.apply_channel(sent, _float_channel(output_sps=5.0))
    turned = channel.apply_channel(sent, _float_channel(output_sps=5.0, carrier_phase=1.1, frequency_offset=0.02))
    t = np.arange(plain.samples.size) / 5.0
    ratio = turned.samples * np.conj(plain.samples) * np.exp(-1j * (1.1 + 2 * np.pi * 0.02 * t))
    middle = slice(100, -100)
    assert np.max(np.abs(ratio[middle] - 1.0)) < 0.01


def test_adc_scaling_and_clipping(sent):
    out = channel.apply_channel(sent, channel.ChannelConfig(output_sps=6.0))
    rails = np.concatenate((out.samples.real, out.samples.imag))
    assert np.array_equal(rails, np.rint(rails))
    assert 1350 <= np.max(np.abs(rails)) <= 1450
    assert out.clipped == 0

    hot = channel.apply_channel(sent, channel.ChannelConfig(output_sps=6.0, adc_peak=3000.0))
    assert hot.clipped > 0
    assert np.max(np.abs(hot.samples.real)) == 2047


def test_axis_words():
    out = channel.ChannelOutput(np.array([1 - 1j, -2047 + 2047j, 0j]), 4.0, 1.0, 0)
    assert out.axis_words().tolist() == [0x0FFF0001, 0x07FF0801, 0]
