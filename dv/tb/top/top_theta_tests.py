import os
from dataclasses import dataclass

import cocotb
import numpy as np

import stimulus
import top_artm_tests
from cwmodel import fixed_channel, fixed_common, fixed_settings, waveforms
from cwmodel.fixed_common import SEQ_LOCKED, SEQ_PHASE_ACQ, SEQ_TRACK
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
LOCK_TARGET = 3000
QUARTER_TURN = 1 << 30
CANDIDATE_SEEDS = 8

# With the FLL and the discriminator off FREQ_ACQ does nothing, so it lasts only a few symbols
PULL_IN = dict(fll_shift=31, freq_disc_enable=0, freq_dwell=16)


def log(dut, message):
    dut._log.info(message)


def signed_theta(value):
    return fixed_common.wrap_signed(value, fixed_common.THETA_WIDTH)


def integrator_offset(result, samples_per_symbol):
    """Carrier frequency of the phase integrator after the run, in symbol rates."""
    return result.trace.events[-1].phase_integrator * samples_per_symbol / 2**32


@dataclass
class Setup:
    name: str
    config: object
    image: list
    signal: callable  # (num_symbols, seed) -> stimulus.Signal
    bits_per_symbol: int = 1

    def model(self, words, epochs=()):
        return fixed_channel.run_channel(words, self.config, self.image, epochs=epochs)


def mil_setup(**overrides):
    config = stimulus.channel_config(**PULL_IN).copy(**overrides)
    return Setup("SOQPSK-MIL", config, stimulus.coefficient_image(),
                 lambda symbols, seed, **impairments: stimulus.soqpsk_signal(symbols, seed, **impairments))


def tg_setup(**overrides):
    config = stimulus.channel_config(fixed_common.MODE_SOQPSK_TG, **PULL_IN).copy(**overrides)
    return Setup("SOQPSK-TG", config, stimulus.coefficient_image(),
                 lambda symbols, seed, **impairments: stimulus.soqpsk_signal(
                     symbols, seed, mode=waveforms.SOQPSK_TG, **impairments))


def pcmfm_setup(**overrides):
    config = stimulus.pcmfm_config(**PULL_IN).copy(**overrides)
    return Setup("PCM/FM", config, stimulus.pcmfm_coefficient_image(True),
                 lambda symbols, seed, **impairments: stimulus.pcmfm_signal(symbols, seed, **impairments))


def artm_setup(**overrides):
    config = stimulus.artm_quick_config(**overrides)
    return Setup("ARTM", config, stimulus.artm_coefficient_image(),
                 lambda symbols, seed, **impairments: stimulus.artm_signal(symbols, seed, **impairments), 2)


async def bring_up(env, setup):
    await env.start()
    if setup.config.mode == fixed_common.MODE_ARTM:
        await top_artm_tests.bring_up(env, setup.config)
    else:
        await env.bring_up(setup.config, setup.image)


# Pull-in of the phase loop alone


async def run_pull_in(dut, setup, ebn0_db):
    env = TopEnv(dut, SEED)
    await bring_up(env, setup)
    sps = stimulus.SAMPLES_PER_SYMBOL

    lock_times = {}
    for trial, (offset, ppm) in enumerate(((0.02, 100.0), (-0.02, -100.0))):
        seed = SEED + trial
        signal = setup.signal(LOCK_TARGET + 200, seed, ebn0_db=ebn0_db, frequency_offset=offset, rate_error_ppm=ppm)
        reset_edge, first_beat = await env.lock_trial(signal.words, trial, 3_000_000)
        env.source.words.clear()
        _, result = await env.drain_and_compare(lambda words: setup.model(words), after_edge=reset_edge,
                                                label=f"seed {seed}: ")
        beats = env.sink.beats[first_beat:]
        locked = [index for index, beat in enumerate(beats) if beat.locked]
        lock_times[seed] = locked[0] if locked else None
        carried = integrator_offset(result, sps)
        fll = result.fll_frequency * sps / 2**32
        log(dut, f"{setup.name} seed {seed}, offset {offset:+.2%}, {ppm:+.0f} ppm: lock at symbol "
                 f"{lock_times[seed]}, model {result.first_locked_symbol()}, phase integrator {carried:+.3%}, "
                 f"FLL {fll:+.4%}, {result.reacquisitions} reacquisitions")

        # The phase integrator carries the whole offset, the FLL none of it
        assert result.first_locked_symbol() is not None, f"seed {seed}: the model does not lock"
        assert abs(carried - offset) < 0.001, f"seed {seed}: the phase integrator ends at {carried:+.3%}"
        assert abs(fll) < 0.0002, f"seed {seed}: the FLL moved to {fll:+.4%}"

    worst = None if None in lock_times.values() else max(lock_times.values())
    assert worst is not None and worst <= LOCK_TARGET, f"lock symbols {lock_times}, target {LOCK_TARGET}"


@cocotb.test()
@recorded
async def mil_pull_in_without_fll(dut):
    await run_pull_in(dut, mil_setup(), 12)


@cocotb.test()
@recorded
async def pcmfm_pull_in_without_fll(dut):
    await run_pull_in(dut, pcmfm_setup(), 12)


# A traceback-depth change in LOCKED with a large carrier phase


def large_theta_plan(setup, symbols, impairments, guard=150):
    """The first candidate seed whose model run holds LOCKED with |Theta| above a quarter turn for a stretch
    of 2 * guard symbols, and the symbol in the middle of that stretch."""
    for seed in range(SEED, SEED + CANDIDATE_SEEDS):
        signal = setup.signal(symbols, seed, **impairments)
        result = setup.model(signal.words)
        states = np.array(result.trace.states)
        large = np.abs([signed_theta(value) for value in result.trace.theta]) > QUARTER_TURN
        good = (states == SEQ_LOCKED) & large
        run = 0
        for symbol in range(good.size - guard):
            run = run + 1 if good[symbol] else 0
            if run == 2 * guard:
                return seed, signal, result, symbol - guard
    raise AssertionError(f"{setup.name}: no candidate seed holds LOCKED with |Theta| above 90 degrees")


async def run_depth_change(dut, setup, depth, symbols, **impairments):
    seed, signal, plain, target = large_theta_plan(setup, symbols, impairments)
    sps = signal.samples_per_symbol
    assert plain.lock_losses == 0 and plain.reacquisitions == 0

    env = TopEnv(dut, seed)
    await bring_up(env, setup)
    env.source.send(signal.words)

    # The APPLY goes in as the source reaches the planned symbol, and the epoch lands a few symbols later
    await env.bench.wait_for(lambda: len(env.source.words) <= len(signal.words) - (target - 20) * sps, 3_000_000,
                             f"symbol {target - 20} at the input")
    changed = setup.config.copy(traceback_depth=depth)
    await env.write("TRACEBACK_DEPTH", env.regs.field("TRACEBACK_DEPTH", "VALUE", depth))
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    epoch_symbol = await env.wait_epoch_done()

    epochs = [fixed_channel.Epoch(epoch_symbol, changed)]
    outcome, result = await env.drain_and_compare(lambda words: setup.model(words, epochs))
    theta = signed_theta(result.trace.theta[epoch_symbol - 1])
    flagged = [index for index, beat in enumerate(env.sink.beats) if beat.discontinuity]
    log(dut, f"{setup.name} seed {seed}: depth {setup.config.traceback_depth} to {depth} at symbol {epoch_symbol} "
             f"(planned {target}), Theta {theta * 360 / 2**32:+.1f} degrees, {outcome.matched} bits identical, "
             f"new trellises at beats {flagged}")
    assert result.trace.states[epoch_symbol] == SEQ_LOCKED, "the epoch does not land in LOCKED"
    assert abs(theta) > QUARTER_TURN, "Theta is not above 90 degrees at the epoch"
    assert result.lock_losses == 0 and result.reacquisitions == 0, "the model loses its lock"
    assert flagged == [0, setup.bits_per_symbol * epoch_symbol], "the epoch did not start one new trellis"
    assert await env.read("LOCK_LOSS_COUNT") == 0 and await env.read("REACQ_COUNT") == 0
    first_after = setup.bits_per_symbol * epoch_symbol
    assert all(beat.locked for beat in env.sink.beats[first_after : outcome.matched]), "a bit after the epoch " \
                                                                                         "is not locked"


@cocotb.test()
@recorded
async def mil_depth_change_at_large_theta(dut):
    await run_depth_change(dut, mil_setup(), 48, 2200, ebn0_db=15, frequency_offset=0.015, rate_error_ppm=50)


@cocotb.test()
@recorded
async def tg_depth_change_at_large_theta(dut):
    await run_depth_change(dut, tg_setup(), 16, 2200, ebn0_db=15, frequency_offset=-0.015, rate_error_ppm=-50)


@cocotb.test()
@recorded
async def pcmfm_depth_change_at_large_theta(dut):
    await run_depth_change(dut, pcmfm_setup(), 24, 2200, ebn0_db=15, frequency_offset=0.008, rate_error_ppm=50)


@cocotb.test()
@recorded
async def artm_depth_change_at_large_theta(dut):
    await run_depth_change(dut, artm_setup(), 32, 1600, ebn0_db=20, frequency_offset=0.006, timing_offset=0.0)


# TRACK entry held by the slope rule


@cocotb.test()
@recorded
async def track_entry_held_by_slope_rule(dut):
    setup = mil_setup()
    assert setup.config.phase_slope_limit != 0, "the recommended settings leave the slope rule off"

    # Near the lock-in edge the lock metric rises while the proportional path still carries the offset
    chosen = None
    for seed in range(SEED, SEED + CANDIDATE_SEEDS):
        signal = setup.signal(LOCK_TARGET, seed, ebn0_db=15, frequency_offset=0.018, rate_error_ppm=100)
        result = setup.model(signal.words)
        trace = result.trace
        held = [n for n in range(len(trace.states) - 1)
                if trace.states[n] == SEQ_PHASE_ACQ and trace.states[n + 1] == SEQ_PHASE_ACQ
                and trace.lock_metric[n] > setup.config.lock_on_threshold]
        entries = [n for n in range(1, len(trace.states))
                   if trace.states[n] == SEQ_TRACK and trace.states[n - 1] == SEQ_PHASE_ACQ]
        if held and entries and entries[0] > held[0] and result.first_locked_symbol() is not None:
            chosen = (seed, signal, result, held, entries)
            break
    assert chosen is not None, "no candidate seed has the slope rule hold TRACK back"
    seed, signal, result, held, entries = chosen
    entry = entries[0]
    window = 1 << fixed_common.PHASE_SLOPE_LOG2
    assert result.trace.slope_ok[entry - 1], "TRACK started without a passed slope window"

    env = TopEnv(dut, seed)
    await bring_up(env, setup)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    first_locked = next((index for index, beat in enumerate(env.sink.beats) if beat.locked), None)
    log(dut, f"seed {seed}: lock metric above the threshold from symbol {held[0]}, held for {len(held)} symbols, "
             f"TRACK at {entry} ({window}-symbol windows), first locked bit {first_locked}, model "
             f"{result.first_locked_symbol()}, {outcome.matched} bits identical")
    assert first_locked == result.first_locked_symbol()
