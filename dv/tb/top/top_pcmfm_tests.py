import os

import cocotb
import numpy as np

import scoreboard
import stimulus
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
LOCK_TARGET = 3000
LOW_RATE_SPS = 8
PHASE_STEP_DEGREES = 30

# One sample every 6 cycles is 80 Msample/s at 480 MHz, so 20 Msym/s at 4 samples per symbol
SOURCE_PERIOD = 6

# Lock trials: carrier offset in symbol rates and clock error in ppm
LOCK_CORNERS = ((0.02, 100.0), (-0.02, -100.0), (0.02, -100.0), (-0.02, 100.0))


def log(dut, message):
    dut._log.info(message)


def short_windows(config):
    return config.tap_count[0] < 32


async def bring_up(env, config):
    await env.start()
    await env.bring_up(config, stimulus.pcmfm_coefficient_image(short_windows(config)))


async def wait_apply_done(env):
    for _ in range(200):
        if not (await env.read("APPLY")) & env.regs.CW_APPLY_BUSY_MASK:
            return
        await env.bench.cycles(200)
    raise AssertionError("APPLY.BUSY did not fall")


class PacedSource:
    """Presents the next word SOURCE_PERIOD cycles after the previous one was taken."""

    def __init__(self, source, period=SOURCE_PERIOD):
        source.gap_max = 0
        self.source = source
        self.period = period
        original = source.sample

        def sample(bench, snapshot):
            waiting = source.current is not None
            original(bench, snapshot)
            if waiting and source.current is None:
                source.gap = period - 1

        source.sample = sample


# Bit-exact runs with loops closed


async def run_bit_identical(dut, samples_per_symbol, gap_max):
    env = TopEnv(dut, SEED, gap_max=gap_max)
    config = stimulus.pcmfm_config(samples_per_symbol=samples_per_symbol)
    signal = stimulus.pcmfm_signal(4000, SEED, samples_per_symbol=samples_per_symbol, ebn0_db=15,
                                   frequency_offset=0.005, rate_error_ppm=100)
    result = stimulus.pcmfm_model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None, "the model does not lock on this signal"
    await bring_up(env, config)

    # Long stalls stay well below the 3,000 cycles that fill the FIFO at the highest bit rate
    start = env.bench.edge
    for offset in (20_000, 45_000, 80_000):
        env.sink.stall(start + offset, start + offset + 1500)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    assert await env.read("DROP_COUNT") == 0
    expected = {
        "LOCK_LOSS_COUNT": result.lock_losses,
        "REACQ_COUNT": result.reacquisitions,
        "AGC_GAIN": result.agc_gain_in_use,
        "FLL_FREQUENCY": result.fll_frequency & 0xFFFFFFFF,
        "EBN0": scoreboard.settled_ebn0(result, config),
    }
    seen = {name: await env.read(name) for name in expected}
    assert seen == expected, f"status registers {seen}, model {expected}"
    log(dut, f"{outcome.matched} bits identical to the model at {samples_per_symbol} samples per symbol, "
             f"model locks at symbol {lock}, {env.bench.edge} cycles")
    assert any(beat.locked for beat in env.sink.beats)


@cocotb.test()
@recorded
async def pcmfm_bit_identical_20_msym(dut):
    await run_bit_identical(dut, stimulus.SAMPLES_PER_SYMBOL, gap_max=10)


@cocotb.test()
@recorded
async def pcmfm_bit_identical_low_rate(dut):
    await run_bit_identical(dut, LOW_RATE_SPS, gap_max=10)


# Acquisition


@cocotb.test()
@recorded
async def pcmfm_lock_from_random_start(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.pcmfm_config()
    await bring_up(env, config)

    lock_times = {}
    for trial, (frequency_offset, ppm) in enumerate(LOCK_CORNERS):
        seed = SEED + trial
        signal = stimulus.pcmfm_signal(LOCK_TARGET + 200, seed, ebn0_db=12, frequency_offset=frequency_offset,
                                       rate_error_ppm=ppm)
        reset_edge, first_beat = await env.lock_trial(signal.words, trial, 3_000_000)
        env.source.words.clear()
        _, result = await env.drain_and_compare(lambda words: stimulus.pcmfm_model(words, config),
                                                after_edge=reset_edge, label=f"seed {seed}: ")
        beats = env.sink.beats[first_beat:]
        locked = [index for index, beat in enumerate(beats) if beat.locked]
        lock_times[seed] = locked[0] if locked else None
        log(dut, f"seed {seed}, offset {frequency_offset:+.2f}, {ppm:+.0f} ppm: lock at symbol "
                 f"{lock_times[seed]}, model {result.first_locked_symbol()}")

    worst = None if None in lock_times.values() else max(lock_times.values())
    log(dut, f"lock symbols {lock_times}, worst {worst}")
    assert worst is not None and worst <= LOCK_TARGET, f"lock symbols {lock_times}, target {LOCK_TARGET}"


# Modulation index


async def run_other_index(dut, index, samples_per_symbol):
    env = TopEnv(dut, SEED)
    config = stimulus.pcmfm_config(index, samples_per_symbol)
    signal = stimulus.pcmfm_signal(1200, SEED, index=index, samples_per_symbol=samples_per_symbol, ebn0_db=15,
                                   frequency_offset=-0.003, rate_error_ppm=-50)
    result = stimulus.pcmfm_model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None and lock <= 1000, f"the model locks at symbol {lock}"
    await bring_up(env, config)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    first_locked = next((index for index, beat in enumerate(env.sink.beats) if beat.locked), None)
    log(dut, f"h = {index}: {outcome.matched} bits identical, lock at bit {first_locked}, model {lock}")
    assert first_locked is not None and first_locked <= LOCK_TARGET


@cocotb.test()
@recorded
async def pcmfm_index_0_55(dut):
    await run_other_index(dut, 0.55, stimulus.SAMPLES_PER_SYMBOL)


@cocotb.test()
@recorded
async def pcmfm_index_0_9(dut):
    await run_other_index(dut, 0.9, stimulus.SAMPLES_PER_SYMBOL)


# Throughput


@cocotb.test()
@recorded
async def pcmfm_throughput(dut):
    env = TopEnv(dut, SEED, stall_probability=0.0)
    PacedSource(env.source)
    config = stimulus.pcmfm_config()
    symbols = 2200
    settle_symbols = 1000
    signal = stimulus.pcmfm_signal(symbols, SEED, ebn0_db=15, frequency_offset=0.002)
    result = stimulus.pcmfm_model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None and lock < settle_symbols, f"the model locks at symbol {lock}"
    await bring_up(env, config)
    env.source.send(signal.words)

    # Clear the sticky status once the channel is locked and runs in steady state
    samples = stimulus.SAMPLES_PER_SYMBOL
    await env.bench.wait_for(lambda: len(env.source.accepted) >= settle_symbols * samples, 200_000,
                             f"{settle_symbols} symbols of input")
    await env.write("STATUS", env.regs.CW_STATUS_INPUT_STALL_MASK)
    first_edge, first_index, _ = env.source.accepted[-1]
    first_beats = len(env.sink.beats)
    await env.bench.wait_for(lambda: env.source.done, 1_000_000, "every input sample")
    last_edge, last_index, _ = env.source.accepted[-1]
    status = await env.read("STATUS")
    await env.drain_and_compare(result)

    input_cycles = (last_edge - first_edge) * samples / (last_index - first_index)
    steady = env.sink.beats[first_beats:]
    output_cycles = (steady[-1].edge - steady[0].edge) / (len(steady) - 1)
    log(dut, f"{input_cycles:.2f} cycles per PCM/FM symbol at the input, {output_cycles:.2f} at the output, "
             f"STATUS {status:#x}")
    assert await env.read("DROP_COUNT") == 0
    assert not status & env.regs.CW_STATUS_INPUT_STALL_MASK, "INPUT_STALL set in steady state"
    assert input_cycles <= SOURCE_PERIOD * samples + 0.01, "the channel fell behind the source"


# Tracking


@cocotb.test()
@recorded
async def pcmfm_phase_step_in_tracking(dut):
    env = TopEnv(dut, SEED, gap_max=10)
    config = stimulus.pcmfm_config()
    step_symbol = 1000
    signal = stimulus.pcmfm_signal(1400, SEED, ebn0_db=20, frequency_offset=0.001,
                                   phase_step=(step_symbol, np.radians(PHASE_STEP_DEGREES)))
    result = stimulus.pcmfm_model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None and lock < step_symbol - 200, f"the model locks at {lock}, after the planned step"

    take_up, peak, last = scoreboard.loop_phase_response(result, step_symbol, PHASE_STEP_DEGREES)
    log(dut, f"model: lock at {lock}, the NCO takes up 80 % of the step in {take_up} symbols, then "
             f"{peak:.1f} degrees at most and {last:.1f} at the end, {result.lock_losses} lock losses")
    assert take_up is not None and take_up < 200, "the model's NCO does not take up the phase step"
    assert result.lock_losses == 0 and result.reacquisitions == 0

    await bring_up(env, config)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    expected = {
        "LOCK_LOSS_COUNT": result.lock_losses,
        "REACQ_COUNT": result.reacquisitions,
        "EBN0": scoreboard.settled_ebn0(result, config),
    }
    seen = {name: await env.read(name) for name in expected}
    assert seen == expected, f"status registers {seen}, model {expected}"
    assert all(beat.locked for beat in env.sink.beats[step_symbol : outcome.matched])
