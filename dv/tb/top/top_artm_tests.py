import os

import cocotb
import numpy as np

import scoreboard
import stimulus
from bench import PacedSource
from cwmodel import fixed_channel, lock_sweep
from cwmodel.fixed_common import MODE_SOQPSK_MIL
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
LOCK_TARGET = 3000
BITS_PER_SYMBOL = 2
SPREAD_LIMIT = 1 << 21
LINE_RATE_PERIOD = 6
AFTER_LOCK = 300
TRUE_LOCK_BER = 0.01
PHASE_STEP_DEGREES = 10
HANDOVER_SPAN = 100


def log(dut, message):
    dut._log.info(message)


# Bring-up


async def program(env, config):
    """Every shadow, the ARTM energy gain among them, then APPLY."""
    writes = env.regs.configuration_writes(config)
    if "ARTM_ENERGY_GAIN" not in [register for register, _ in writes]:
        if "CW_ARTM_ENERGY_GAIN_OFFSET" not in env.regs.names:
            raise AssertionError("the register header has no ARTM_ENERGY_GAIN, so the ARTM energy gain "
                                 f"{config.artm_energy_gain} cannot be programmed")
        writes.append(("ARTM_ENERGY_GAIN", env.regs.field("ARTM_ENERGY_GAIN", "VALUE", config.artm_energy_gain)))
    for register, value in writes:
        await env.write(register, value)
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)


async def bring_up(env, config):
    await env.load_coefficients(stimulus.artm_coefficient_image())
    await program(env, config)
    return await env.set_power(env.regs.CW_POWER_RUN)


async def apply_epoch(env, config):
    """Programs and applies a new configuration on the running channel, returns the epoch's first symbol."""
    await program(env, config)
    for _ in range(400):
        if not (await env.read("APPLY")) & env.regs.CW_APPLY_BUSY_MASK:
            break
        await env.bench.cycles(200)
    else:
        raise AssertionError("APPLY.BUSY did not fall")
    return await env.read("EPOCH_SYMBOL")


async def check_status(env, result, config=None, label=""):
    """Counters and sample-rate status once every sample has been released, and EBN0 when the run's config is
    given."""
    expected = {
        "INPUT_SAT_COUNT": result.input_saturations,
        "AGC_SAT_COUNT": result.agc_saturations,
        "LOCK_LOSS_COUNT": result.lock_losses,
        "REACQ_COUNT": result.reacquisitions,
        "AGC_GAIN": result.agc_gain_in_use,
        "FLL_FREQUENCY": result.fll_frequency & 0xFFFFFFFF,
    }
    if config is not None:
        expected["EBN0"] = scoreboard.settled_ebn0(result, config)
    seen = {name: await env.read(name) for name in expected}
    if "CW_STATE_PARITY_MASK" in env.regs.names:
        expected["STATE.PARITY"] = result.parity_offset
        seen["STATE.PARITY"] = env.regs.read_field("STATE", "PARITY", await env.read("STATE"))
    assert seen == expected, f"{label}status registers {seen}, model {expected}"
    return seen


def symbol_of_beat(index):
    return index // BITS_PER_SYMBOL


def first_locked_symbol(beats):
    for index, beat in enumerate(beats):
        if beat.locked:
            return symbol_of_beat(index)
    return None


# Bit identity with loops closed


async def bit_identical(dut, samples_per_symbol):
    env = TopEnv(dut, SEED, gap_max=4)
    config = stimulus.artm_quick_config(samples_per_symbol)
    signal = stimulus.artm_signal(4000, SEED, samples_per_symbol, ebn0_db=15, frequency_offset=0.0005,
                                  rate_error_ppm=100, timing_offset=0.05)
    result = stimulus.artm_model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None and lock < 1000, f"the model locks at {lock}"
    await env.start()
    await bring_up(env, config)

    start = env.bench.edge
    for offset in (30_000, 70_000, 110_000):
        env.sink.stall(start + offset, start + offset + 1500)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    assert await env.read("DROP_COUNT") == 0
    await check_status(env, result, config)

    # Steady state: the tilt runs on every symbol and no lock is lost
    tracked = result.trace.states[lock:]
    rate = lock_sweep.error_rate_after(result, signal.bits, lock)
    log(dut, f"{outcome.matched} bits identical to the model at {samples_per_symbol} samples per symbol, model "
             f"locks at symbol {lock} with a BER of {rate} after it, {env.bench.edge} cycles")
    assert result.lock_losses == 0 and len(tracked) > 2500
    assert any(beat.locked for beat in env.sink.beats)


@cocotb.test()
@recorded
async def artm_bit_identical_8_sps(dut):
    await bit_identical(dut, 8)


@cocotb.test()
@recorded
async def artm_bit_identical_4_sps(dut):
    await bit_identical(dut, 4)


# Acquisition


async def lock_run(env, signal, config, trial, label="", limit=4_000_000):
    """Sends one start until the first locked bit and 300 symbols more, which give the BER after lock in the
    model. Every start after the first begins with a soft reset. Returns the model run on the samples taken and
    the beats of the start, compared with it."""
    reset_edge, first_beat = await env.lock_trial(signal.words, trial, limit)
    keep = list(env.source.words)[: AFTER_LOCK * signal.samples_per_symbol]
    env.source.words.clear()
    env.source.send(keep)
    await env.bench.wait_for(lambda: env.source.done, 200_000, "the symbols after lock")
    await env.bench.wait_for(lambda: env.source.current is None, 100, "the source going idle")
    await env.bench.cycles(8000)

    result = stimulus.artm_model(env.source.accepted_words(after_edge=reset_edge), config)
    beats = env.sink.beats[first_beat:]
    scoreboard.compare(beats, result, label=label)
    return result, beats


def handover_errors(result, sent):
    """Bit errors of the model in the 100 symbols either side of TRACK entry, none of which may lie in an
    earlier trellis. A pi/8 turn of the trellis at the hand-over would cost bits there."""
    track = scoreboard.first_track_symbol(result)
    assert track is not None, "the model never enters TRACK"
    flushes = [bit.symbol for bit in result.bits if bit.discontinuity and bit.symbol <= track]
    assert flushes and flushes[-1] <= track - HANDOVER_SPAN, \
        f"the trellis of TRACK entry at symbol {track} starts at symbol {flushes[-1] if flushes else None}, " \
        f"fewer than {HANDOVER_SPAN} symbols before it"
    errors, counted = scoreboard.bit_errors_around(result, sent, track, HANDOVER_SPAN)
    assert counted >= 4 * HANDOVER_SPAN - 8, f"only {counted} bits around TRACK entry at symbol {track}"
    return track, errors


@cocotb.test()
@recorded
async def artm_lock_from_random_start(dut):
    env = TopEnv(dut, SEED, gap_max=0, stall_probability=0.1)
    config = stimulus.artm_config()
    await env.start()
    await bring_up(env, config)

    cases = ((0.02, 100), (-0.02, -100), (0.02, -100), (-0.02, 100))
    lock_times = {}
    error_rates = {}
    handovers = {}
    for trial, (offset, ppm) in enumerate(cases):
        seed = SEED + trial
        signal = stimulus.artm_signal(LOCK_TARGET + 200, seed, ebn0_db=12, frequency_offset=offset,
                                      rate_error_ppm=ppm)
        result, beats = await lock_run(env, signal, config, trial, f"seed {seed}: ")
        key = f"{offset:+.0%} {ppm:+d} ppm"
        lock_times[key] = first_locked_symbol(beats)
        error_rates[key] = lock_sweep.error_rate_after(result, signal.bits, result.first_locked_symbol())
        if result.first_locked_symbol() is not None:
            handovers[key] = handover_errors(result, signal.bits)
        log(dut, f"seed {seed}, {key}: lock at symbol {lock_times[key]}, model {result.first_locked_symbol()}, "
                 f"model BER after lock {error_rates[key]}, TRACK entry and bit errors around it "
                 f"{handovers.get(key)}")

    # The bits are identical to the model's, so a low model BER after lock means the RTL locked on the
    # right parity and timing
    false_locks = {key: rate for key, rate in error_rates.items() if rate is not None and rate >= TRUE_LOCK_BER}
    worst = None if None in lock_times.values() else max(lock_times.values())
    log(dut, f"lock symbols {lock_times}, worst {worst}, model BER after lock {error_rates}")
    assert not false_locks, f"locked on a false trellis: BER after lock {false_locks}"
    assert worst is not None and worst <= LOCK_TARGET, f"lock symbols {lock_times}, target {LOCK_TARGET}"

    # Traced hand-over: no bit error in the 200 symbols around TRACK entry
    errored = {key: value for key, value in handovers.items() if value[1]}
    assert not errored, f"bit errors around TRACK entry (symbol, errors): {errored}"


@cocotb.test()
@recorded
async def artm_parity_retry(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.artm_config(artm_acq_enable=0, parity_offset=1, fll_shift=31, freq_dwell=100,
                                  phase_dwell=300)
    signal = stimulus.artm_signal(1100, SEED, ebn0_db=12, carrier_phase=0.5, timing_offset=0.05,
                                  frequency_offset=0.001, fade=(0, 420))
    result = stimulus.artm_model(signal.words, config)
    flips = [event.source for event in result.trace.events if event.parity_flip]
    lock = result.first_locked_symbol()
    rate = lock_sweep.error_rate_after(result, signal.bits, lock)
    log(dut, f"model: parity flip at symbol {flips}, lock at {lock}, BER after lock {rate}")
    assert len(flips) == 1 and result.reacquisitions == 0, "the model does not retry exactly once"
    # The wrong parity gives a BER near 0.2, and a few error bursts in tracking stay below 0.05
    assert lock is not None and lock > flips[0] and rate < 0.05, "the model does not lock on the new parity"

    await env.start()
    await bring_up(env, config)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    await check_status(env, result)
    restarts = [symbol_of_beat(index) for index, beat in enumerate(env.sink.beats) if beat.discontinuity]
    log(dut, f"{outcome.matched} bits identical, new trellises at symbols {restarts}")
    assert len(restarts) == 2
    assert not (await env.read("STATUS")) & env.regs.CW_STATUS_REACQUIRE_MASK


@cocotb.test()
@recorded
async def artm_wrong_parity_start(dut):
    """The wrong parity from the first symbol and no fade: the lock metric must keep PHASE_ACQ from locking, so
    the retry runs and the channel locks on the right parity."""
    env = TopEnv(dut, SEED)
    config = stimulus.artm_config(artm_acq_enable=0, parity_offset=1, fll_shift=31, freq_dwell=100,
                                  phase_dwell=300)
    signal = stimulus.artm_signal(1100, SEED, ebn0_db=12, carrier_phase=0.5, timing_offset=0.05,
                                  frequency_offset=0.001)
    result = stimulus.artm_model(signal.words, config)
    flips = [event.source for event in result.trace.events if event.parity_flip]
    lock = result.first_locked_symbol()
    rate = lock_sweep.error_rate_after(result, signal.bits, lock)
    log(dut, f"model: parity flip at symbol {flips}, lock at {lock}, BER after lock {rate}")
    assert len(flips) == 1 and result.reacquisitions == 0, "the model does not retry exactly once"
    assert lock is not None and lock > flips[0] and rate < TRUE_LOCK_BER, "the model does not lock on the new parity"

    await env.start()
    await bring_up(env, config)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    await check_status(env, result)
    locked = first_locked_symbol(env.sink.beats)
    log(dut, f"{outcome.matched} bits identical, first locked bit in symbol {locked}")
    assert locked is not None and locked > flips[0]


# Flush at depth 48 with the sink at line rate


@cocotb.test()
@recorded
async def artm_flush_at_depth_48(dut):
    env = TopEnv(dut, SEED, gap_max=0, stall_probability=0.0)
    config = stimulus.artm_quick_config()
    signal = stimulus.artm_signal(2400, SEED, ebn0_db=15, frequency_offset=0.0005, timing_offset=0.05)
    await env.start()
    await bring_up(env, config)
    env.source.send(signal.words)

    # Depth 48 to 40 and back, then a mode change, each flushing a running trellis
    shallow = config.copy(traceback_depth=40)
    soqpsk = config.copy(mode=MODE_SOQPSK_MIL)
    epochs = []
    for symbol, changed in ((600, shallow), (1000, config), (1600, soqpsk)):
        await env.bench.wait_for(lambda: len(env.sink.beats) > BITS_PER_SYMBOL * symbol, 2_000_000,
                                 f"{symbol} symbols of output")
        epochs.append(fixed_channel.Epoch(await apply_epoch(env, changed), changed))

    await env.run_until_quiet()
    drops = await env.read("DROP_COUNT")
    status = await env.read("STATUS")
    restarts = [index for index, beat in enumerate(env.sink.beats) if beat.discontinuity]
    log(dut, f"epochs at symbols {[e.symbol for e in epochs]}, {len(env.sink.beats)} beats, discontinuities at "
             f"beats {restarts}, DROP_COUNT {drops}")
    assert drops == 0 and not status & env.regs.CW_STATUS_OVERFLOW_MASK, "a flush dropped bits"
    result = stimulus.artm_model(env.source.accepted_words(), config, epochs)
    outcome = scoreboard.compare(env.sink.beats, result)
    scoreboard.check_count(outcome.matched, 0, result)
    assert len(restarts) >= 4


# Path metric spread


@cocotb.test()
@recorded
async def artm_metric_spread_strong_input(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.artm_quick_config(agc_enable=0, agc_gain_init=8192)
    signal = stimulus.artm_signal(900, SEED, ebn0_db=12, carrier_phase=0.2, timing_offset=0.05, level=1.45)
    result = stimulus.artm_model(signal.words, config)
    spread = max(s for s in result.trace.metric_spread if s is not None)
    records = int(np.max(np.abs(np.array(result.trace.mf_records, dtype=np.int64))))
    log(dut, f"model: path metric spread up to {spread} ({spread / SPREAD_LIMIT:.1%} of 2^21), records up to "
             f"{records}, {result.input_saturations} saturated input samples")
    assert spread < SPREAD_LIMIT
    assert records > 20000, "the input is not strong enough"

    await env.start()
    await bring_up(env, config)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    await check_status(env, result)


# Throughput


@cocotb.test()
@recorded
async def artm_throughput_line_rate(dut):
    env = TopEnv(dut, SEED, stall_probability=0.0)
    position = env.bench.components.index(env.source)
    env.source = PacedSource(env.channel, LINE_RATE_PERIOD)
    env.bench.components[position] = env.source
    samples_per_symbol = stimulus.ARTM_SAMPLES_PER_SYMBOL
    config = stimulus.artm_quick_config()
    signal = stimulus.artm_signal(2600, SEED, ebn0_db=15, frequency_offset=0.0005, timing_offset=0.05)
    stall = env.regs.CW_STATUS_INPUT_STALL_MASK
    await env.start()
    await bring_up(env, config)
    env.source.send(signal.words)

    async def steady_window(symbols):
        """Clears STATUS, runs for `symbols` symbols of input, returns the INPUT_STALL bit, the cycles per
        symbol of the accepted input and the longest wait of a sample past its slot."""
        await env.write("STATUS", 0xFF)
        first = len(env.source.accepted)
        await env.bench.wait_for(lambda: len(env.source.accepted) >= first + symbols * samples_per_symbol,
                                 symbols * samples_per_symbol * 20, f"{symbols} symbols of input")
        edges = [edge for edge, _, _ in env.source.accepted[first:]]
        status = await env.read("STATUS")
        cycles = (edges[-1] - edges[0]) / (len(edges) - 1) * samples_per_symbol
        return status & stall, cycles, max(env.source.lateness[first:])

    # Start-up, steady state, a flush, steady state again
    await env.bench.wait_for(lambda: len(env.source.accepted) >= 300 * samples_per_symbol, 200_000, "start-up")
    first_stall, first_cycles, first_wait = await steady_window(800)
    changed = config.copy(traceback_depth=40)
    epoch = await apply_epoch(env, changed)
    await env.bench.wait_for(lambda: len(env.source.accepted) >= (epoch + 120) * samples_per_symbol, 200_000,
                             "the flush")
    second_stall, second_cycles, second_wait = await steady_window(800)

    # Back-to-back samples show how many cycles an ARTM symbol takes when the input is not the limit
    env.source.period = 1
    _, burst_cycles, _ = await steady_window(400)
    env.source.period = LINE_RATE_PERIOD
    env.source.due = env.bench.edge + 1
    await env.run_until_quiet()

    log(dut, f"{LINE_RATE_PERIOD} cycles per sample: {first_cycles:.1f} and {second_cycles:.1f} cycles per "
             f"ARTM symbol before and after the flush at symbol {epoch}, INPUT_STALL {first_stall} and "
             f"{second_stall}, a sample waited at most {first_wait} and {second_wait} cycles past its slot, "
             f"{burst_cycles:.1f} cycles per ARTM symbol with back-to-back samples")
    result = stimulus.artm_model(env.source.accepted_words(), config, [fixed_channel.Epoch(epoch, changed)])
    outcome = scoreboard.compare(env.sink.beats, result)
    scoreboard.check_count(outcome.matched, 0, result)
    assert not first_stall, "INPUT_STALL in steady state after the start-up"
    assert not second_stall, "INPUT_STALL in steady state after the flush"
    assert first_cycles <= LINE_RATE_PERIOD * samples_per_symbol + 0.5
    assert second_cycles <= LINE_RATE_PERIOD * samples_per_symbol + 0.5


# Tracking


@cocotb.test()
@recorded
async def artm_phase_step_in_tracking(dut):
    # From 20 degrees on the trellis takes the step as a pi/8 turn with a pair of bit errors, and the loop
    # never sees it, so we stay at 10
    env = TopEnv(dut, SEED, gap_max=4)
    config = stimulus.artm_quick_config()
    step_symbol = 600
    signal = stimulus.artm_signal(1100, SEED, ebn0_db=20, frequency_offset=0.0005, timing_offset=0.05,
                                  phase_step=(step_symbol, np.radians(PHASE_STEP_DEGREES)))
    result = stimulus.artm_model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None and lock < step_symbol - 200, f"the model locks at {lock}, after the planned step"

    take_up, peak, last = scoreboard.loop_phase_response(result, step_symbol, PHASE_STEP_DEGREES)
    rate = lock_sweep.error_rate_after(result, signal.bits, step_symbol - 100, guard=0)
    log(dut, f"model: lock at {lock}, the NCO takes up 80 % of the step in {take_up} symbols, then "
             f"{peak:.1f} degrees at most and {last:.1f} at the end, BER {rate} from 100 symbols before the step, "
             f"{result.lock_losses} lock losses")
    assert take_up is not None and take_up < 200, "the model's NCO does not take up the phase step"
    assert rate == 0, "the model makes bit errors at the step"
    assert result.lock_losses == 0 and result.reacquisitions == 0 and result.parity_flips == 0

    await env.start()
    await bring_up(env, config)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    await check_status(env, result, config)
    assert all(beat.locked for beat in env.sink.beats[BITS_PER_SYMBOL * step_symbol : outcome.matched])
