import numpy as np
import pytest

from cwmodel import artm, artm_estimator, waveforms


def _clean_records(frequency, parity_shift, amplitude=11000, count=1100, seed=3):
    """y0 of every phase replaced by the principal pseudo-symbol with a carrier of `frequency` cycles per
    symbol, so the estimator sees no self-noise."""
    rng = np.random.default_rng(seed)
    alpha = waveforms.artm_map(rng.integers(0, 2, 2 * count).astype(np.int8))
    theta = np.cumsum(np.pi * artm.symbol_index(np.arange(count)) * alpha)
    z = amplitude * np.exp(1j * (theta + 2 * np.pi * frequency * np.arange(count) + 0.7))
    y0 = np.zeros((4, count, 2), dtype=np.int64)
    y0[:, :, 0] = np.rint(z.real)
    y0[:, :, 1] = np.rint(z.imag)
    return y0, (np.arange(count) + parity_shift) & 1


@pytest.mark.parametrize("frequency, parity_shift", [(0.0123, 0), (-0.019, 1), (0.001, 0)])
def test_clean_pseudo_symbols_give_frequency_and_parity(frequency, parity_shift):
    y0, parities = _clean_records(frequency, parity_shift)
    mant, shift = artm_estimator.step_register(4)
    decision = artm_estimator.run_estimate(y0, parities, 50, 1073, artm_estimator.SCHEDULES["cycled"], mant, shift)
    assert decision.parity == parity_shift
    assert abs(decision.angle / 2**18 - frequency) < 2e-5
    assert abs(decision.fll_step - frequency / 4 * 2**32) < 2e-5 / 4 * 2**32


def test_step_register_scales_the_angle_to_the_nco():
    assert artm_estimator.step_register(4) == (128, 11)
    assert artm_estimator.step_register(8) == (128, 12)
