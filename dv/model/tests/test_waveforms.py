import numpy as np
import pytest

from cwmodel import waveforms


@pytest.fixture
def rng():
    return np.random.default_rng(11)


@pytest.mark.parametrize("previous", [(0, 0), (0, 1), (1, 0), (1, 1)])
def test_precoders_agree(rng, previous):
    bits = rng.integers(0, 2, 3000)
    four_state, states = waveforms.soqpsk_precode_four_state(bits, previous)
    sign_state = int(previous[0] != previous[1])
    assert np.array_equal(four_state, waveforms.soqpsk_precode(bits, sign_state))

    # (2.13) must follow the CPM phase up to a constant
    mapped = waveforms.FOUR_STATE_PHASE[states]
    accumulated = np.concatenate(([0], np.cumsum(four_state)[:-1]))
    assert np.all((mapped - accumulated) % 4 == mapped[0])


def test_precoder_constraints(rng):
    bits = rng.integers(0, 2, 5000)
    alpha = waveforms.soqpsk_precode(bits)
    assert np.array_equal(np.abs(alpha), bits)
    assert np.array_equal(waveforms.soqpsk_decode(alpha), bits)

    assert not np.any(alpha[:-1] * alpha[1:] == -1)

    # alphabet {0, +1} first, switching on every zero
    sign = 1
    for symbol in alpha.tolist():
        if symbol == 0:
            sign = -sign
        else:
            assert symbol == sign


def _direct_phase(symbols, indexes, pulse, t):
    n = np.arange(len(symbols))
    h = np.asarray(indexes)[n % len(indexes)]
    return 2 * np.pi * np.sum((h * symbols)[None, :] * pulse.phase(t[:, None] - n[None, :]), axis=1)


def _phase_error(sent, indexes, pulse, samples_per_symbol):
    t = np.arange(0, sent.samples.size, 3) / samples_per_symbol
    expected = _direct_phase(sent.symbols, indexes, pulse, t)
    return np.max(np.abs(np.angle(sent.samples[::3] * np.exp(-1j * expected))))


@pytest.mark.parametrize("mode", [waveforms.SOQPSK_MIL, waveforms.SOQPSK_TG])
def test_soqpsk_phase(rng, mode):
    bits = rng.integers(0, 2, 300)
    sent = waveforms.transmit(mode, bits, 16)
    assert np.allclose(np.abs(sent.samples), 1.0)
    assert _phase_error(sent, (0.5,), waveforms.modulation(mode).pulse, 16) < 1e-9


def test_tg_pulse_shape():
    pulse = waveforms.TelemetryGroupPulse()
    assert pulse.phase(8.0) == pytest.approx(0.5, abs=1e-13)
    t = np.linspace(0.0, 8.0, 801)
    assert np.allclose(pulse.frequency(t[1:-1]), pulse.frequency(8.0 - t[1:-1]), atol=1e-13)
    assert np.argmax(pulse.frequency(t)) == 400
    fine = np.linspace(0.0, 8.0, 80001)
    numeric = np.cumsum(pulse.frequency(fine)) * (fine[1] - fine[0])
    assert np.max(np.abs(numeric - pulse.phase(fine))) < 1e-4


@pytest.mark.parametrize("index", [0.5, 0.7, 0.9])
def test_pcmfm_index(rng, index):
    bits = rng.integers(0, 2, 200)
    sent = waveforms.transmit(waveforms.PCM_FM, bits, 8, index=index)
    assert np.array_equal(sent.symbols, 2 * bits - 1)
    assert _phase_error(sent, (index,), waveforms.RaisedCosinePulse(2), 8) < 1e-9


def test_artm_gray_mapping(rng):
    bits = rng.integers(0, 2, 4000)
    symbols = waveforms.artm_map(bits)
    assert set(np.unique(symbols)) <= {-3, -1, 1, 3}
    assert np.array_equal(waveforms.artm_demap(symbols), bits)
    levels = np.array([-3, -1, 1, 3])
    codes = waveforms.artm_demap(levels).reshape(4, 2)
    assert codes.tolist() == [[0, 0], [0, 1], [1, 1], [1, 0]]


def test_artm_indexes_alternate(rng):
    bits = rng.integers(0, 2, 400)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, 8)
    assert _phase_error(sent, (4 / 16, 5 / 16), waveforms.RaisedCosinePulse(3), 8) < 1e-9
    assert _phase_error(sent, (5 / 16, 4 / 16), waveforms.RaisedCosinePulse(3), 8) > 0.1
