import numpy as np
import pytest

from cwmodel import ber, channel, float_detector, pcmfm, pulses, waveforms


def _bits(count, seed=29):
    return np.random.default_rng(seed).integers(0, 2, count).astype(np.int8)


def _pseudo_symbols(symbols, index):
    return np.exp(1j * np.pi * index * np.cumsum(symbols))


def test_src_filter():
    src = pulses.pcmfm_src_pulse()
    assert (src.taps.size, src.start, src.centre) == (32, 2, 4.5)
    assert src.taps[16] == pytest.approx(1.0)
    assert np.allclose(src.taps[1:16], src.taps[31:16:-1])
    assert np.allclose(src.early_late[1:16], -src.early_late[31:16:-1])

    # root Nyquist, up to the truncation to 8 symbols
    full = np.convolve(src.taps, src.taps)
    centre = np.argmax(full)
    isi = full[centre % 4 :: 4] / full[centre]
    isi[centre // 4] = 0.0
    assert np.max(np.abs(isi)) < 0.04


def test_early_late_is_scaled_derivative():
    src = pcmfm.src_filter()
    t = (np.arange(32) - 16) / 4
    step = 1e-4
    slope = (pcmfm.src_impulse(t + step) - pcmfm.src_impulse(t - step)) / (2 * step)
    assert np.allclose(src.early_late, 0.5 * slope, atol=1e-7)
    difference = pcmfm.src_impulse(t + 0.25) - pcmfm.src_impulse(t - 0.25)
    assert np.max(np.abs(src.early_late - difference)) < 0.05


def test_coefficient_images():
    src = pcmfm.src_filter()
    images, scale = pcmfm.coefficient_images(src)
    assert sorted(images) == [6, 7]
    assert images[6].dtype == np.int16 and images[6][16] == 16383
    assert np.max(np.abs(images[6] - scale * src.taps)) <= 0.5
    assert np.max(np.abs(images[7] - scale * src.early_late)) <= 0.5


@pytest.mark.parametrize("index", [0.7, 0.6])
def test_statistics_match_simulation(index):
    src = pcmfm.src_filter()
    sent = waveforms.transmit(waveforms.PCM_FM, _bits(20000), 4, index=index)
    records, _ = pcmfm.src_records(sent.samples, src, 0, sent.num_symbols)
    b = _pseudo_symbols(sent.symbols, index)
    inside = np.arange(50, sent.num_symbols - 50)
    autocorrelation, cross = pcmfm.record_statistics(index, src, 0.0, range(3))
    for k in range(3):
        measured = np.mean(records[inside] * np.conj(records[inside - k]))
        assert measured == pytest.approx(autocorrelation[k], abs=0.03 * autocorrelation[0])
    for d in range(-4, 3):
        measured = np.mean(records[inside] * np.conj(b[inside - d]))
        assert measured == pytest.approx(cross(d), abs=0.03 * abs(cross(-3)))


@pytest.mark.parametrize("index", [0.7, 0.6, 0.8])
def test_response_model(index):
    tables = pcmfm.design_tables(index)
    assert tables.phase_step == pytest.approx(np.pi * index)
    assert tables.feed_forward.size == 7 and tables.response.size == 4

    sent = waveforms.transmit(waveforms.PCM_FM, _bits(4000), 4, index=index)
    outputs = pcmfm.feed_forward_outputs(sent.samples, pcmfm.src_filter(), tables, sent.num_symbols)
    b = _pseudo_symbols(sent.symbols, index)
    n = np.arange(10, sent.num_symbols - 10)
    model = sum(tables.response[l] * b[n - l] for l in range(4))
    assert np.mean(np.abs(outputs[n] - model) ** 2) < 0.02 * tables.response[0] ** 2

    # the expected table is the same model seen from b[n-3]
    entry = 4 * (sent.symbols[n] > 0) + 2 * (sent.symbols[n - 1] > 0) + (sent.symbols[n - 2] > 0)
    assert np.allclose(b[n - 3] * tables.expected[entry], model)


def test_minimum_distance():
    assert pcmfm.minimum_distance(0.7) == pytest.approx(2.60, abs=0.01)


@pytest.mark.parametrize("index", [0.7, 0.6, 0.8])
def test_noise_free_round_trip(index):
    bits = _bits(3000)
    sent = waveforms.transmit(waveforms.PCM_FM, bits, 4, index=index)
    decided = pcmfm.PcmfmDetector(pcmfm.design_tables(index)).detect(sent.samples, bits.size)
    assert np.array_equal(decided.symbols, sent.symbols)
    assert np.array_equal(decided.bits, bits)


def test_round_trip_through_down_converter():
    bits = _bits(1500)
    sent = waveforms.transmit(waveforms.PCM_FM, bits, 16)
    config = channel.ChannelConfig(output_sps=6.1, timing_offset=0.21)
    received = channel.apply_channel(sent, config)
    interpolants = float_detector.ideal_interpolants(received.samples, config.output_sps, config.timing_offset)
    decided = pcmfm.PcmfmDetector().detect(interpolants, bits.size)
    assert np.array_equal(decided.bits, bits)


def test_early_late_sign():
    index = 0.7
    sent = waveforms.transmit(waveforms.PCM_FM, _bits(4000), 16, index=index)
    b = _pseudo_symbols(sent.symbols, index)
    src = pcmfm.src_filter()
    errors = []
    for delay in (-0.05, 0.05):
        config = channel.ChannelConfig(output_sps=4.0, timing_offset=delay, adc_peak=None)
        received = channel.apply_channel(sent, config)
        _, early_late = pcmfm.src_records(received.samples, src, 0, sent.num_symbols - 3)
        errors.append(np.mean(np.real(early_late * np.conj(b[3:]))))
    assert errors[0] > 0 > errors[1]


def test_quick_ber_near_distance():
    rng = np.random.default_rng(37)
    errors, count = pcmfm.measure(6.0, 40_000, rng)
    reference = ber.q_function(np.sqrt(pcmfm.minimum_distance(0.7) * 10 ** 0.6))
    assert 0.5 * reference < errors / count < 5 * reference
