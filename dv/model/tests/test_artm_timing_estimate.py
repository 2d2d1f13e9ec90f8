import numpy as np
import pytest

from cwmodel import artm_timing_estimate as est
from cwmodel import fixed_settings, lock_sweep
from cwmodel.artm_estimator import open_loop_interpolants
from cwmodel.fixed_detector import Sequencer


@pytest.mark.parametrize("now, before, energy", [
    (0, 0, 0),
    (1000, 0, 61),
    (0, 1000, 61),
    (100, 65000, 24),
    (32768, 0, 65535),
    (16384, 49152, 65535),
    (16383, 0, 16382),
])
def test_energy_of_the_step(now, before, energy):
    assert est.symbol_energy(now, before) == energy


def test_decision_takes_the_largest_difference_and_its_sign():
    sums = [[500, 400], [100, 900], [300, 300], [700, 600]]
    decision = est.decide(sums)
    assert decision.phase == 1
    assert decision.slip == 1
    assert decision.flip == 1
    assert decision.runner_up == 0
    assert decision.runner_up_flip == 0
    assert decision.differences == (100, -800, 0, 100)


def test_ties_go_to_the_lowest_phase_and_zero_flips():
    decision = est.decide([[0, 0], [5, 0], [0, 5], [0, 0]])
    assert (decision.phase, decision.flip, decision.runner_up, decision.runner_up_flip) == (1, 0, 2, 1)
    decision = est.decide([[7, 7]] * 4)
    assert (decision.phase, decision.flip, decision.runner_up, decision.runner_up_flip) == (0, 1, 1, 1)


def test_sums_saturate():
    estimate = est.ArtmTimingEstimate()
    estimate.sums[2][1] = est.SUM_MAX - 10
    estimate.accumulate(1, (1, 2, 65535, 4))
    assert estimate.sums == [[0, 1], [0, 2], [0, est.SUM_MAX], [0, 4]]


def test_longest_sums_never_saturate():
    """The largest squared step over 2^15 symbols, the most that EST_LENGTH_LOG2 can ask for, against the 32-bit
    sums of the sequencer."""
    step_width, square_shift, energy_width, length_width, sum_width = 16, 14, 16, 4, 32
    largest_step = 1 << (step_width - 1)
    largest_energy = min(largest_step ** 2 >> square_shift, (1 << energy_width) - 1)
    longest = 1 << ((1 << length_width) - 1)
    largest_sum = largest_energy * longest
    assert (largest_energy, longest, largest_sum) == (65535, 32768, 2147450880)
    assert largest_sum < (1 << sum_width) - 1
    assert est.symbol_energy(largest_step, 0) == largest_energy

    # The channel model's sums over the longest FREQ_DWELL, every symbol at the largest energy on one parity
    config = fixed_settings.artm_config(8, freq_dwell=(1 << 16) - 1, artm_est_length_log2=(1 << length_width) - 1)
    sequencer = Sequencer()
    for t in range(config.freq_dwell):
        sequencer._accumulate(config, t, (largest_energy,) * 4, 0)
    assert sequencer.estimate_sums == [[largest_sum, 0]] * 4


def test_energies_come_one_symbol_late_with_their_parity():
    estimate = est.ArtmTimingEstimate()
    assert estimate.interpolants([(1000, 0)] * 4, 1) is None
    values = [(0, 1000), (1000, 0), (-1000, 0), (0, -1000)]
    parity, energies = estimate.interpolants(values, 0)
    assert parity == 1
    zero = est.cordic_angle(1000, 0)
    assert energies == tuple(est.symbol_energy(est.cordic_angle(*value), zero) for value in values)
    assert energies[1:3] == (0, 65535)
    assert abs(energies[0] - 16384) < 16 and abs(energies[3] - 16384) < 16
    estimate.clear()
    assert estimate.interpolants([(1000, 0)] * 4, 0) is None


def _clean_decision(timing_offset, parity_offset, samples_per_symbol=4, length=1024, seed=1):
    """Decision over a noise-free start with a carrier offset, tag parity (m + parity_offset) mod 2."""
    total = 64 + length + 8
    signal = lock_sweep.artm_signal(total, seed, samples_per_symbol, None, frequency_offset=0.013,
                                    carrier_phase=1.1, timing_offset=timing_offset)
    config = fixed_settings.artm_config(samples_per_symbol, fll_shift=31)
    values, _ = open_loop_interpolants(signal.words, config)
    parities = (np.arange(len(values) // 4) + parity_offset) & 1
    last = 64 + length - 1
    return est.run_symbols(np.array(values), parities, last - length + 1, last, start=60)


@pytest.mark.parametrize("timing_offset, parity_offset, slip, flip", [
    (0.0, 0, 0, 0),
    (0.0, 1, 0, 1),
    (0.26, 0, 1, 0),
    (0.49, 1, 2, 1),
    (-0.26, 0, 3, 1),
    (-0.26, 1, 3, 0),
])
def test_clean_start_names_slip_and_flip(timing_offset, parity_offset, slip, flip):
    decision = _clean_decision(timing_offset, parity_offset)
    assert (decision.slip, decision.flip) == (slip, flip)


def test_choice_on_seeded_starts():
    lengths = (512,)
    right = 0
    either = 0
    parity = 0
    for seed in range(1, 7):
        start, rows = est.study_start((seed, 4, lengths, 12.0, 0.0, True, 100.0))
        row = next(r for r in rows if r["source"] == "raw")
        d = row["decision"]
        timing, parity_right = est.judged(row, d.slip, d.flip)
        timing2, parity2 = est.judged(row, (d.runner_up + est.ARTM_EST_SLIP_OFFSET) % 4, d.runner_up_flip)
        parity += parity_right
        right += timing and parity_right
        either += (timing and parity_right) or (timing2 and parity2)
    assert parity == 6
    assert right >= 3
    assert either >= 5
