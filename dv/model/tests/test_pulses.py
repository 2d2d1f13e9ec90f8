import numpy as np
import pytest

from cwmodel import pulses, waveforms


def _pam_error(mode, samples_per_symbol, seed=5, num_bits=500):
    bits = np.random.default_rng(seed).integers(0, 2, num_bits)
    sent = waveforms.transmit(mode, bits, samples_per_symbol)
    tail = sent.samples.size // samples_per_symbol - sent.num_symbols
    alpha = np.concatenate((sent.symbols, np.zeros(tail, dtype=np.int64)))
    rebuilt = pulses.soqpsk_pam_signal(alpha, mode, samples_per_symbol, sent.samples.size)
    return rebuilt - sent.samples


@pytest.mark.parametrize("samples_per_symbol", [4, 16])
def test_mil_pam_is_exact(samples_per_symbol):
    error = _pam_error(waveforms.SOQPSK_MIL, samples_per_symbol)
    assert np.max(np.abs(error)) < 1e-12


def test_tg_pam_is_close():
    error = _pam_error(waveforms.SOQPSK_TG, 16)
    assert np.mean(np.abs(error) ** 2) < 5e-3
    assert np.max(np.abs(error)) < 0.15


def test_pulse_layout():
    mil = pulses.soqpsk_pulses(waveforms.SOQPSK_MIL)
    assert (mil.g0.size, mil.g1.size, mil.early_late.size) == (8, 4, 8)
    assert mil.g0[0] == 0.0 and mil.g1[0] == 0.0
    assert mil.g0[4] == pytest.approx(1.0)
    assert mil.g1[2] == pytest.approx(2.0 * np.sin(np.pi / 8) * np.sin(np.pi / 8) / 0.5)

    tg = pulses.soqpsk_pulses(waveforms.SOQPSK_TG)
    assert (tg.g0.size, tg.g1.size) == (36, 32)
    assert np.argmax(tg.g0) == 18 and np.argmax(tg.g1) == 16


@pytest.mark.parametrize("mode", [waveforms.SOQPSK_MIL, waveforms.SOQPSK_TG])
def test_early_late_is_scaled_derivative(mode):
    pulse = waveforms.modulation(mode).pulse
    sampled = pulses.soqpsk_pulses(mode, 4)
    t = np.arange(sampled.g0.size) / 4

    step = 1e-5
    slope = (pulses.soqpsk_g0(t + step, pulse) - pulses.soqpsk_g0(t - step, pulse)) / (2 * step)
    assert np.allclose(sampled.early_late, 0.5 * slope, atol=1e-5)

    difference = pulses.soqpsk_g0(t + 0.25, pulse) - pulses.soqpsk_g0(t - 0.25, pulse)
    assert np.max(np.abs(sampled.early_late - difference)) < 0.1


@pytest.mark.parametrize("mode", [waveforms.SOQPSK_MIL, waveforms.SOQPSK_TG])
def test_fixed_point_image(mode):
    sampled = pulses.soqpsk_pulses(mode)
    image = pulses.fixed_point_image(sampled)
    assert image.g0.dtype == np.int16
    assert np.max(np.abs(image.g0)) == 16383
    for fixed, real in ((image.g0, sampled.g0), (image.g1, sampled.g1), (image.early_late, sampled.early_late)):
        assert np.max(np.abs(fixed - image.scale * real)) <= 0.5


def test_mil_fixed_point_values():
    image = pulses.fixed_point_image(pulses.soqpsk_pulses(waveforms.SOQPSK_MIL))
    assert image.g0.tolist() == [0, 1247, 4798, 10113, 16383, 10113, 4798, 1247]
    assert image.g1.tolist() == [0, 7103, 9597, 7103]
    assert image.early_late.tolist() == [0, 4924, 9098, 11888, 0, -11888, -9098, -4924]


def test_tg_windows():
    full = pulses.soqpsk_pulses(waveforms.SOQPSK_TG)
    assert pulses.window_energy_fraction(full.g0, pulses.best_window(full.g0, 8), 8) > 0.997

    cut = pulses.soqpsk_pulses(waveforms.SOQPSK_TG, taps=(12, 12))
    assert (cut.g0_start, cut.g1_start) == (12, 10)
    assert cut.early_late_start == cut.g0_start
    assert np.array_equal(cut.g0, full.g0[12:24])


def test_later_pulses_have_their_slot_shapes():
    src = pulses.pcmfm_src_pulse()
    assert len(src.taps) == 32 and len(src.early_late) == 32
    artm_set = pulses.artm_pam_pulses()
    assert artm_set[0] is artm_set.even and artm_set[1] is artm_set.odd
