from cwmodel import fixed_channel, fixed_settings
from cwmodel.fixed_common import (MODE_ARTM, SINE_TABLE, SEQ_FREQ_ACQ, SEQ_LOCKED, SEQ_PHASE_ACQ, SEQ_TRACK,
                                  ChannelConfig)
from cwmodel.fixed_detector import CarrierPhase, Sequencer, turn_record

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


def test_artm_lock_filter_is_one_step_slower_in_locked_only():
    # One symbol of distance 1024 and |C_q| 512 into empty filters with lock_shift 4
    expected = {(MODE_ARTM, SEQ_LOCKED): (32, 16), (MODE_ARTM, SEQ_TRACK): (64, 32),
                (MODE_ARTM, SEQ_PHASE_ACQ): (64, 32), (0, SEQ_LOCKED): (64, 32)}
    for (mode, state), filters in expected.items():
        config = ChannelConfig(mode=mode, lock_shift=4, freq_dwell=1000, phase_dwell=1000, track_dwell=1000)
        sequencer = Sequencer()
        sequencer.state = state
        sequencer.update((1024, 512), config, distance=1024)
        assert (sequencer.lock_i, sequencer.lock_q) == filters, (mode, state)

    # lock_shift 15 becomes a shift of 16
    config = ChannelConfig(mode=MODE_ARTM, lock_shift=15)
    sequencer = Sequencer()
    sequencer.state = SEQ_LOCKED
    sequencer.update((0, 1 << 17), config, distance=(1 << 20) - 1)
    assert (sequencer.lock_i, sequencer.lock_q) == (15, 2)


# Slope rule of the TRACK entry


def hold(sequencer, config, symbols=8, correlation=LOCKED_CORRELATION):
    """The first L symbols of PHASE_ACQ (8 in SOQPSK-MIL), whose steps no window counts."""
    for _ in range(symbols):
        sequencer.update(correlation, config, phase_step=1 << 30)
        assert (sequencer.slope_sum, sequencer.slope_count, sequencer.slope_ok) == (0, 0, False)


def test_slope_rule_waits_for_a_quiet_window():
    sequencer, config = sequencer_in(SEQ_PHASE_ACQ, phase_slope_limit=6400)
    hold(sequencer, config)
    for t in range(63):
        assert sequencer.update(LOCKED_CORRELATION, config, phase_step=101)[0] is None
        assert sequencer.state == SEQ_PHASE_ACQ and sequencer.time_in_state == t + 9

    # 64 steps of 101 exceed the limit, 64 of 100 meet it exactly
    sequencer.update(LOCKED_CORRELATION, config, phase_step=101)
    assert sequencer.state == SEQ_PHASE_ACQ and not sequencer.slope_ok and sequencer.slope_sum == 0
    for _ in range(63):
        sequencer.update(LOCKED_CORRELATION, config, phase_step=-100)
        assert sequencer.state == SEQ_PHASE_ACQ
    assert sequencer.slope_sum == -6300
    sequencer.update(LOCKED_CORRELATION, config, phase_step=-100)
    assert sequencer.state == SEQ_TRACK and sequencer.slope_ok


def test_slope_rule_off_at_zero_and_flag_kept_between_windows():
    sequencer, config = sequencer_in(SEQ_PHASE_ACQ, phase_slope_limit=0)
    sequencer.update(LOCKED_CORRELATION, config, phase_step=1 << 30)
    assert sequencer.state == SEQ_TRACK

    # a window that passed lets TRACK start at any later symbol, until a window fails
    sequencer, config = sequencer_in(SEQ_PHASE_ACQ, phase_slope_limit=1000)
    hold(sequencer, config, correlation=(150, 0))
    for _ in range(64):
        sequencer.update((150, 0), config, phase_step=10)
    assert sequencer.slope_ok and sequencer.state == SEQ_PHASE_ACQ
    sequencer.update((150, 0), config, phase_step=1 << 20)
    sequencer.lock_i = LOCKED_CORRELATION[0]
    sequencer.update(LOCKED_CORRELATION, config, phase_step=1 << 20)
    assert sequencer.state == SEQ_TRACK


def test_slope_sum_is_exact_beyond_32_bits():
    sequencer, config = sequencer_in(SEQ_PHASE_ACQ, phase_slope_limit=(1 << 32) - 1)
    hold(sequencer, config, correlation=(150, 0))
    for _ in range(64):
        sequencer.update((150, 0), config, phase_step=(1 << 31) - 1)
    assert not sequencer.slope_ok
    for _ in range(64):
        sequencer.update((150, 0), config, phase_step=(1 << 26) - 1)
    assert sequencer.slope_ok


def test_slope_window_restarts_on_entering_phase_acq_and_at_a_parity_flip():
    sequencer, config = sequencer_in(SEQ_FREQ_ACQ, phase_slope_limit=1000)
    config.freq_dwell = 1
    sequencer.slope_sum = 5
    sequencer.slope_ok = True
    sequencer.update((150, 0), config)
    assert sequencer.state == SEQ_PHASE_ACQ and (sequencer.slope_sum, sequencer.slope_ok) == (0, False)

    sequencer, config = sequencer_in(SEQ_PHASE_ACQ, phase_slope_limit=1000, mode=3)
    config.phase_dwell = 78
    hold(sequencer, config, correlation=(150, 0))
    for _ in range(64):
        sequencer.update((150, 0), config, phase_step=1)
    assert sequencer.slope_ok
    for _ in range(6):
        sequencer.update((150, 0), config, phase_step=1)
    assert sequencer.parity_flips == 1 and sequencer.time_in_state == 0
    assert (sequencer.slope_sum, sequencer.slope_ok) == (0, False)


def test_slope_windows_start_after_the_aid_and_its_events():
    # aid 20 and L = 10: the steps up to t = 29 count in no window, the first ends at t = 93
    sequencer, config = sequencer_in(SEQ_PHASE_ACQ, phase_slope_limit=6400, mode=1, freq_aid_dwell=20)
    hold(sequencer, config, symbols=30)
    for _ in range(63):
        sequencer.update(LOCKED_CORRELATION, config, phase_step=100)
        assert sequencer.state == SEQ_PHASE_ACQ
    assert sequencer.slope_count == 63
    sequencer.update(LOCKED_CORRELATION, config, phase_step=100)
    assert sequencer.state == SEQ_TRACK and sequencer.time_in_state == 0


def test_held_lock_gets_two_more_windows():
    # a lock that fails the slope rule runs to t + 1 = phase_dwell + 128, an unlocked one stops at phase_dwell
    for locked, mode, outcome in ((True, 0, "reacquire"), (True, 3, "parity_flip"), (False, 0, "reacquire")):
        correlation = LOCKED_CORRELATION if locked else (150, 0)
        sequencer, config = sequencer_in(SEQ_PHASE_ACQ, phase_slope_limit=1, mode=mode)
        if not locked:
            sequencer.lock_i = 0
        config.phase_dwell = 100
        last = 100 + (128 if locked else 0)
        distance = correlation[0]
        for _ in range(last - 1):
            assert sequencer.update(correlation, config, distance, phase_step=1000)[0] is None
        assert sequencer.update(correlation, config, distance, phase_step=1000)[0] == outcome

    # a window that passes in the extension lets TRACK start
    sequencer, config = sequencer_in(SEQ_PHASE_ACQ, phase_slope_limit=64 * 1000)
    config.phase_dwell = 100
    hold(sequencer, config)
    for _ in range(128):
        sequencer.update(LOCKED_CORRELATION, config, phase_step=1001)
    assert sequencer.state == SEQ_PHASE_ACQ and sequencer.time_in_state == 136
    for _ in range(64):
        sequencer.update(LOCKED_CORRELATION, config, phase_step=1000)
    assert sequencer.state == SEQ_TRACK


# Symbol-domain carrier phase


def test_carrier_phase_turns_records_three_symbols_later():
    phase = CarrierPhase()
    turns = []
    for n in range(8):
        turns.append(phase.turn())
        phase.update(SEQ_PHASE_ACQ, 1000 * (n + 1), False)
    assert turns == [0, 0, 0, 1000, 3000, 6000, 10000, 15000]

    # FREQ_ACQ holds, the entry clears, and the three records after the entry keep the older values
    phase.update(SEQ_FREQ_ACQ, 5, False)
    assert phase.value == 36000
    phase.update(SEQ_TRACK, 5, True)
    assert [phase.turn()] + phase.history[1:] == [36000, 36000, 0]
    phase.update(SEQ_LOCKED, -1, False)
    assert phase.value == (1 << 32) - 1


def test_restart_clears_theta_but_not_the_turns_in_flight():
    channel = fixed_channel.FixedChannel(fixed_settings.soqpsk_config(), fixed_settings.coefficient_image())
    for step in (100, 200, 300):
        channel.carrier_phase.update(SEQ_TRACK, step, False)
    channel._enter_freq_acq(keep_timing=True)
    assert channel.carrier_phase.value == 0
    assert channel.carrier_phase.history == [100, 300, 600]


def test_turn_of_zero_goes_through_the_table():
    # cos and sin of R = 0 are T[255] = 16383 and T[0] = 50, half a table step off zero
    assert turn_record(((16000, 0), (0, 0)), 0) == ((15999, -49), (0, 0))

    # a quarter turn reads cos = -T[0] and sin = T[255]
    i = (16000 * -50 + 8000 * 16383 + 8192) >> 14
    q = (8000 * -50 - 16000 * 16383 + 8192) >> 14
    assert turn_record(((16000, 8000),), 1 << 30) == ((i, q),) == ((7951, -16023),)

    # an eighth of a turn back takes Q past 16 bits, so it saturates
    cos, sin = SINE_TABLE[128], -SINE_TABLE[127]
    i = (32767 * cos + 32767 * sin + 8192) >> 14
    assert turn_record(((32767, 32767),), 7 << 29) == ((i, 32767),) == ((142, 32767),)
