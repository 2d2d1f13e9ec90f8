import os
from dataclasses import dataclass

import cocotb
import numpy as np

import stimulus
from cwmodel import waveforms
from cwmodel.fixed_common import MODE_SOQPSK_MIL, MODE_SOQPSK_TG, SEQ_FREQ_ACQ, SEQ_LOCKED, SEQ_NAMES, SEQ_TRACK
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
LOCK_TARGET = 3000

# True lock: the channel ends locked, its last lock begins within the target, and from GUARD symbols into it
# at least COUNTED bits agree with the sent data to within TRUE_LOCK_BER
TRUE_LOCK_BER = 0.01
TRUE_LOCK_GUARD = 100
TRUE_LOCK_COUNTED = 300

# The symbol clock drifts through the unlocked attempts, so the output can trail the sent data by more than
# ten symbols at the end of a long start
SLIP_LIMIT = 40


def log(dut, message):
    dut._log.info(message)


@dataclass(frozen=True)
class SweepStart:
    waveform: str
    mode: int
    sweep_seed: int
    index: int
    samples_per_symbol: int
    frequency_offset: float
    rate_error_ppm: float
    symbols: int


# Starts of make acquisition (sweep seed 1, 12 dB, recommended settings) that reach LOCKED at symbol 1,729 with
# the symbol clock running fast and a sixth to a third of the bits wrong. While the timing integrator was kept
# through a reacquisition and had no limit, the TG start never locked again and the MIL start only at 3,575.
TG_FALSE_LOCK = SweepStart(waveforms.SOQPSK_TG, MODE_SOQPSK_TG, 1, 172, 4, 0.010412, -100, LOCK_TARGET + 500)
MIL_FALSE_LOCK = SweepStart(waveforms.SOQPSK_MIL, MODE_SOQPSK_MIL, 1, 157, 8, 0.005357, 100, LOCK_TARGET + 500)


def sweep_signal(start):
    signal = stimulus.acquisition_signal(start.waveform, start.index, start.sweep_seed, start.symbols)
    drawn = (signal.samples_per_symbol, round(signal.impairments["frequency_offset"], 6),
             signal.impairments["rate_error_ppm"])
    assert drawn == (start.samples_per_symbol, start.frequency_offset, start.rate_error_ppm), \
        f"start {start.index} of the sweep is now {drawn}, recorded as {start}"
    return signal


def clock_error_ppm(result, config, rate_error_ppm):
    """Symbol clock against the source in ppm for every symbol, from the timing integrator of the model."""
    integrator = np.array([event.timing_integrator for event in result.trace.events], dtype=float)
    return integrator / config.counter_step * 1e6 - rate_error_ppm


def locked_stretches(states):
    stretches = []
    first = None
    for symbol, state in enumerate(list(states) + [None]):
        if state == SEQ_LOCKED and first is None:
            first = symbol
        elif state != SEQ_LOCKED and first is not None:
            stretches.append((first, symbol))
            first = None
    return stretches


def error_rate(values, symbols, sent):
    """Fewest errors against the sent bits over the alignments within SLIP_LIMIT symbols."""
    rates = []
    for slip in range(-SLIP_LIMIT, SLIP_LIMIT + 1):
        index = symbols + slip
        if index[0] >= 0 and index[-1] < len(sent):
            rates.append(np.count_nonzero(values != sent[index]) / len(values))
    return min(rates)


def final_lock(beats, result, sent):
    """First symbol of the last locked stretch of the output and the BER from TRUE_LOCK_GUARD symbols into it,
    None for either when the output does not end locked or the stretch is too short to count."""
    if not beats or not beats[-1].locked:
        return None, None
    first = len(beats)
    while first and beats[first - 1].locked:
        first -= 1
    lock_symbol = result.bits[first].symbol
    counted = [index for index in range(first, len(beats)) if result.bits[index].symbol >= lock_symbol +
               TRUE_LOCK_GUARD]
    if len(counted) < TRUE_LOCK_COUNTED:
        return lock_symbol, None
    values = np.array([beats[index].bit for index in counted])
    symbols = np.array([result.bits[index].symbol for index in counted])
    return lock_symbol, error_rate(values, symbols, sent)


async def check_sequencer(env, result, label="", channel=None):
    state = await env.read("STATE", channel)
    seen = {
        "LOCK_LOSS_COUNT": await env.read("LOCK_LOSS_COUNT", channel),
        "REACQ_COUNT": await env.read("REACQ_COUNT", channel),
        "STATE.SEQ": env.regs.read_field("STATE", "SEQ", state),
        "STATE.LOCKED": env.regs.read_field("STATE", "LOCKED", state),
    }
    expected = {
        "LOCK_LOSS_COUNT": result.lock_losses,
        "REACQ_COUNT": result.reacquisitions,
        "STATE.SEQ": result.state,
        "STATE.LOCKED": int(result.state == SEQ_LOCKED),
    }
    assert seen == expected, f"{label}sequencer registers {seen}, model {expected}"
    return seen


# Fast-clock false lock


async def fast_clock_false_lock(dut, start):
    env = TopEnv(dut, SEED, gap_max=0, stall_probability=0.1)
    config = stimulus.channel_config(start.mode, start.samples_per_symbol)
    signal = sweep_signal(start)
    result = stimulus.model(signal.words, config)

    # How the model runs this start
    clock = clock_error_ppm(result, config, start.rate_error_ppm)
    for first, stop in locked_stretches(result.trace.states):
        chosen = [index for index, bit in enumerate(result.bits) if first <= bit.symbol < stop]
        rate = None
        if chosen:
            rate = error_rate(result.bit_values[chosen], np.array([result.bits[i].symbol for i in chosen]),
                              signal.bits)
        log(dut, f"model: LOCKED from symbol {first} to {stop}, clock {np.max(clock[first:stop]):+.0f} ppm fast "
                 f"at most, BER {rate}")
    log(dut, f"model: {result.lock_losses} lock losses, {result.reacquisitions} reacquisitions, ends in "
             f"{SEQ_NAMES[result.state]}, timing_limit {config.timing_limit}")

    await env.start(config, stimulus.coefficient_image())
    outcome, _ = await env.drain_and_compare(result, signal.words)
    await check_sequencer(env, result)

    beats = env.sink.beats[: outcome.matched]
    lock_symbol, rate = final_lock(beats, result, signal.bits)
    log(dut, f"{outcome.matched} bits identical to the model, last lock from symbol {lock_symbol}, BER {rate} "
             f"after it")
    assert rate is not None and rate < TRUE_LOCK_BER and lock_symbol <= LOCK_TARGET, \
        f"no true lock at the end: last lock from symbol {lock_symbol} with a BER of {rate} against the sent bits"


@cocotb.test()
@recorded
async def tg_fast_clock_false_lock(dut):
    await fast_clock_false_lock(dut, TG_FALSE_LOCK)


@cocotb.test()
@recorded
async def mil_fast_clock_false_lock(dut):
    await fast_clock_false_lock(dut, MIL_FALSE_LOCK)


# Timing limit


# A symbol rate 1,000 ppm off is far outside the 100 ppm of the requirements. The channel locks at symbol 729,
# and its timing integrator passes 50 ppm during TRACK and 400 ppm after LOCKED. Channel 1 takes the fast
# source with the larger limit and loses the lock in LOCKED, channel 2 the slow one with the smaller limit and
# loses it in TRACK, so both signs of the compare are used.
RATE_BEYOND_RANGE_PPM = {1: 1000, 2: -1000}
LIMIT_PPM = {1: 400, 2: 50}
LIMIT_SYMBOLS = {1: 2800, 2: 2000}


def limit_losses(result, config):
    """Symbols at which the model left TRACK or LOCKED, and the state it left. Each must come from the limit,
    so the lock metric must still be at or above the lock-off threshold."""
    states = result.trace.states
    losses = [(symbol, states[symbol]) for symbol in range(len(states) - 1)
              if states[symbol] in (SEQ_TRACK, SEQ_LOCKED) and states[symbol + 1] == SEQ_FREQ_ACQ]
    assert len(losses) == result.lock_losses
    low = [symbol for symbol, _ in losses if result.trace.lock_metric[symbol] < config.lock_off_threshold]
    assert not low, f"the model loses the lock at symbols {low} on the lock metric"
    return losses


@cocotb.test()
@recorded
async def mil_timing_limit_beyond_range(dut):
    env = TopEnv(dut, SEED, channel=1, channels=sorted(LIMIT_PPM), gap_max=0, stall_probability=0.1)
    base = stimulus.channel_config()
    configs = {}
    words = {}
    results = {}
    losses = {}
    for channel, ppm in LIMIT_PPM.items():
        signal = stimulus.soqpsk_signal(LIMIT_SYMBOLS[channel], SEED + channel, ebn0_db=20, frequency_offset=0.001,
                                        rate_error_ppm=RATE_BEYOND_RANGE_PPM[channel])
        words[channel] = signal.words

        # Without the limit the model locks and keeps the lock
        unlimited = stimulus.model(words[channel], base.copy(timing_limit=0))
        assert unlimited.first_locked_symbol() is not None and unlimited.lock_losses == 0, \
            f"channel {channel}: without the limit the model locks at {unlimited.first_locked_symbol()} and " \
            f"loses the lock {unlimited.lock_losses} times"

        configs[channel] = base.copy(timing_limit=round(base.counter_step * ppm * 1e-6))
        results[channel] = stimulus.model(words[channel], configs[channel])
        losses[channel] = [state for _, state in limit_losses(results[channel], configs[channel])]
        log(dut, f"channel {channel}: {RATE_BEYOND_RANGE_PPM[channel]:+d} ppm, timing_limit "
                 f"{configs[channel].timing_limit} ({ppm} ppm), losses in {[SEQ_NAMES[s] for s in losses[channel]]}, "
                 f"ends in {SEQ_NAMES[results[channel].state]}, without the limit lock at "
                 f"{unlimited.first_locked_symbol()}")
    assert losses[1].count(SEQ_LOCKED) >= 2, "channel 1 does not lose the lock in LOCKED twice"
    assert losses[2].count(SEQ_TRACK) >= 2, "channel 2 does not lose the lock in TRACK twice"

    await env.start()
    for channel, config in configs.items():
        await env.bring_up(config, stimulus.coefficient_image(), channel)
        env.sources[channel].send(words[channel])
    for channel, result in results.items():
        outcome, _ = await env.drain_and_compare(result, channel=channel, label=f"channel {channel}: ")
        seen = await check_sequencer(env, result, label=f"channel {channel}: ", channel=channel)
        log(dut, f"channel {channel}: {outcome.matched} bits identical to the model, {seen}")
