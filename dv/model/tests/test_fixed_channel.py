import math
import time

import numpy as np
import pytest

from cwmodel import channel, float_detector, pulses, waveforms
from cwmodel import fixed_channel, fixed_common, fixed_detector, fixed_front, fixed_settings

SPS = 4


def _received(num_symbols, seed, **impairments):
    bits = np.random.default_rng(seed).integers(0, 2, num_symbols).astype(np.int8)
    sent = waveforms.transmit(waveforms.SOQPSK_MIL, bits, 16)
    config = channel.ChannelConfig(output_sps=SPS, seed=seed, **impairments)
    received = channel.apply_channel(sent, config)
    samples = [(int(s.real), int(s.imag)) for s in received.samples]
    return bits, samples


# Building blocks


def test_sine_table_against_cosine():
    for phase in range(0, 1 << 32, 0x00C00000 + 12345):
        cos, sin = fixed_common.nco_cos_sin(phase)
        angle = 2 * math.pi * ((phase >> 22) + 0.5) / 1024
        assert abs(cos - 16383 * math.cos(angle)) <= 1.0
        assert abs(sin - 16383 * math.sin(angle)) <= 1.0


def test_farrow_is_the_lagrange_cubic():
    rng = np.random.default_rng(3)
    for _ in range(500):
        a, c0, c1, c2 = (int(v) for v in rng.integers(-700, 700, 4))
        mu = int(rng.integers(0, 65536))
        m = mu / 65536
        exact = (-a * m * (m - 1) * (m - 2) / 6 + c0 * (m + 1) * (m - 1) * (m - 2) / 2
                 - c1 * (m + 1) * m * (m - 2) / 2 + c2 * (m + 1) * m * (m - 1) / 6)
        assert abs(fixed_front.farrow(a, c0, c1, c2, mu) - exact) <= 1.5
    assert fixed_front.farrow(5, -1000, 7, 9, 0) == -1000


def test_hypotheses_match_table_3_1():
    rng = np.random.default_rng(4)
    for _ in range(200):
        y0 = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
        y1 = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
        table = fixed_detector.hypotheses(y0, y1)
        for alpha in (-1, 0, 1):
            exact = complex(*y0) * np.conj(pulses.SOQPSK_BETA0[alpha + 1]) + complex(*y1) * np.conj(
                pulses.SOQPSK_BETA1[alpha + 1])
            assert abs(complex(*table[alpha + 1]) - exact) <= 2.5
            assert all(-(1 << 17) <= v < (1 << 17) for v in table[alpha + 1])


def test_counter_gives_two_interpolants_in_one_sample():
    counter = fixed_front.InterpolatorCounter()
    config = fixed_common.ChannelConfig(counter_step=3 << 30, counter_reciprocal=round(2**45 / (3 << 30)))
    counts = [len(counter.step(config, 0)[1]) for _ in range(8)]
    assert counts == [2, 1, 2, 1, 2, 1, 2, 1]


def test_modular_metrics_survive_wrap():
    trellis = fixed_detector.SoqpskTrellis()
    trellis.metric = [(1 << 24) - 5, (1 << 24) - 10] * 2
    result = trellis.step((100, 0), (0, 0), (0, 0), 0)
    assert trellis.metric == [(1 << 24) - 5, 95, 90, (1 << 24) - 5]
    assert result.decisions == (0, 1, 1, 1)
    assert result.best_state == 1
    assert result.margins == (5, 5, 15, 5)


# Derotator and matched filters against floating point


@pytest.fixture(scope="module")
def open_loop_run():
    bits, samples = _received(600, seed=11, carrier_phase=0.7)
    config = fixed_settings.open_loop(fixed_settings.soqpsk_config(nco_frequency_init=-0x00400000))
    result = fixed_channel.run_channel(samples, config, fixed_settings.coefficient_image())
    return bits, samples, config, result


def test_derotator_within_quantization(open_loop_run):
    _, samples, _, result = open_loop_run
    trace = result.trace
    x = np.array([complex(*s) for s in trace.agc])
    phase = 2 * np.pi * (np.array(trace.nco_phase, dtype=float) / 2**32)
    expected = x * np.exp(-1j * phase)
    error = np.abs(trace.derotated_complex() - expected)
    bound = np.abs(x) * (np.pi / 1024 + 2 / 16384) + 1.0
    assert np.all(error <= bound)


def test_matched_filters_within_rounding(open_loop_run):
    _, _, config, result = open_loop_run
    trace = result.trace
    x = trace.interpolants_complex()
    taps = fixed_detector.pulse_taps(fixed_settings.coefficient_image(), config)
    for m, record in enumerate(trace.mf_records):
        for (start, pulse), value in zip(taps, record):
            if not pulse:
                assert value == (0, 0)
                continue
            exact = np.dot(x[4 * m + start : 4 * m + start + len(pulse)], pulse) / 2**config.mf_shift
            assert abs(value[0] - exact.real) <= 0.5 and abs(value[1] - exact.imag) <= 0.5


def test_open_loop_bits_match_float_detector(open_loop_run):
    bits, _, config, result = open_loop_run

    # The open-loop NCO turns the signal, so the float detector gets the interpolants rotated back
    x = result.trace.interpolants_complex()
    phase = 2 * np.pi * np.array(result.trace.nco_phase, dtype=float)[: x.size] / 2**32
    pulse_set = fixed_settings.soqpsk_taps(fixed_common.MODE_SOQPSK_MIL)
    pam = pulses.PamPulses(waveforms.SOQPSK_MIL, SPS, np.array(pulse_set["g0"], float),
                           np.array(pulse_set["g1"], float), np.array(pulse_set["early_late"], float))
    detector = float_detector.SoqpskPamDetector(pam, traceback_depth=config.traceback_depth)
    decided = detector.detect(x * np.exp(1j * phase) * np.exp(-0.7j), len(result.bits)).bits
    assert np.count_nonzero(decided[:500] != bits[:500]) == 0


# Closed loops


@pytest.fixture(scope="module")
def closed_loop_run():
    bits, samples = _received(4000, seed=3, carrier_phase=2.1, frequency_offset=0.002, timing_offset=0.0)
    config = fixed_settings.quick_lock(fixed_settings.soqpsk_config())
    return bits, fixed_channel.run_channel(samples, config, fixed_settings.coefficient_image()), config


def test_closed_loop_locks_and_returns_the_bits(closed_loop_run):
    bits, result, config = closed_loop_run
    lock = result.first_locked_symbol()
    assert lock is not None and lock < 3000
    assert result.lock_losses == 0

    # Bit n is symbol n, handed out D to D + 7 symbols later. Timing slips while the carrier still turns
    # shift the symbol count, so the offset to the transmitter is found once after lock.
    out = result.bit_values
    assert result.symbols - config.traceback_depth - 8 <= out.size <= result.symbols - config.traceback_depth
    settled = lock + 64
    length = out.size - settled - 16
    errors = {offset: np.count_nonzero(out[settled : settled + length]
                                       != bits[settled + offset : settled + offset + length])
              for offset in range(-16, 17)}
    assert min(errors.values()) == 0
    assert np.all(result.locked_flags[settled:] == 1)
    assert [b.symbol for b in result.bits] == list(range(out.size))
    assert result.discontinuities[0] == 1 and np.count_nonzero(result.discontinuities) == 1


def test_closed_loop_tracks_the_carrier(closed_loop_run):
    _, result, _ = closed_loop_run
    frequency = np.array(result.trace.nco_frequency[-4000:], dtype=float) * SPS / 2**32
    assert abs(np.mean(frequency) - 0.002) < 2e-4
    correlation = np.array([d.correlation for d in result.trace.decisions[-500:]])
    assert abs(np.mean(correlation[:, 1])) < 0.05 * np.mean(correlation[:, 0])


def _theta_from_trace(result, config, restarts=()):
    """Theta(n) rebuilt from the states and decided correlations of the trace, by the rules of numerics."""
    trace = result.trace
    theta = []
    value = 0
    for n, state in enumerate(trace.states):
        if n in restarts:
            value = 0
        tracking = state in (fixed_common.SEQ_TRACK, fixed_common.SEQ_LOCKED)
        gain = ((config.phase_kp_trk_mant, config.phase_kp_trk_shift) if tracking
                else (config.phase_kp_acq_mant, config.phase_kp_acq_shift))
        following = trace.states[n + 1] if n + 1 < len(trace.states) else result.state
        entered = following == fixed_common.SEQ_FREQ_ACQ and n + 1 not in restarts
        if entered and state != fixed_common.SEQ_FREQ_ACQ:
            value = 0
        elif state != fixed_common.SEQ_FREQ_ACQ:
            step = fixed_detector.loop_gain(trace.decisions[n].correlation[1], *gain)
            value = (value + step) % (1 << 32)
        theta.append(value)
    return theta


def test_theta_takes_the_proportional_step_and_turns_three_records_later(closed_loop_run):
    _, result, config = closed_loop_run
    trace = result.trace
    assert trace.theta == _theta_from_trace(result, config)
    assert trace.record_turn == [0, 0, 0] + trace.theta[:-3]
    assert len(set(trace.theta)) > 1000

    # the NCO phase moves by the frequency alone
    phase = np.array(trace.nco_phase, dtype=np.int64)
    frequency = np.array(trace.nco_frequency, dtype=np.int64)
    assert np.array_equal((phase[1:] - phase[:-1]) % (1 << 32), frequency[:-1] % (1 << 32))


def test_restart_clears_theta_and_keeps_the_turns_in_flight():
    _, samples = _received(1500, seed=3, carrier_phase=2.1, frequency_offset=0.002, timing_offset=0.0)
    config = fixed_settings.quick_lock(fixed_settings.soqpsk_config())
    restart = config.copy(counter_step=config.counter_step + 1)
    result = fixed_channel.run_channel(samples, config, fixed_settings.coefficient_image(),
                                       epochs=[fixed_channel.Epoch(900, restart)])
    trace = result.trace
    assert trace.states[899] == fixed_common.SEQ_LOCKED and trace.states[900] == fixed_common.SEQ_FREQ_ACQ
    assert trace.theta[899] != 0 and trace.theta[900] == 0
    assert trace.record_turn[900:903] == trace.theta[897:900]
    assert trace.record_turn[903] == 0
    assert trace.theta == _theta_from_trace(result, config, restarts=(900,))


def test_events_apply_six_samples_after_the_basepoint(closed_loop_run):
    _, result, _ = closed_loop_run
    for m, basepoint in enumerate(result.trace.basepoints[:200]):
        assert result.trace.application_index[m] == basepoint + fixed_common.FEEDBACK_GAP
    gaps = np.diff(result.trace.basepoints)
    assert np.all(gaps >= 2)


def test_flush_hands_out_the_old_trellis_first():
    _, samples = _received(600, seed=5)
    config = fixed_settings.open_loop(fixed_settings.soqpsk_config())
    epoch = fixed_channel.Epoch(symbol=300, config=config.copy(traceback_depth=24))
    result = fixed_channel.run_channel(samples, config, fixed_settings.coefficient_image(), epochs=[epoch])
    symbols = [b.symbol for b in result.bits]
    assert symbols == list(range(len(symbols)))
    assert result.bits[300].discontinuity == 1
    assert result.epoch_starts == [300]
    assert result.trace.tags[300].flush == 1 and result.trace.tags[300].epoch == 1


def test_speed_of_a_long_run():
    _, samples = _received(4000, seed=9)
    start = time.perf_counter()
    fixed_channel.run_channel(samples * 2, fixed_settings.soqpsk_config(), fixed_settings.coefficient_image())
    assert time.perf_counter() - start < 30


@pytest.mark.parametrize("samples_per_symbol", [6.4, 8.0])
def test_closed_loop_at_other_rates(samples_per_symbol):
    bits = np.random.default_rng(4).integers(0, 2, 3000).astype(np.int8)
    sent = waveforms.transmit(waveforms.SOQPSK_MIL, bits, 16)
    received = channel.apply_channel(sent, channel.ChannelConfig(
        output_sps=samples_per_symbol, seed=4, carrier_phase=1.0, frequency_offset=0.002, timing_offset=0.3,
        rate_error_ppm=-100, ebn0_db=20))
    samples = [(int(s.real), int(s.imag)) for s in received.samples]
    config = fixed_settings.quick_lock(fixed_settings.soqpsk_config(samples_per_symbol=samples_per_symbol))
    result = fixed_channel.run_channel(samples, config, fixed_settings.coefficient_image())
    lock = result.first_locked_symbol()
    assert lock is not None and result.lock_losses == 0

    out = result.bit_values
    settled = lock + 64
    length = out.size - settled - 16
    errors = min(np.count_nonzero(out[settled : settled + length] != bits[settled + d : settled + d + length])
                 for d in range(-16, 17))
    assert errors == 0


def test_tg_closed_loop():
    bits = np.random.default_rng(3).integers(0, 2, 3000).astype(np.int8)
    sent = waveforms.transmit(waveforms.SOQPSK_TG, bits, 16)
    received = channel.apply_channel(sent, channel.ChannelConfig(output_sps=SPS, seed=3, carrier_phase=1.0,
                                                                 frequency_offset=0.002, ebn0_db=14))
    samples = [(int(s.real), int(s.imag)) for s in received.samples]
    config = fixed_settings.quick_lock(fixed_settings.soqpsk_config(fixed_common.MODE_SOQPSK_TG))
    assert config.tap_start == [12, 10, 0, 12] and config.tap_count == [12, 12, 0, 12]
    result = fixed_channel.run_channel(samples, config, fixed_settings.coefficient_image())
    lock = result.first_locked_symbol()
    assert lock is not None and result.lock_losses == 0

    out = result.bit_values
    settled = lock + 64
    length = out.size - settled - 16
    errors = min(np.count_nonzero(out[settled : settled + length] != bits[settled + d : settled + d + length])
                 for d in range(-16, 17))
    assert errors <= 2


def test_agc_settles_on_the_reference():
    config = fixed_common.ChannelConfig(agc_enable=1, agc_gain_init=4096, agc_reference=1 << 19,
                                        agc_window_log2=6, agc_attack_shift=10, agc_decay_shift=11)
    agc = fixed_front.Agc(config)
    for j in range(20000):
        angle = 0.3 * j
        agc.process(j, (int(1500 * math.cos(angle)), int(1500 * math.sin(angle))), config, False)
    assert abs(agc.gain - 4096 * 724 / 1500) < 8
    assert all(update[0] % 64 == 63 for update in agc.updates)


def test_agc_limits_and_epoch_window():
    config = fixed_common.ChannelConfig(agc_enable=1, agc_gain_init=4096, agc_gain_min=5000, agc_gain_max=3000,
                                        agc_reference=1 << 22, agc_window_log2=2, agc_decay_shift=0)
    agc = fixed_front.Agc(config)
    for j in range(4):
        agc.process(j, (100, 0), config, False)
    assert agc.gain == 3000

    # An epoch switch after the first sample of a window skips that window's update
    for j in range(4, 8):
        agc.process(j, (100, 0), config, False, epoch_switch=j == 5)
    assert [update[0] for update in agc.updates] == [3]
