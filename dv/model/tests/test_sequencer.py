from cwmodel import fixed_channel, fixed_settings
from cwmodel.fixed_common import SEQ_FREQ_ACQ, SEQ_LOCKED, SEQ_PHASE_ACQ, SEQ_TRACK, ChannelConfig
from cwmodel.fixed_detector import Sequencer

LOCKED_CORRELATION = (20000, 0)


def sequencer_in(state, **fields):
    config = ChannelConfig(lock_off_threshold=100, lock_on_threshold=200, freq_dwell=1000, phase_dwell=1000,
                           track_dwell=1000, **fields)
    sequencer = Sequencer()
    sequencer.state = state
    sequencer.lock_i = LOCKED_CORRELATION[0]
    return sequencer, config


def test_timing_limit_ends_track_and_locked():
    for state in (SEQ_TRACK, SEQ_LOCKED):
        sequencer, config = sequencer_in(state, timing_limit=1000)
        assert sequencer.update(LOCKED_CORRELATION, config, timing_integrator=1000)[0] is None
        assert sequencer.state == state
        assert sequencer.update(LOCKED_CORRELATION, config, timing_integrator=-1001)[0] == "loss"
        assert sequencer.state == SEQ_FREQ_ACQ and sequencer.lock_losses == 1


def test_timing_limit_zero_is_off_and_phase_acq_ignores_it():
    sequencer, config = sequencer_in(SEQ_LOCKED, timing_limit=0)
    assert sequencer.update(LOCKED_CORRELATION, config, timing_integrator=-(1 << 31))[0] is None
    sequencer, config = sequencer_in(SEQ_PHASE_ACQ, timing_limit=1)
    assert sequencer.update((150, 0), config, timing_integrator=1 << 30)[0] is None
    assert sequencer.state == SEQ_PHASE_ACQ


def test_most_negative_integrator_exceeds_the_largest_limit():
    sequencer, config = sequencer_in(SEQ_TRACK, timing_limit=(1 << 31) - 1)
    assert sequencer.update(LOCKED_CORRELATION, config, timing_integrator=(1 << 31) - 1)[0] is None
    assert sequencer.update(LOCKED_CORRELATION, config, timing_integrator=-(1 << 31))[0] == "loss"


def test_loss_clears_the_timing_integrator_and_a_restart_keeps_it():
    channel = fixed_channel.FixedChannel(fixed_settings.soqpsk_config(), fixed_settings.coefficient_image())
    channel.loops.phase_integrator = 5
    channel.loops.timing_integrator = 7
    channel._enter_freq_acq(keep_timing=True)
    assert (channel.loops.phase_integrator, channel.loops.timing_integrator) == (0, 7)
    channel.loops.phase_integrator = 5
    channel._enter_freq_acq()
    assert (channel.loops.phase_integrator, channel.loops.timing_integrator) == (0, 0)
