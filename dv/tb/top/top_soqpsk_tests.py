import os
from collections import Counter

import cocotb
import numpy as np

import scoreboard
import stimulus
from cwmodel import fixed_channel, fixed_settings, waveforms
from cwmodel.fixed_common import COUNTER_ONE, MODE_SOQPSK_MIL, MODE_SOQPSK_TG
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
LOCK_TARGET = 3000
TG_WINDOW = 12
TG_SLOTS = (3, 4, 5)
TG_STARTS = [12, 10, 0, 12]

# Clock cycles per input beat of a real-time source: 480 MHz over the sample rate
CYCLES_AT_20_MSYM_4_SPS = 6
CYCLES_AT_50_KSYM_8_SPS = 1200

# Samples on either side of a corner case that arrive at the slow rate
SLOW_MARGIN = 40


def log(dut, message):
    dut._log.info(message)


def tg_signal(num_symbols, seed, **impairments):
    return stimulus.soqpsk_signal(num_symbols, seed, mode=waveforms.SOQPSK_TG, **impairments)


def check_tg_windows(config, image):
    assert config.tap_count == [TG_WINDOW, TG_WINDOW, 0, TG_WINDOW], f"TG tap counts {config.tap_count}"
    assert config.tap_start == TG_STARTS, f"TG window starts {config.tap_start}"
    for slot in TG_SLOTS:
        words = image[16 * slot : 16 * slot + 16]
        assert any(words[: TG_WINDOW // 2]) and not any(words[TG_WINDOW // 2 :]), \
            f"slot {slot} does not hold exactly {TG_WINDOW} taps"


async def check_status(env, result, config, dut):
    expected = {
        "INPUT_SAT_COUNT": result.input_saturations,
        "AGC_SAT_COUNT": result.agc_saturations,
        "LOCK_LOSS_COUNT": result.lock_losses,
        "REACQ_COUNT": result.reacquisitions,
        "AGC_GAIN": result.agc_gain_in_use,
        "FLL_FREQUENCY": result.fll_frequency & 0xFFFFFFFF,
        "EBN0": scoreboard.settled_ebn0(result, config),
    }
    seen = {name: await env.read(name) for name in expected}
    log(dut, f"status {seen}")
    assert seen == expected, f"status registers {seen}, model {expected}"


# Interpolator corner cases in the model trace


def double_underflows(result):
    """Basepoints that gave two interpolants."""
    counts = Counter(result.trace.interpolant_basepoint)
    return sorted(b for b, count in counts.items() if count == 2)


def steps_above_one(result):
    return sum(1 for step in result.trace.counter_step if step > COUNTER_ONE)


def windows_without_strobe(result, samples_per_symbol):
    """Symbols m after which the next samples_per_symbol samples hold no symbol strobe."""
    basepoints = np.array(result.trace.basepoints)
    return [int(m) for m in np.nonzero(np.diff(basepoints) > samples_per_symbol)[0]]


# SOQPSK-TG long run


@cocotb.test()
@recorded
async def tg_bit_identical_4000_symbols(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.channel_config(MODE_SOQPSK_TG)
    image = stimulus.coefficient_image()
    check_tg_windows(config, image)
    signal = tg_signal(4000, SEED, ebn0_db=15, frequency_offset=0.005, rate_error_ppm=100)
    result = stimulus.model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None, "the model does not lock on this signal"
    await env.start(config, image)

    start = env.bench.edge
    for offset in (20_000, 45_000, 80_000):
        env.sink.stall(start + offset, start + offset + 1500)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    assert await env.read("DROP_COUNT") == 0
    await check_status(env, result, config, dut)
    locked = sum(beat.locked for beat in env.sink.beats)
    log(dut, f"{outcome.matched} bits identical to the model, {locked} locked, model locks at symbol {lock}, "
             f"{env.bench.edge} cycles")
    assert locked > 0


# Frequency discriminator in FREQ_ACQ, and across its end into PHASE_ACQ


async def discriminator_case(dut, mode, signal):
    env = TopEnv(dut, SEED)
    config = stimulus.channel_config(mode, acquisition=fixed_settings.DISCRIMINATOR_ACQUISITION)
    assert config.freq_disc_enable == 1 and config.freq_disc_mant > 0
    result = stimulus.model(signal.words, config)
    await env.start(config, stimulus.coefficient_image())

    start = env.bench.edge
    env.sink.stall(start + 30_000, start + 31_500)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    await check_status(env, result, config, dut)
    # With the cross-product update off, only discriminator steps move F_fll
    assert result.fll_frequency != config.nco_frequency_init, "no discriminator step reached F_fll"
    offset = signal.impairments["frequency_offset"]
    residual = result.fll_frequency / 2.0**32 * signal.samples_per_symbol
    log(dut, f"{outcome.matched} bits identical to the model, F_fll at the end {residual:+.4f} cycles per symbol "
             f"against an offset of {offset:+.4f}, {env.bench.edge} cycles")


@cocotb.test()
async def disc_bit_identical_across_freq_acq(dut):
    """SOQPSK-MIL at 12 dB with the timing half a symbol off and the stage enabled, through the 500 symbols
    of FREQ_ACQ and on into PHASE_ACQ."""
    signal = stimulus.soqpsk_signal(950, SEED, ebn0_db=12, frequency_offset=0.015, rate_error_ppm=100,
                                    timing_offset=0.5)
    await discriminator_case(dut, MODE_SOQPSK_MIL, signal)


@cocotb.test()
async def disc_tg_bit_identical_across_freq_acq(dut):
    """SOQPSK-TG at 12 dB with the stage enabled, across the end of FREQ_ACQ, and after the reacquisition at
    symbol 999 back in FREQ_ACQ with steps still on their way to F_fll when the input ends."""
    signal = tg_signal(1200, SEED, ebn0_db=12, frequency_offset=-0.015, rate_error_ppm=-100)
    await discriminator_case(dut, MODE_SOQPSK_TG, signal)


@cocotb.test()
async def disc_enable_by_apply(dut):
    """SOQPSK-MIL in FREQ_ACQ on the cross-product FLL, then the stage switched on and off again by APPLY,
    which changes no flushing field. The stage must freeze its history while off, and the cross-product
    update must stop and restart at the application sample of each epoch."""
    env = TopEnv(dut, SEED)
    config = stimulus.channel_config(MODE_SOQPSK_MIL, acquisition=fixed_settings.DISCRIMINATOR_ACQUISITION,
                                     freq_disc_enable=0)
    signal = stimulus.soqpsk_signal(950, SEED, ebn0_db=12, frequency_offset=0.01, rate_error_ppm=100)
    await env.start(config, stimulus.coefficient_image())
    env.source.send(signal.words)

    epochs = []
    current = config
    for bits, enable in ((100, 1), (250, 0), (350, 1)):
        await env.bench.wait_for(lambda: len(env.sink.beats) > bits, 400_000, f"{bits} bits")
        current = current.copy(freq_disc_enable=enable)
        await env.program(current)
        epochs.append(fixed_channel.Epoch(await env.wait_epoch_done(), current))

    outcome, result = await env.drain_and_compare(lambda words: stimulus.model(words, config, epochs))
    assert not any(beat.discontinuity for beat in env.sink.beats[1:]), "an epoch flushed the trellis"
    await check_status(env, result, config, dut)
    log(dut, f"epochs at symbols {[epoch.symbol for epoch in epochs]}, {outcome.matched} bits identical")


# SOQPSK-TG acquisition


@cocotb.test()
@recorded
async def tg_lock_from_random_start(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.channel_config(MODE_SOQPSK_TG)
    await env.start(config, stimulus.coefficient_image())

    lock_times = {}
    for trial, (frequency_sign, rate_sign) in enumerate(((1, 1), (-1, -1), (1, -1), (-1, 1))):
        seed = SEED + trial
        signal = tg_signal(LOCK_TARGET + 200, seed, ebn0_db=12, frequency_offset=0.02 * frequency_sign,
                           rate_error_ppm=100 * rate_sign)
        reset_edge, first_beat = await env.lock_trial(signal.words, trial, 2_000_000)
        env.source.words.clear()
        _, result = await env.drain_and_compare(lambda words: stimulus.model(words, config), after_edge=reset_edge,
                                                label=f"seed {seed}: ")
        beats = env.sink.beats[first_beat:]
        locked = [index for index, beat in enumerate(beats) if beat.locked]
        lock_times[seed] = locked[0] if locked else None
        log(dut, f"seed {seed}, offset {0.02 * frequency_sign:+.2f}, {100 * rate_sign:+d} ppm: lock at symbol "
                 f"{lock_times[seed]}, model {result.first_locked_symbol()}")

    worst = None if None in lock_times.values() else max(lock_times.values())
    log(dut, f"lock symbols {lock_times}, worst {worst}")
    assert worst is not None and worst <= LOCK_TARGET, f"lock symbols {lock_times}, target {LOCK_TARGET}"


# Interpolator at the rate extremes


@cocotb.test()
@recorded
async def two_underflows_at_20_msym(dut):
    # A source 100 ppm slow gives symbols 100 ppm fast against the samples, so the counter step exceeds 1
    env = TopEnv(dut, SEED, gap_max=CYCLES_AT_20_MSYM_4_SPS - 1)
    env.source.gap_min = CYCLES_AT_20_MSYM_4_SPS - 1
    config = stimulus.quick_lock_config(MODE_SOQPSK_TG)
    signal = tg_signal(2000, SEED, ebn0_db=20, frequency_offset=0.001, rate_error_ppm=100)
    result = stimulus.model(signal.words, config)
    doubles = double_underflows(result)
    above = steps_above_one(result)
    log(dut, f"model: {len(doubles)} basepoints with two interpolants (first {doubles[:6]}), {above} of "
             f"{len(result.trace.counter_step)} steps above one sample, lock at {result.first_locked_symbol()}")
    assert doubles, "the model trace has no sample with two underflows"
    assert above, "the counter step never exceeds one sample"

    await env.start(config, stimulus.coefficient_image())
    outcome, _ = await env.drain_and_compare(result, signal.words)
    taken = [edge for edge, _, _ in env.source.accepted]
    period = (taken[-1] - taken[0]) / (len(taken) - 1)
    log(dut, f"{outcome.matched} bits identical, one beat per {period:.2f} cycles")


@cocotb.test()
@recorded
async def symbol_without_strobe_at_50_ksym(dut):
    samples_per_symbol = 8
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config(samples_per_symbol=samples_per_symbol)
    signal = stimulus.soqpsk_signal(1200, SEED, ebn0_db=20, frequency_offset=0.001, rate_error_ppm=-100,
                                    samples_per_symbol=samples_per_symbol)
    result = stimulus.model(signal.words, config)
    empty = windows_without_strobe(result, samples_per_symbol)
    log(dut, f"model: {len(empty)} symbol windows of {samples_per_symbol} samples without a strobe (after "
             f"symbols {empty}), lock at {result.first_locked_symbol()}")
    assert empty, "the model trace has no symbol window without a strobe"

    # The whole run at 1,200 cycles a beat takes too long, so the source keeps the 50 ksym/s rate only around
    # each window and sends at the 80 Msample/s rate elsewhere
    basepoints = result.trace.basepoints
    slow = set()
    for m in empty:
        slow.update(range(basepoints[m] - SLOW_MARGIN, basepoints[m + 1] + SLOW_MARGIN))
    fast_rng = np.random.default_rng(SEED + 3)

    def gap_for(index):
        if index in slow:
            return CYCLES_AT_50_KSYM_8_SPS - 1
        return int(fast_rng.integers(0, 2 * CYCLES_AT_20_MSYM_4_SPS - 1))

    env.source.gap_for = gap_for

    # Between slow beats every port is quiet, so the bench lets the clock run and the sink stalls
    env.bench.fast_forward = True
    env.sink.stall_when_quiet = True
    await env.start(config, stimulus.coefficient_image())
    outcome, _ = await env.drain_and_compare(result, signal.words, poll=200)
    slow_taken = sum(1 for _, index, _ in env.source.accepted if index in slow)
    log(dut, f"{outcome.matched} bits identical, {slow_taken} beats at the 50 ksym/s rate, {env.bench.edge} "
             f"cycles of which {env.bench.skipped_edges} without the per-cycle loop")


# Tracking


@cocotb.test()
@recorded
async def tg_phase_step_in_tracking(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config(MODE_SOQPSK_TG)
    step_symbol = 1200
    signal = tg_signal(2600, SEED, ebn0_db=20, frequency_offset=0.001, phase_step=(step_symbol, np.radians(30)))
    result = stimulus.model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None and lock < step_symbol - 200, f"the model locks at {lock}, after the planned step"

    # Settling in the model: the decided correlation returns within 5 degrees
    correlation = np.array([d.correlation for d in result.trace.decisions], dtype=float)
    angle = np.degrees(np.arctan2(correlation[:, 1], correlation[:, 0]))
    window = 64
    before = np.mean(np.abs(angle[step_symbol - window : step_symbol]))
    settled = None
    for start in range(step_symbol, len(angle) - window, 16):
        if abs(np.mean(angle[start : start + window])) < 5:
            settled = start - step_symbol
            break
    log(dut, f"model: lock at {lock}, mean phase error {before:.1f} degrees before the step, settles {settled} "
             f"symbols after it, {result.lock_losses} lock losses")
    assert settled is not None and 0 < settled < 800, "the model does not settle after the phase step"
    assert result.lock_losses == 0 and result.reacquisitions == 0

    await env.start(config, stimulus.coefficient_image())
    outcome, _ = await env.drain_and_compare(result, signal.words)
    assert await env.read("LOCK_LOSS_COUNT") == 0
    assert await env.read("REACQ_COUNT") == 0
    assert all(beat.locked for beat in env.sink.beats[step_symbol : outcome.matched])
