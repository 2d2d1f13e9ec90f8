import collections

import numpy as np
import pytest

from cwmodel import artm, channel, float_detector, pulses, waveforms


def _bits(count, seed=17):
    return np.random.default_rng(seed).integers(0, 2, count).astype(np.int8)


def test_pulse_counts():
    lengths = collections.Counter(label.length for label in artm.pam_labels())
    assert lengths == {4: 1, 3: 2, 2: 9, 1: 36}


def test_pam_decomposition_is_exact():
    sent = waveforms.transmit(waveforms.ARTM_CPM, _bits(600), 8)
    rebuilt = artm.pam_signal(sent.symbols, 8)
    inside = slice(5 * 8, sent.num_symbols * 8)
    assert np.max(np.abs(rebuilt[inside] - sent.samples[inside])) < 1e-12


def test_averaged_approximation():
    sps = 8
    sent = waveforms.transmit(waveforms.ARTM_CPM, _bits(1200), sps)
    inside = slice(5 * sps, sent.num_symbols * sps)

    def error(signal):
        return np.mean(np.abs(signal[inside] - sent.samples[inside]) ** 2)

    averaged = error(artm.averaged_signal(sent.symbols, artm.artm_pulse_set(sps), sps))
    assert error(artm.pam_signal(sent.symbols, sps, 12)) < 1e-5
    assert averaged < 5e-3
    assert error(artm.pam_signal(sent.symbols, sps, 3)) > 2 * averaged


def test_pulse_layout():
    pulse_set = pulses.artm_pam_pulses()
    for parity in (0, 1):
        shapes = pulse_set[parity].shapes
        assert [shape.size for shape in shapes] == [16, 12, 8]
        assert pulse_set[parity].early_late.size == 16
        assert all(shape[0] == pytest.approx(0.0, abs=1e-12) for shape in shapes)
        assert np.allclose(pulse_set[parity].weights[1], [1.0, 1.0])

    # the 4T pulse of one parity is the time reverse of the other
    assert np.allclose(pulse_set.even.g0[1:], pulse_set.odd.g0[:0:-1])


def test_early_late_is_scaled_derivative():
    t = np.arange(16) / 4
    step = 1e-4
    for parity in (0, 1):
        early_late = artm.artm_pulse_set()[parity].early_late
        slope = (artm.averaged_pulse(0, t + step, parity) - artm.averaged_pulse(0, t - step, parity)) / (2 * step)
        assert np.allclose(early_late, 0.5 * slope, atol=1e-6)

        difference = artm.averaged_pulse(0, t + 0.25, parity) - artm.averaged_pulse(0, t - 0.25, parity)
        assert np.max(np.abs(early_late - difference)) < 0.1


def test_pseudo_symbol_weights():
    previous, current = np.meshgrid(artm.SYMBOL_VALUES, artm.SYMBOL_VALUES, indexing="ij")
    for parity in (0, 1):
        beta = artm.pseudo_symbol_weights(parity)
        h_now = artm.symbol_index(0, parity)
        h_before = artm.symbol_index(1, parity)
        assert np.allclose(beta[0], np.exp(1j * np.pi * (h_before * previous + h_now * current)))

        # every weight is over theta[n-2], whatever alpha[n-2] was
        weights = artm.averaged_weights(parity)
        for k, labels in enumerate(artm._classes()):
            for oldest in artm.SYMBOL_VALUES:
                window = np.stack((np.full_like(previous, oldest), previous, current), axis=-1)
                total = sum(w * np.exp(1j * artm.pam_phase_offset(label, window, parity))
                            for w, label in zip(weights[k], labels))
                reference = np.exp(1j * np.pi * artm.symbol_index(-2, parity) * oldest)
                assert np.allclose(total, reference * beta[k])


def test_tilt_sequence():
    tilt = artm.tilt_sequence(130)
    assert tilt[:4].tolist() == [0, 20, 5, 25]
    assert np.array_equal(tilt[64:128], tilt[:64])
    assert all(not np.array_equal(tilt[p : p + 64], tilt[:64]) for p in range(2, 64, 2))


def test_true_phase_is_tilted_phase_plus_tilt():
    symbols = waveforms.artm_map(_bits(400))
    units = (symbols + 3) // 2
    steps = np.array([artm.phase_step(n) for n in range(symbols.size)])
    tilted = np.cumsum(steps * units)
    tilt = artm.tilt_sequence(symbols.size + 1)[1:]
    theta = np.cumsum(np.pi * artm.symbol_index(np.arange(symbols.size)) * symbols)
    assert np.allclose(np.exp(1j * (theta - np.pi * tilted / 8 - np.pi * tilt / 16)), 1.0)


@pytest.mark.parametrize("parity", [0, 1])
def test_trellis_connectivity(parity):
    predecessor = artm.predecessors(parity)
    step = artm.phase_step(parity ^ 1)
    for ending in range(artm.NUM_STATES):
        sources = predecessor[ending]
        assert len(set(sources.tolist())) == 4
        assert (sources % 4).tolist() == [0, 1, 2, 3]
        assert np.all((sources // 4 + step * np.arange(4)) % 8 == ending // 4)
    fan_out = collections.Counter(predecessor.ravel().tolist())
    assert set(fan_out.values()) == {4}


@pytest.mark.parametrize("parity", [0, 1])
def test_factored_branch_metric(parity):
    # Re[exp(-j pi thetat / 8) H[c, u]] = +-Re[exp(-j pi phi_E / 8) G[c, u]], the sign being
    # the top bit of the updated tilted phase, so every ending state rotates by its own phase
    rng = np.random.default_rng(parity)
    k = artm.phase_step(parity)
    k_before = artm.phase_step(parity ^ 1)
    weights = artm.hypothesis_weights(parity)
    records = rng.normal(size=3) + 1j * rng.normal(size=3)
    table = np.einsum("k,kcu->cu", records, np.conj(weights))

    candidate = np.arange(4)[:, None]
    units = np.arange(4)[None, :]
    low, high = artm.binary_components(artm.SYMBOL_VALUES)
    first = np.exp(1j * np.pi * k * low / 16) + np.exp(1j * np.pi * k * high / 8)
    second = weights[2] * np.exp(-1j * np.pi * k_before * candidate / 8)
    assert np.allclose(weights[1], np.exp(1j * np.pi * k_before * candidate / 8) * first[None, :])
    factored = (records[0] * np.exp(-1j * np.pi * k * (2 * units - 3) / 16)
                + records[1] * np.conj(first)[None, :] + records[2] * np.conj(second))

    predecessor = artm.predecessors(parity)
    for ending in range(artm.NUM_STATES):
        for c in range(4):
            for top in (0, 1):
                tilted = predecessor[ending, c] // 4 + 8 * top
                updated = (tilted + k_before * c) % 16
                direct = np.real(np.exp(-1j * np.pi * tilted / 8) * table[c, ending % 4])
                rotated = np.real(np.exp(-1j * np.pi * (ending // 4) / 8) * factored[c, ending % 4])
                assert direct == pytest.approx((-1) ** (updated // 8) * rotated, abs=1e-12)


def test_energy_table_matches_the_approximate_signal():
    pulse_set = artm.artm_pulse_set()
    table = artm.energy_table(pulse_set)
    assert np.allclose(table, table[:, ::-1, ::-1])

    sent = waveforms.transmit(waveforms.ARTM_CPM, _bits(8000), 4)
    signal = artm.averaged_signal(sent.symbols, pulse_set, 4)
    inside = slice(5 * 4, (sent.num_symbols - 5) * 4)
    per_symbol = np.sum(np.abs(signal[inside]) ** 2) / (sent.num_symbols - 10)
    assert np.mean(table) == pytest.approx(per_symbol, rel=5e-3)


@pytest.mark.parametrize("known_start", [True, False])
def test_noise_free_round_trip(known_start):
    bits = _bits(3000)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, 4)
    detector = artm.ArtmDetector(known_start=known_start)
    decided = detector.detect(sent.samples, sent.num_symbols)

    # symbol -1 is absent in the transmitter, which only the known start matches exactly
    first = 0 if known_start else 4
    assert np.array_equal(decided.symbols[first:], sent.symbols[first:])
    assert np.array_equal(decided.bits[2 * first :], bits[2 * first :])


def test_round_trip_through_down_converter():
    bits = _bits(2000)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, 16)
    config = channel.ChannelConfig(output_sps=5.3, timing_offset=0.37)
    received = channel.apply_channel(sent, config)
    interpolants = float_detector.ideal_interpolants(received.samples, config.output_sps, config.timing_offset)
    decided = artm.ArtmDetector().detect(interpolants, sent.num_symbols)
    assert np.array_equal(decided.bits, bits)


def test_parity_offset():
    # dropping symbol 0 makes the first received symbol odd
    bits = _bits(2000)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, 4)
    later = sent.samples[4:]
    count = sent.num_symbols - 1

    right = artm.ArtmDetector(known_start=False, parity_offset=1).detect(later, count)
    assert np.count_nonzero(right.symbols[8:] != sent.symbols[9:]) == 0

    wrong = artm.ArtmDetector(known_start=False).detect(later, count)
    assert np.count_nonzero(wrong.symbols[8:] != sent.symbols[9:]) > count // 4


def test_coefficient_images():
    pulse_set = artm.artm_pulse_set()
    images, scale = artm.coefficient_images(pulse_set)
    assert sorted(images) == list(range(8, 16))
    assert max(np.max(np.abs(images[8])), np.max(np.abs(images[12]))) == 16383
    for parity, slots in artm.ARTM_SLOTS.items():
        taps = list(pulse_set[parity].shapes) + [pulse_set[parity].early_late]
        for slot, real in zip(slots, taps):
            assert images[slot].dtype == np.int16
            assert np.max(np.abs(images[slot] - scale * real)) <= 0.5


def test_early_late_sign():
    bits = _bits(4000)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, 16)
    theta = np.cumsum(np.pi * artm.symbol_index(np.arange(sent.num_symbols)) * sent.symbols)
    pulse_set = artm.artm_pulse_set()
    errors = []
    for delay in (-0.05, 0.05):
        config = channel.ChannelConfig(output_sps=4.0, timing_offset=delay, adc_peak=None)
        received = channel.apply_channel(sent, config)
        records = artm.matched_filter(received.samples, pulse_set, sent.num_symbols)
        errors.append(np.mean(np.real(records[:, 3] * np.exp(-1j * theta))))
    assert errors[0] > 0 > errors[1]


def test_quick_ber_near_bound():
    rng = np.random.default_rng(23)
    errors, count = artm.measure(8.0, 30_000, rng)
    rate = errors / count
    assert 0.5 * artm.mlsd_bound(8.0) < rate < 6 * artm.mlsd_bound(8.0)


def test_mlsd_bound():
    assert artm.mlsd_bound_ebn0_at(1e-4) == pytest.approx(9.37, abs=0.02)
    assert artm.mlsd_bound_ebn0_at(1e-5) == pytest.approx(10.66, abs=0.02)
