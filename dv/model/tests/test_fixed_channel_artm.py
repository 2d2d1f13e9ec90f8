import numpy as np
import pytest

from cwmodel import fixed_artm, fixed_channel, fixed_common, fixed_pcmfm, fixed_settings, lock_sweep
from cwmodel.fixed_common import SEQ_LOCKED, SEQ_PHASE_ACQ
from cwmodel.fixed_detector import turn_record


def _open_loop(samples_per_symbol, **overrides):
    return fixed_settings.open_loop(fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0)).copy(**overrides)


def _run(signal, config, epochs=()):
    return fixed_channel.run_channel(signal.words, config, fixed_settings.artm_coefficient_image(), epochs)


# Settings


@pytest.mark.parametrize("samples_per_symbol", [8, 4])
def test_settings(samples_per_symbol):
    config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0)
    assert config.mode == fixed_common.MODE_ARTM
    assert config.counter_step == round(4 / samples_per_symbol * 2**31)
    assert config.counter_reciprocal == round(2**45 / config.counter_step)
    assert config.tap_count == [16, 12, 8, 16] and config.tap_start == [0, 0, 0, 0]
    assert config.mf_shift == 12 and config.artm_energy_gain == 31475
    assert config.traceback_depth == 48
    assert 0 < config.lock_off_threshold < config.lock_on_threshold < 1 << 20

    image = fixed_settings.artm_coefficient_image()
    slots = fixed_artm.artm_settings().slots
    for slot, taps in slots.items():
        assert fixed_common.unpack_slot(image, slot)[: len(taps)] == [int(t) for t in taps]
    assert fixed_common.unpack_slot(image, 0) == fixed_common.unpack_slot(fixed_settings.coefficient_image(), 0)


# Open loop against the stand-alone detector


@pytest.mark.parametrize("samples_per_symbol", [8, 4])
def test_open_loop_matches_detector(samples_per_symbol):
    signal = lock_sweep.artm_signal(400, 5, samples_per_symbol, carrier_phase=0.0, timing_offset=0.0)
    result = _run(signal, _open_loop(samples_per_symbol))

    # The channel's interpolants through the stand-alone records and trellis
    x = np.array(result.trace.interpolants, dtype=np.int64)[None]
    settings = fixed_artm.artm_settings()
    count = result.symbols - 8
    records = fixed_artm.records_from_interpolants(x, settings, count)
    assert [tuple(r) for r in result.trace.mf_records[:count]] == [
        tuple(tuple(int(v) for v in pulse) for pulse in records[0, n]) for n in range(count)]

    # With the loops open Theta stays 0, and the turn by 0 still goes through the sine table
    assert not any(result.trace.record_turn)
    turned = np.array([[turn_record(r, 0) for r in result.trace.mf_records[:count]]], dtype=np.int64)
    run = fixed_artm.run_artm(turned, settings.energy_gain, depth=48)
    for n in range(count):
        step = result.trace.decisions[n]
        assert step.correlation == tuple(int(v) for v in run.steps[n].correlation[0])
        assert step.timing_error == int(run.steps[n].timing_error[0])
        assert step.best_state == int(run.best[0, n])

    handed = len(result.bits) // 2
    assert handed > 300
    assert np.array_equal(result.bit_values, run.bits[0, : 2 * handed])
    assert np.array_equal(result.bit_values[20:], signal.bits[20 : 2 * handed])


def test_two_bits_per_symbol_share_flags():
    signal = lock_sweep.artm_signal(300, 6, 8, carrier_phase=0.0, timing_offset=0.0)
    result = _run(signal, _open_loop(8))
    bits = result.bits
    assert len(bits) % 2 == 0
    for first, second in zip(bits[::2], bits[1::2]):
        assert first.symbol == second.symbol
        assert (first.reliability, first.locked) == (second.reliability, second.locked)
        assert second.discontinuity == 0
    assert bits[0].discontinuity == 1
    assert not any(bit.discontinuity for bit in bits[2::2])


def test_loops_closed_clean_signal():
    signal = lock_sweep.artm_signal(900, 8, 8, carrier_phase=0.7, timing_offset=0.05, frequency_offset=0.001)
    config = fixed_settings.artm_config(8, artm_acq_enable=0, fll_shift=31, freq_dwell=64)
    result = _run(signal, config)
    lock = result.first_locked_symbol()
    assert lock is not None and lock < 500
    rate = lock_sweep.error_rate_after(result, signal.bits, lock)
    assert rate == 0.0
    assert max(result.trace.metric_spread) < 1 << 21


# Parity retry


def _retry_case(parity_offset):
    signal = lock_sweep.artm_signal(1100, 3, 8, ebn0_db=12, carrier_phase=0.5, timing_offset=0.05,
                                    frequency_offset=0.001, fade=(0, 420))
    config = fixed_settings.artm_config(8, artm_acq_enable=0, parity_offset=parity_offset, fll_shift=31, freq_dwell=100,
                                        phase_dwell=300)
    return signal, config, _run(signal, config)


def test_parity_retry_flips_once_then_locks():
    signal, config, result = _retry_case(1)
    states = result.trace.states
    tags = result.trace.tags
    assert result.parity_flips == 1 and result.reacquisitions == 0
    assert result.parity_offset == 0

    # The dwell runs out at symbol n, and the event of n + 8 carries the flip and the flush
    flips = [event for event in result.trace.events if event.parity_flip]
    assert len(flips) == 1
    n = flips[0].source
    assert states[n] == SEQ_PHASE_ACQ and states[n + 1] == SEQ_PHASE_ACQ
    assert flips[0].flush
    application = result.trace.application_index[n + 8]
    first = next(m for m, b in enumerate(result.trace.basepoints) if b >= application)
    for m, tag in enumerate(tags[1:], start=1):
        offset = (tag.parity - m) & 1
        assert offset == (1 if m < first else 0), f"symbol {m}"
        assert tag.flush == (m == first), f"symbol {m}"

    lock = result.first_locked_symbol()
    assert lock is not None and lock > first
    assert lock_sweep.error_rate_after(result, signal.bits, lock) < 0.01
    discontinuities = [bit.symbol for bit in result.bits if bit.discontinuity]
    assert discontinuities == [0, first]


def test_retry_spent_then_reacquires():
    signal = lock_sweep.artm_signal(900, 4, 8, ebn0_db=12, fade=(0, 900))
    config = fixed_settings.artm_config(8, artm_acq_enable=0, fll_shift=31, freq_dwell=50, phase_dwell=150)
    result = _run(signal, config)
    states = result.trace.states
    flips = [event.source for event in result.trace.events if event.parity_flip]
    reacquisitions = [n for n in range(len(states) - 1) if states[n] == SEQ_PHASE_ACQ and states[n + 1] != SEQ_PHASE_ACQ]

    # FREQ_ACQ 50, PHASE_ACQ 150 with a flip, PHASE_ACQ 150 more, then back to FREQ_ACQ
    assert flips[0] == 50 + 149
    assert reacquisitions[0] == flips[0] + 150
    assert result.reacquisitions == len(reacquisitions)
    assert len(flips) == len(reacquisitions) or len(flips) == len(reacquisitions) + 1
    assert SEQ_LOCKED not in states


def test_retry_stays_off_outside_artm():
    config = fixed_settings.soqpsk_config(fixed_common.MODE_SOQPSK_MIL, 4, freq_dwell=20, phase_dwell=40,
                                          lock_on_threshold=(1 << 20) - 1)
    words = [0] * (4 * 400)
    result = fixed_channel.run_channel(words, config, fixed_settings.coefficient_image())
    assert result.parity_flips == 0 and result.reacquisitions > 0


# Ranges


def test_metric_spread_near_full_scale():
    signal = lock_sweep.artm_signal(600, 9, 8, ebn0_db=12, carrier_phase=0.2, timing_offset=0.05, level=1.45)
    config = fixed_settings.artm_config(8, artm_acq_enable=0, agc_enable=0, agc_gain_init=8192, fll_shift=31,
                                     freq_dwell=64)
    result = _run(signal, config)
    records = np.abs(np.array(result.trace.mf_records, dtype=np.int64))
    assert records.max() >= 20000
    assert max(result.trace.metric_spread) < 1 << 21


# Slips at epochs
# ARTM at 4 samples per symbol, half a symbol late, enters cell 0 with a slip of 2 as it leaves FREQ_ACQ. The
# epochs after it run at 5.2 samples per symbol, where the slip would land between the on-time interpolant of
# m_e + 8 and the end of a SOQPSK-MIL window at 34.

SLIP_SAMPLES_PER_SYMBOL = 5.2


@pytest.fixture(scope="module")
def slip_frame():
    config = fixed_settings.artm_config(4)
    signal = lock_sweep.artm_signal(config.freq_dwell + 160, 1, 4, ebn0_db=20, frequency_offset=0.0005,
                                    timing_offset=0.5)
    plain = _run(signal, config)
    entry = next(n for n, event in enumerate(plain.trace.events) if event is not None and event.slip)
    assert plain.trace.events[entry].slip == 2 and len(plain.trace.discarded) == 2
    step, reciprocal = fixed_settings.counter_registers(SLIP_SAMPLES_PER_SYMBOL)
    mil = fixed_settings.soqpsk_config(fixed_common.MODE_SOQPSK_MIL, 4)
    mil = mil.copy(counter_step=step, counter_reciprocal=reciprocal, tap_count=[*mil.tap_count[:3], 19],
                   tap_start=[*mil.tap_start[:3], 15])
    artm = config.copy(counter_step=step, counter_reciprocal=reciprocal)
    return signal, config, entry, mil, artm


def test_slip_dropped_in_another_mode(slip_frame):
    signal, config, entry, mil, _ = slip_frame
    result = _run(signal, config, [fixed_channel.Epoch(entry + 1, mil)])
    assert result.trace.discarded == []


@pytest.mark.parametrize("length", [1, 4, 7])
def test_slip_dropped_across_a_short_epoch(slip_frame, length):
    signal, config, entry, mil, artm = slip_frame
    epochs = [fixed_channel.Epoch(entry + 1, mil), fixed_channel.Epoch(entry + 1 + length, artm)]
    result = _run(signal, config, epochs)
    assert result.trace.discarded == []


def test_slip_kept_across_an_artm_epoch(slip_frame):
    signal, config, entry, _, artm = slip_frame
    result = _run(signal, config, [fixed_channel.Epoch(entry + 1, artm)])
    assert len(result.trace.discarded) == 2


def test_artm_pulse_cut_to_16_taps(slip_frame):
    signal, config, entry, _, artm = slip_frame
    long = artm.copy(tap_count=[*artm.tap_count[:3], 19], tap_start=[*artm.tap_start[:3], 15])
    result = _run(signal, config, [fixed_channel.Epoch(entry + 1, long)])
    assert len(result.trace.discarded) == 2
