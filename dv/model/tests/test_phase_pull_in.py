import pytest

from cwmodel import fixed_channel, phase_pull_in
from cwmodel.fixed_common import SEQ_LOCKED

MARGIN_MIN = 45.0


@pytest.mark.parametrize("mode", list(phase_pull_in.MODES))
def test_recommended_gains_keep_45_degrees(mode):
    config = phase_pull_in.MODES[mode].config()
    delay = phase_pull_in.integrator_delay(config, mode)
    for acquisition in (True, False):
        kp, ki = phase_pull_in.loop_gains(config, mode, acquisition)
        margin, _, stable = phase_pull_in.loop_margin(kp, ki, phase_pull_in.MODES[mode].delay, delay)
        assert stable and margin >= MARGIN_MIN, f"{mode}, acquisition {acquisition}: {margin:.1f} degrees"


def test_margin_of_a_known_loop():
    # A first-order loop with a pure delay crosses over near Kp. The accumulator gives back half a symbol of
    # the delay, so the margin is 90 degrees less Kp * (D - 1/2) radians.
    margin, crossover, stable = phase_pull_in.loop_margin(0.1, 0.0, 3, 11)
    assert stable and abs(crossover - 0.1) < 0.01
    assert abs(margin - (90 - 2.5 * 0.1 * 57.3)) < 0.5
    assert not phase_pull_in.loop_margin(0.7, 0.0, 3, 11)[2]
    assert phase_pull_in.loop_margin(0.7, 0.0, 3, 11)[0] < 0


@pytest.mark.parametrize("offset", [0.02, -0.02])
def test_phase_loop_alone_pulls_in_two_percent(offset):
    config = phase_pull_in.MODES["soqpsk_mil"].config().copy(fll_shift=31, freq_disc_enable=0, freq_dwell=16)
    words = phase_pull_in.received_words("soqpsk_mil", 900, 11, offset, 12.0)
    result = fixed_channel.run_channel(words, config, phase_pull_in.MODES["soqpsk_mil"].image())
    lock = result.first_locked_symbol()
    assert lock is not None and lock < 700
    assert all(state == SEQ_LOCKED for state in result.trace.states[lock:])
    carried = result.trace.events[-1].phase_integrator * 4 / 2**32
    assert abs(carried - offset) < 0.001
