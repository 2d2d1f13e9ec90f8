import numpy as np
import pytest

from cwmodel import ber_fixed, fixed_detector, soqpsk_class, waveforms

# Clean open-loop starts (seed, first symbol, quarter turns) that the former trellis, with theta = 0 in both
# states, decoded one symbol late for their whole length
FORMER_LATE_STARTS = [
    (waveforms.SOQPSK_MIL, 5, 0, 2),
    (waveforms.SOQPSK_MIL, 6, 1, 2),
    (waveforms.SOQPSK_MIL, 5, 3, 0),
    (waveforms.SOQPSK_TG, 5, 1, 0),
    (waveforms.SOQPSK_TG, 6, 2, 0),
    (waveforms.SOQPSK_TG, 5, 3, 1),
]

# BER frames at 9 dB with noise from symbol 0 (ber_fixed seed 1) that the former trellis started one symbol
# late. MIL frame 93 then slipped three times, the others once.
FORMER_LATE_FRAMES = [(waveforms.SOQPSK_MIL, 93), (waveforms.SOQPSK_MIL, 51), (waveforms.SOQPSK_TG, 5)]


def _late_symbols(alpha):
    return np.concatenate(([0], alpha[:-1]))


def _sign_states(alpha):
    states = [0]
    for symbol in alpha.tolist():
        states.append((states[-1] + symbol + 1) & 1)
    return np.array(states[:-1])


# Mechanism


def test_every_path_keeps_its_class():
    rng = np.random.default_rng(21)
    trellis = fixed_detector.SoqpskTrellis()
    for count in range(1, 300):
        y0 = tuple(int(v) for v in rng.integers(-20000, 20000, 2))
        y1 = tuple(int(v) for v in rng.integers(-20000, 20000, 2))
        trellis.step(y0, y1, (0, 0), 0)
        for state in range(4):
            assert soqpsk_class.path_class(trellis.theta[state], state & 1, count) == state >> 1


@pytest.mark.parametrize("mode, fit", [(waveforms.SOQPSK_MIL, 0.576), (waveforms.SOQPSK_TG, 0.618)])
def test_one_symbol_late_data_is_the_other_class_and_fits_only_partly(mode, fit):
    bits = np.random.default_rng(3).integers(0, 2, 4000).astype(np.int8)
    alpha = waveforms.soqpsk_precode(bits)
    late = _late_symbols(alpha)

    # a valid sequence on the sign states one symbol later, in the other class
    signs = np.concatenate(([0], _sign_states(alpha)[:-1]))
    assert np.all((late == 0) | (late == 1 - 2 * signs))
    phase = np.concatenate(([0], np.cumsum(alpha)[:-1]))
    late_phase = np.concatenate(([0], np.cumsum(late)[:-1]))
    count = np.arange(alpha.size)
    assert np.all((phase + _sign_states(alpha) + count) % 2 == 0)
    assert np.all((late_phase + signs + count)[1:] % 2 == 1)

    modulation = waveforms.modulation(mode)
    received = waveforms.cpm_phase(alpha, modulation, 16)
    hypothesis = waveforms.cpm_phase(late, modulation, 16)
    correlation = np.exp(1j * (received - hypothesis))[800:60000].mean()
    assert correlation.real == pytest.approx(fit, abs=0.01)
    assert abs(correlation.imag) < 0.01


# Cases that went one symbol late before both classes were kept


@pytest.mark.parametrize("mode, seed, first_symbol, quarter_turns", FORMER_LATE_STARTS)
def test_fresh_trellis_on_a_turned_carrier_is_not_one_symbol_late(mode, seed, first_symbol, quarter_turns):
    start = soqpsk_class.fresh_start(mode, seed, first_symbol, quarter_turns)
    assert start.errors[0] == 0, start.errors


@pytest.mark.parametrize("mode, frame", FORMER_LATE_FRAMES)
def test_noisy_start_does_not_settle_one_symbol_late(mode, frame):
    _, _, errors, slipped = soqpsk_class.noisy_start((mode, 9.0, frame))
    assert slipped == 0
    assert errors < 10


@pytest.mark.parametrize("mode", [waveforms.SOQPSK_MIL, waveforms.SOQPSK_TG])
def test_quarter_turn_in_tracking_costs_a_burst_not_a_slip(mode):
    step = soqpsk_class.quarter_turn_step(mode, seed=1)
    assert step.errors[0] == 0, step.errors
    assert step.burst < 50
    assert step.timing_integrator < 1_000_000


@pytest.mark.parametrize(("mode", "seed"), [
    pytest.param(waveforms.SOQPSK_MIL, 1, id="soqpsk_mil"),
    pytest.param(waveforms.SOQPSK_TG, 2, id="soqpsk_tg", marks=pytest.mark.xfail(
        strict=False, reason="the wrong class winds I_timing past the 300 ppm limit of SOQPSK-TG before the "
                             "other class takes the lead, so the lock is lost")),
])
def test_quarter_turn_with_the_timing_limit_keeps_the_lock(mode, seed):
    settings = soqpsk_class.step_settings(mode, timing_limit=True)
    step = soqpsk_class.quarter_turn_step(mode, seed=seed, settings=settings)
    assert step.lock_losses == [], step
    assert step.takeover is not None
