import numpy as np
import pytest

from cwmodel import fixed_artm, fixed_channel, fixed_pcmfm, fixed_settings, lock_sweep
from cwmodel.fixed_common import (
    PSP_DWELL_EXTENSION,
    SEQ_FREQ_ACQ,
    SEQ_PHASE_ACQ,
    SEQ_TRACK,
    is_flushing_change,
    is_restart_change,
)
from cwmodel.fixed_detector import CarrierPhase, CellPlan, LoopCorrection, Sequencer, psp_gear

SPS = 8


def _records(symbols, seed=3, offset=0.0):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, 2 * symbols).astype(np.int8)
    wave = fixed_artm.waveforms.transmit(fixed_artm.waveforms.ARTM_CPM, bits, 4)
    samples = wave.samples * np.exp(1j * (2 * np.pi * offset * np.arange(wave.samples.size) / 4 + 0.4))
    settings = fixed_artm.artm_settings()
    x = fixed_pcmfm.quantize(samples[None], settings.amplitude)
    return fixed_artm.records_from_interpolants(x, settings, symbols), settings


# Configuration


def test_enable_restarts_and_flushes():
    old = fixed_settings.artm_config(SPS, artm_acq_enable=0)
    new = old.copy(artm_acq_enable=1)
    assert is_restart_change(old, new) and is_flushing_change(old, new)
    for name in ("artm_est_length_log2", "psp_shift", "psp_gear_shift", "cell_dwell", "psp_gear_time",
                 "cell_threshold"):
        assert not is_flushing_change(new, new.copy(**{name: getattr(new, name) + 1}))


def test_former_settings_keep_their_values():
    old = fixed_settings.artm_config(SPS, artm_acq_enable=0)
    assert old.artm_acq_enable == 0 and old.psp_shift == 0 and old.cell_dwell == 0
    assert old.freq_dwell == fixed_settings.ARTM_FREQ_DWELL and old.phase_dwell == fixed_settings.ARTM_PHASE_DWELL
    new = fixed_settings.artm_config(SPS)
    assert new.artm_acq_enable == 1 and new.phase_kp_acq_mant == 0 and new.phase_ki_acq_mant == 0
    assert new.lock_off_threshold < new.cell_threshold < new.lock_on_threshold


# Per-survivor phase


def test_psp_update_of_one_state():
    """theta' of one ending state after two passes, against the rule written out in plain integers."""
    records, settings = _records(4)
    trellis = fixed_artm.ArtmTrellis(settings.energy_gain)
    trellis.step(records[:, 0], 0, 0, True, 1, 2)
    theta = [int(v) for v in trellis.phase[0]]
    old_table, _, _, old_parity, old_winner = trellis.previous
    out = trellis.step(records[:, 1], 1, 0, True, 1, 2)

    parity, state = 1, 13
    phi, u = state >> 2, state & 3
    table = trellis.previous[0]
    energy = fixed_artm.rsh(settings.energy_gain * fixed_artm.energy_constants()[parity], 16)
    bias = fixed_artm.rsh(settings.energy_gain * np.array(fixed_artm.PSP_BIAS_CONSTANTS), 16)
    best = None
    for c in range(4):
        source = 4 * ((phi - (5 - parity) * c) % 8) + c
        angle = (theta[source] + 4096 * ((source >> 2) + (5 - parity) * c)) & 0xFFFF
        previous = old_table[0, int(old_winner[0, source]), source & 3]
        full = (4096 * (source >> 2) + theta[source]) & 0xFFFF
        cos_s, sin_s = (int(v) for v in fixed_pcmfm.cos_sin(full))
        error = ((int(previous[1]) * cos_s - int(previous[0]) * sin_s + 8192) >> 14) - int(bias[old_parity, c, u])
        step = min(max((error + 2) >> 2, -2048), 2047)
        if c == int(out.decisions[0, state]):
            best = (angle, step)
    angle, step = best
    assert int(trellis.phase[0, state]) == (angle - 4096 * phi + step) & 0xFFFF


def test_psp_off_keeps_grid_phases():
    records, settings = _records(40, offset=0.004)
    trellis = fixed_artm.ArtmTrellis(settings.energy_gain)
    for n in range(40):
        trellis.step(records[:, n], n & 1, 0, True, 0, 2)
        assert set(int(v) & 0x7FFF for v in trellis.phase[0]) == {0}


def test_fine_phase_step_is_the_best_state_change():
    records, settings = _records(30, offset=0.002)
    trellis = fixed_artm.ArtmTrellis(settings.energy_gain)
    previous = None
    for n in range(30):
        out = trellis.step(records[:, n], n & 1, 0, True, 1, 3)
        now = int(trellis.phase[0, out.best_state[0]])
        if previous is None:
            assert out.psp_step[0] == 0
        else:
            change = (now - previous) & 0xFFF
            assert out.psp_step[0] == change - 4096 * (change >> 11)
        previous = now


def test_psp_bias_table_is_antisymmetric_and_measured():
    constants = np.array(fixed_artm.PSP_BIAS_CONSTANTS)
    assert np.array_equal(constants[:, ::-1, ::-1], -constants)
    assert np.abs(constants).max() < 1 << 15


# Gear


def test_gear_reaches_record_three_later():
    carrier = CarrierPhase()
    gears = [(1, 2), (1, 3), (0, 0), (1, 5)]
    seen = []
    for gear in gears:
        seen.append(carrier.gear())
        carrier.update(SEQ_PHASE_ACQ, 0, False, gear)
    assert seen == [(0, 0), (0, 0), (0, 0), (1, 2)]


def test_gear_rate_and_state():
    config = fixed_settings.artm_config(SPS, psp_shift=3, psp_gear_shift=2)
    assert psp_gear(config, SEQ_PHASE_ACQ, False) == (1, 3)
    assert psp_gear(config, SEQ_PHASE_ACQ, True) == (1, 5)
    assert psp_gear(config.copy(psp_shift=30, psp_gear_shift=15), SEQ_PHASE_ACQ, True) == (1, 31)
    assert psp_gear(config, SEQ_TRACK, True) == (0, 0)
    assert psp_gear(config.copy(artm_acq_enable=0), SEQ_PHASE_ACQ, False) == (0, 0)


# Cells


def test_cell_entries_follow_the_table():
    plan = CellPlan((2, 0, 3), (1, 0, 1), None)
    assert plan.entry(0) == (2, 1)
    assert plan.entry(1) == ((0 - 2) % 4, 0 ^ 1 ^ 1)
    assert plan.entry(2) == ((3 - 0) % 4, 1 ^ 0 ^ 0)
    assert plan.entry(3) == ((2 - 3) % 4, 1 ^ 1 ^ 1 ^ 1)
    # the slips of the four cells add up to p* + 4 (one symbol) or to p* + 8
    assert (sum(plan.entry(c)[0] for c in range(4)) - 2) % 4 == 0


def _failing_run(symbols=700):
    signal = lock_sweep.artm_signal(symbols, 5, SPS, 12.0, frequency_offset=0.003)
    config = fixed_settings.artm_config(SPS, freq_dwell=64, artm_est_length_log2=5, cell_dwell=40,
                                        cell_threshold=(1 << 20) - 1)
    plan = CellPlan((1, 3, 2), (0, 1, 1), None)
    return fixed_channel.run_channel(signal.words, config, fixed_settings.artm_coefficient_image(),
                                     forced_plan=plan), plan


def test_failed_cells_run_in_order_then_reacquire():
    result, plan = _failing_run()
    states = result.trace.states
    cells = result.trace.cells
    assert states[63] == SEQ_FREQ_ACQ and states[64] == SEQ_PHASE_ACQ
    assert cells[64:64 + 40] == [0] * 40 and cells[104:144] == [1] * 40
    assert cells[144:184] == [2] * 40 and cells[184:224] == [3] * 40
    assert states[224] == SEQ_FREQ_ACQ and result.reacquisitions >= 1
    events = result.trace.events
    entries = [(events[n].slip, int(events[n].parity_flip)) for n in (63, 103, 143, 183)]
    assert entries == [plan.entry(c) for c in range(4)]
    assert all(events[n].flush for n in (63, 103, 143, 183, 223))


def test_slip_discards_interpolants_uncounted():
    """A slip of s moves every later interpolant s places against a run whose event carries none."""
    signal = lock_sweep.artm_signal(300, 6, SPS, 12.0, frequency_offset=0.001)
    config = fixed_settings.artm_config(SPS, freq_dwell=64, artm_est_length_log2=5, cell_dwell=0xFFFF,
                                        cell_threshold=(1 << 20) - 1, fll_shift=31, phase_kf_acq_mant=0)
    runs = {}
    for slip in (0, 3):
        plan = CellPlan((slip, 0, 0), (0, 0, 0), None)
        runs[slip] = fixed_channel.run_channel(signal.words, config, fixed_settings.artm_coefficient_image(),
                                               forced_plan=plan)
    plain, slipped = runs[0].trace, runs[3].trace
    assert len(slipped.discarded) == 3 and not plain.discarded
    k = next(k for k, b in enumerate(slipped.interpolant_basepoint) if b >= slipped.discarded[0][0])
    assert slipped.interpolants[k:k + 200] == plain.interpolants[k + 3:k + 203]
    assert slipped.interpolants[:k] == plain.interpolants[:k]
    symbol = k // 4 + (k % 4 != 0)
    assert slipped.tags[symbol].flush == 1
    assert slipped.tags[symbol].parity == (symbol + config.parity_offset) & 1


def _drops(slips, basepoints=40):
    """Basepoints of the interpolants dropped and kept at 8 samples per symbol, one interpolant on every other
    basepoint, with a slip event on each basepoint of slips."""
    config = fixed_settings.artm_config(SPS)
    channel = fixed_channel.FixedChannel(config, fixed_settings.artm_coefficient_image())
    kept = []
    channel._interpolant = lambda b, mu, value: kept.append(b)
    for b in range(basepoints):
        if b in slips:
            correction = LoopCorrection(symbol=0, source=0, phase_integrator=0, timing_integrator=0, timing_step=0,
                                        fll_enable=False, agc_subsample=False, flush=True, slip=slips[b])
            channel.interp_events[b] = fixed_channel.SampleEvent(symbol=0, correction=correction, slip_kept=True)
        channel._basepoint(b)
    return [b for b, _ in channel.trace.discarded], kept


def test_slip_over_pending_drops_keeps_the_larger():
    """A slip that arrives while drops are left raises them to its own count or leaves them, and never adds."""
    _, plain = _drops({})
    assert plain == list(range(0, 40, 2))

    # 3 at basepoint 10 drops one there, and a 1 at basepoint 11 leaves the other two
    dropped, kept = _drops({10: 3, 11: 1})
    assert dropped == [10, 12, 14] and kept == [b for b in plain if b not in dropped]

    # 1 at basepoint 11, which has no interpolant, and then 3 at basepoint 12
    dropped, _ = _drops({11: 1, 12: 3})
    assert dropped == [12, 14, 16]


# Slope rule windows and TRACK


def _sequencer_at_phase_acq(config):
    sequencer = Sequencer()
    sequencer.state = SEQ_PHASE_ACQ
    sequencer.passed = True
    sequencer.time_in_state = config.psp_gear_time
    sequencer.lock_i = 1 << 19
    return sequencer


def _run_windows(sequencer, config, steps, distance):
    outcomes = []
    for step in steps:
        outcome, _ = sequencer.update((0, 0), config, distance, 0, 0, step, None, 0)
        outcomes.append((outcome, sequencer.state, sequencer.geared, sequencer.slope_ok))
    return outcomes


def test_slope_windows_gear_then_pass():
    config = fixed_settings.artm_config(SPS, psp_gear_time=10, phase_slope_limit=300, phase_dwell=4000)
    sequencer = _sequencer_at_phase_acq(config)
    steps = [1] * 255 + [40] + [2] * 255 + [-300]
    out = _run_windows(sequencer, config, steps, 1 << 19)
    assert [o[2] for o in out[:255]] == [False] * 255 and out[255][2] and not out[255][3]
    assert out[510][1] == SEQ_PHASE_ACQ and out[511][1] == SEQ_TRACK


def test_slope_window_over_the_limit_keeps_the_gear():
    config = fixed_settings.artm_config(SPS, psp_gear_time=0, phase_slope_limit=300, phase_dwell=4000)
    sequencer = _sequencer_at_phase_acq(config)
    out = _run_windows(sequencer, config, [2] * 256, 1 << 19)
    assert not out[-1][2]
    out = _run_windows(sequencer, config, [1] * 256, 1 << 19)
    assert out[-1][2] and not out[-1][3]


def test_slope_window_needs_the_lock_metric():
    config = fixed_settings.artm_config(SPS, psp_gear_time=0, phase_slope_limit=300, phase_dwell=4000)
    sequencer = _sequencer_at_phase_acq(config)
    sequencer.lock_i = 0
    out = _run_windows(sequencer, config, [0] * 256, 0)
    assert not out[-1][2]


def test_passed_cell_reacquires_after_the_dwell():
    config = fixed_settings.artm_config(SPS, phase_dwell=300, phase_slope_limit=0)
    sequencer = _sequencer_at_phase_acq(config)
    sequencer.time_in_state = 0
    out = _run_windows(sequencer, config, [100] * (300 + PSP_DWELL_EXTENSION), 1 << 19)
    assert out[-2][1] == SEQ_PHASE_ACQ and out[-1][0] == "reacquire" and out[-1][1] == SEQ_FREQ_ACQ


# Estimate sums


def test_estimate_sums_cover_the_last_symbols_of_freq_acq():
    config = fixed_settings.artm_config(SPS, freq_dwell=20, artm_est_length_log2=3)
    sequencer = Sequencer()
    for t in range(19):
        outcome, _ = sequencer.update((0, 0), config, 0, 0, 0, 0, (t, 1, 2, 3), t & 1)
        assert outcome is None
    sums = [[sum(p for t in range(12, 19) if (t & 1) == q) for q in (0, 1)] for p in range(4)]
    sums[0] = [sum(t for t in range(12, 19) if (t & 1) == q) for q in (0, 1)]
    assert sequencer.estimate_sums == sums
    outcome, _ = sequencer.update((0, 0), config, 0, 0, 0, 0, (100, 0, 0, 0), 1)
    assert outcome == "cell" and sequencer.state == SEQ_PHASE_ACQ and sequencer.cell == 0
    assert sequencer.estimate.slips[0] == 0
