import numpy as np
import pytest

from cwmodel import acquisition, channel, ber_fixed, fixed_channel, fixed_common, fixed_pcmfm, fixed_settings, waveforms
from cwmodel.fixed_common import MODE_PCMFM, SEQ_LOCKED

INDEX = waveforms.PCM_FM_NOMINAL_INDEX


def _words(num_symbols, seed, index=INDEX, sps=4, **impairments):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, num_symbols).astype(np.int8)
    sent = waveforms.transmit(waveforms.PCM_FM, bits, 16, index=index)
    config = channel.ChannelConfig(output_sps=sps, seed=seed, adc_peak=None, **impairments)
    received = channel.apply_channel(sent, config, rng).samples
    codes, _ = channel.adc(received, fixed_settings.ADC_PEAK)
    return bits, [(int(s.real), int(s.imag)) for s in codes]


def _run(words, config, epochs=()):
    short = config.tap_count[0] < fixed_settings.PCMFM_FULL_WINDOWS[0]
    return fixed_channel.run_channel(words, config, fixed_settings.pcmfm_coefficient_image(short), epochs=epochs)


def _aligned_errors(result, bits, locked_only=True):
    """Fewest errors over alignments of -2 to 2 symbols, record m carrying data bit m - 2."""
    pairs = [(b.symbol - 2, b.bit) for b in result.bits if b.locked or not locked_only]
    best = None
    for slip in range(-2, 3):
        kept = [(k + slip, v) for k, v in pairs if 0 <= k + slip < bits.size]
        errors = sum(int(v != bits[k]) for k, v in kept)
        best = errors if best is None else min(best, errors)
    return best, len(pairs)


@pytest.fixture(scope="module")
def locked_run():
    bits, words = _words(1800, 5, carrier_phase=1.0, timing_offset=0.3, frequency_offset=0.004,
                         rate_error_ppm=50, ebn0_db=20)
    config = fixed_settings.pcmfm_config(INDEX, 4)
    return bits, words, config, _run(words, config)


# Settings


def test_full_window_fields_are_those_of_the_numerics():
    config = fixed_settings.pcmfm_config(INDEX, 8)
    assert config.mode == MODE_PCMFM
    assert config.tap_count == [32, 0, 0, 32] and config.tap_start == [2, 0, 0, 2] and config.mf_shift == 13
    assert config.pcmfm_feed_forward == [-220, 435, -534, 1201, -2958, 10669, 3468]
    assert config.pcmfm_phase_step == 22938


@pytest.mark.parametrize("index", [0.55, 0.7, 0.9])
@pytest.mark.parametrize("samples_per_symbol", [4, 8])
def test_fields_fit_their_registers(index, samples_per_symbol):
    config = fixed_settings.pcmfm_config(index, samples_per_symbol)
    short = samples_per_symbol == 4
    assert config.tap_count[0] == (24 if short else 32) and config.tap_count[3] == (20 if short else 32)
    for count, start in zip(config.tap_count, config.tap_start):
        assert start + count <= fixed_common.TAP_WINDOW_MAX and 0 <= start <= 15
    assert all(-32768 <= v < 32768 for v in config.pcmfm_feed_forward)
    assert all(-32768 <= v < 32768 for pair in config.pcmfm_expected for v in pair)
    assert max(max(abs(i), abs(q)) for i, q in config.pcmfm_expected) <= fixed_pcmfm.EXPECTED_PEAK
    assert all(0 <= v < 65536 for v in config.pcmfm_energy)
    assert config.pcmfm_phase_step == round(index * 2**15)
    image = fixed_settings.pcmfm_coefficient_image(short)
    assert fixed_common.unpack_slot(image, 6)[: config.tap_count[0]] == list(fixed_settings.pcmfm_filters(short).slots[6])


def test_short_windows_keep_the_timing_error_centred():
    for short in (False, True):
        scales = fixed_settings.pcmfm_scales(INDEX, short)
        _, timing = fixed_settings._pcmfm_decided_values(INDEX, short, 0.0)
        assert abs(np.mean(timing)) / scales["timing_slope"] < 0.005
        assert 7000 < scales["correlation"] < 8000


# Channel against the detector model


def test_channel_steps_are_those_of_the_detector_model(locked_run):
    _, _, config, result = locked_run
    records = result.trace.mf_records
    y = np.array([[r[0] for r in records]], dtype=np.int64)
    y_el = np.array([[r[3] for r in records]], dtype=np.int64)
    assert result.trace.record_turn == [0, 0, 0] + result.trace.theta[:-3]
    assert len(set(result.trace.record_turn)) > 100
    turns = np.array([result.trace.record_turn], dtype=np.int64) >> 16
    registers = fixed_settings.pcmfm_detector_registers(INDEX, True)
    run = fixed_pcmfm.run_pcmfm(y, y_el, registers, config.traceback_depth, config.margin_shift, turns=turns)
    for m, (step, seen) in enumerate(zip(run.steps, result.trace.decisions)):
        assert tuple(step.decisions[0]) == seen.decisions, f"record {m}"
        assert tuple(step.margins[0]) == seen.margins, f"record {m}"
        assert step.best_state[0] == seen.best_state
        assert tuple(step.correlation[0]) == seen.correlation
        assert step.timing_error[0] == seen.timing_error

    # every bit the channel hands out is the bit of the traced state
    handed = len(result.bits)
    assert handed > len(records) - 50
    assert np.array_equal(result.bit_values, run.bits[0, :handed])


def test_locks_and_returns_the_bits(locked_run):
    bits, _, _, result = locked_run
    lock = result.first_locked_symbol()
    assert lock is not None and lock < 900
    assert result.reacquisitions == 0 and result.lock_losses == 0
    errors, counted = _aligned_errors(result, bits)
    assert counted > 800 and errors == 0


def test_flush_keeps_the_record_delay_lines(locked_run):
    _, words, config, _ = locked_run
    epoch = fixed_channel.Epoch(700, config.copy(traceback_depth=24))
    result = _run(words, config, [epoch])
    start = result.epoch_starts[0]
    records = result.trace.mf_records
    trellis = fixed_pcmfm.PcmfmTrellis(fixed_settings.pcmfm_detector_registers(INDEX, True))
    for m, record in enumerate(records):
        if m == start:
            trellis.flush()
        step = trellis.step(np.array([record[0]]), np.array([record[3]]), config.margin_shift,
                            result.trace.record_turn[m] >> 16)
        assert tuple(step.decisions[0]) == result.trace.decisions[m].decisions, f"record {m}"
        assert tuple(step.correlation[0]) == result.trace.decisions[m].correlation, f"record {m}"
    first = [b.symbol for b in result.bits if b.discontinuity]
    assert first == [0, start]


def test_register_change_takes_effect_without_a_flush(locked_run):
    _, words, config, _ = locked_run
    other = fixed_settings.pcmfm_config(0.72, 4)
    changed = config.copy(pcmfm_feed_forward=other.pcmfm_feed_forward, pcmfm_expected=other.pcmfm_expected,
                          pcmfm_energy=other.pcmfm_energy, pcmfm_phase_step=other.pcmfm_phase_step)
    result = _run(words, config, [fixed_channel.Epoch(900, changed)])
    start = result.epoch_starts[0]
    assert [b.symbol for b in result.bits if b.discontinuity] == [0]
    reference = _run(words, config)
    before = [d.decisions for d in reference.trace.decisions[:start]]
    assert [d.decisions for d in result.trace.decisions[:start]] == before
    assert [d.correlation for d in result.trace.decisions[start:]] != \
        [d.correlation for d in reference.trace.decisions[start:]]


def test_mode_switch_from_soqpsk_flushes_and_restarts(locked_run):
    _, words, config, _ = locked_run
    soqpsk = fixed_settings.soqpsk_config()
    image = fixed_settings.pcmfm_coefficient_image(True)
    result = fixed_channel.run_channel(words, soqpsk, image, epochs=[fixed_channel.Epoch(400, config)])
    start = result.epoch_starts[0]
    assert start in [b.symbol for b in result.bits if b.discontinuity]
    assert result.trace.states[start] != SEQ_LOCKED


def test_loop_delay_changes_with_the_mode(locked_run):
    _, words, config, _ = locked_run
    soqpsk = fixed_settings.soqpsk_config()
    image = fixed_settings.pcmfm_coefficient_image(True)
    epochs = [fixed_channel.Epoch(400, config), fixed_channel.Epoch(900, soqpsk)]
    result = fixed_channel.run_channel(words, soqpsk, image, epochs=epochs)
    grow, shrink = result.epoch_starts
    short, long = fixed_common.loop_delay(soqpsk.mode), fixed_common.loop_delay(MODE_PCMFM)
    carried = {event.source: event.symbol for event in result.trace.events}

    # L grows: the first symbols of the epoch carry nothing, then every correction waits the new delay
    assert carried[grow - 1 - short] == grow - 1
    assert set(range(grow, grow + long - short)).isdisjoint(carried.values())
    for n in range(grow - short, shrink - long):
        assert carried[n] == n + long, f"symbol {n}"

    # L shrinks: the corrections passed over are dropped
    assert carried[shrink - 1 - long] == shrink - 1
    for n in range(shrink - long, shrink - short):
        assert carried[n] is None, f"symbol {n}"
    for n in range(shrink - short, shrink + 100):
        assert carried[n] == n + short, f"symbol {n}"

    # Applied in order, one per symbol at most
    applied = sorted((symbol, n) for n, symbol in carried.items() if symbol is not None)
    assert [n for _, n in applied] == sorted(n for _, n in applied)
    assert len({symbol for symbol, _ in applied}) == len(applied)


@pytest.mark.parametrize("index", [0.55, 0.9])
def test_other_indexes_lock_with_their_own_tables(index):
    bits, words = _words(3000, 9, index=index, sps=8, carrier_phase=2.0, timing_offset=0.6,
                         frequency_offset=-0.003, ebn0_db=20)
    result = _run(words, fixed_settings.pcmfm_config(index, 8))
    lock = result.first_locked_symbol()
    assert lock is not None and lock <= 2500
    errors, counted = _aligned_errors(result, bits)
    assert counted > 300 and errors == 0


def test_ber_frame_of_the_channel_model():
    layout = ber_fixed.FrameLayout(symbols=900, settle=256, tail=64, preamble=128)
    tally = ber_fixed.run_frame(ber_fixed.Point(waveforms.PCM_FM, float("inf")), 0, layout)
    assert tally.fixed_errors == 0 and tally.float_errors == 0 and tally.slipped_frames == 0
    noisy = ber_fixed.run_frame(ber_fixed.Point(waveforms.PCM_FM, 5.0), 0, layout)
    assert 0 < noisy.float_errors < 0.1 * noisy.bits

    # With the loops closed this frame's error count at 5 dB moves by about 10 either way with the seed and the
    # loop delay (51 to 67 of 580 bits), so the bound sits above that spread.
    assert 0 < noisy.fixed_errors < 0.15 * noisy.bits


def test_holds_lock_from_acquisition_at_the_operating_point():
    # From FREQ_ACQ with a 1.3 % carrier offset and +100 ppm, at the Eb/N0 of BER 1e-4 (7.5 dB)
    run = acquisition.run_hold(waveforms.PCM_FM, 4, 16000)
    assert run.first_lock is not None and run.first_lock <= 3000
    assert run.lock_losses == 0, f"{run.lock_losses} lock losses, first lock at {run.first_lock}"
    assert run.metric_least > 0.45
