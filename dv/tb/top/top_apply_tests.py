import os

import cocotb

import scoreboard
import stimulus
from cwmodel import fixed_channel, fixed_settings, waveforms
from cwmodel.fixed_common import MODE_SOQPSK_MIL, MODE_SOQPSK_TG
from env import TopEnv, recorded
from meter_margin import SymbolWatch
from top_ctrl_tests import apply_bits, gain_word, tap_words, wait_busy_low
from top_power_state_tests import every_mode_image

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
# A channel that takes no sample for this long has stopped
TAKE_GAP_LIMIT = 20_000


def log(dut, message):
    dut._log.info(message)


async def take_every_sample(env, words):
    """Sends words and waits until the channel has taken all of them."""
    env.source.send(words)
    total = len(env.source.accepted) + len(words)
    while not env.source.done:
        seen = len(env.source.accepted)
        await env.bench.wait_for(lambda: len(env.source.accepted) > seen or env.source.done, TAKE_GAP_LIMIT,
                                 f"a sample after {seen} of {total} (s_axis_tready held low)")


async def wait_pending_low(env, polls=2000):
    for _ in range(polls):
        if not (await apply_bits(env))["pending"]:
            return
    raise AssertionError("APPLY.PENDING did not fall")


# Long windows: a window past CW_TAP_WINDOW_MAX is refused in OFF, and one that ends right at it runs at 8 samples
# per symbol without holding the input for good


@cocotb.test()
@recorded
async def long_window_refused(dut):
    env = TopEnv(dut, SEED)
    regs = env.regs
    limit = regs.CW_TAP_WINDOW_MAX
    samples = 8
    config = stimulus.channel_config(MODE_SOQPSK_MIL, samples)
    image = stimulus.coefficient_image()
    impairments = dict(ebn0_db=15, frequency_offset=0.004, rate_error_ppm=50, samples_per_symbol=samples)
    old_run = stimulus.soqpsk_signal(150, SEED, **impairments)
    signal = stimulus.soqpsk_signal(500, SEED + 1, **impairments)
    await env.start()
    await env.load_coefficients(image)
    await env.program(config)

    # The early-late window from interpolant 15 with 21 taps ends at 36
    counts = [*config.tap_count[:3], 21]
    starts = [*config.tap_start[:3], 15]
    refused_end = starts[3] + counts[3]
    count_word, start_word = tap_words(env, counts, starts)
    await env.write("TAP_COUNT", count_word)
    await env.write("TAP_START", start_word)
    transfer = await env.apb.write(env.address("APPLY"), regs.CW_APPLY_BUSY_MASK)
    assert transfer.error, f"APPLY in OFF taken with the early-late window ending at interpolant {refused_end}, " \
                           f"expected PSLVERR (CW_TAP_WINDOW_MAX {limit})"
    assert refused_end > limit, f"CW_TAP_WINDOW_MAX {limit} admits the window ending at {refused_end}"
    assert await apply_bits(env) == {"busy": 0, "pending": 0, "flushing": 0}, "the refused APPLY left a mark"

    # The old set runs
    power_edge = await env.set_power(regs.CW_POWER_RUN)
    await take_every_sample(env, old_run.words)
    outcome, _ = await env.drain_and_compare(lambda words: stimulus.model(words, config), after_edge=power_edge,
                                             label="old set: ")
    log(dut, f"APPLY refused for the window ending at {refused_end}, {outcome.matched} bits of the old set")

    # The longest window that APPLY takes
    await env.set_power(regs.CW_POWER_OFF)
    taken = config.copy(tap_count=[*config.tap_count[:3], limit - starts[3]], tap_start=starts)
    taken_end = taken.tap_start[3] + taken.tap_count[3]
    assert taken_end <= limit, f"CW_TAP_WINDOW_MAX {limit} refuses the window ending at {taken_end}"
    count_word, _ = tap_words(env, taken.tap_count, taken.tap_start)
    await env.write("TAP_COUNT", count_word)
    await env.write("APPLY", regs.CW_APPLY_BUSY_MASK)
    power_edge = await env.set_power(regs.CW_POWER_RUN)
    await take_every_sample(env, signal.words)
    outcome, result = await env.drain_and_compare(lambda words: stimulus.model(words, taken), after_edge=power_edge,
                                                  label=f"window ending at {taken_end}: ")
    log(dut, f"window ending at {taken_end}: all {len(signal.words)} samples taken, {outcome.matched} bits "
             f"identical, model lock at symbol {result.first_locked_symbol()}")


# Coefficient writes after an epoch has started reach the next epoch only


def y0_words(image, scaled):
    """The first eight words of slot 0 (SOQPSK-MIL y0), each tap at 3/4 of the image when scaled."""
    words = []
    for word in image[:8]:
        taps = [word & 0xFFFF, word >> 16]
        taps = [tap - 0x10000 if tap & 0x8000 else tap for tap in taps]
        if scaled:
            taps = [(3 * tap) >> 2 for tap in taps]
        words.append((taps[0] & 0xFFFF) | ((taps[1] & 0xFFFF) << 16))
    return words


async def rewrite_y0(env, image, base, scaled):
    """Writes the y0 words back to back and returns the new RAM image."""
    words = y0_words(base, scaled)
    await env.load_coefficients(words)
    return words + list(image[len(words):])


@cocotb.test()
@recorded
async def coefficient_write_after_epoch_start(dut):
    env = TopEnv(dut, SEED)
    regs = env.regs
    samples = 8
    config = stimulus.channel_config(MODE_SOQPSK_MIL, samples)
    image = stimulus.coefficient_image()
    signal = stimulus.soqpsk_signal(900, SEED, ebn0_db=20, frequency_offset=0.001, samples_per_symbol=samples)
    await env.start()
    await env.load_coefficients(image)
    await env.program(config)

    # The start epoch keeps the RAM of the moment the core left reset. The writes start after the first edge at
    # which s_axis could take a beat (E + 3 after the write to RUN), so none is in flight when the core leaves
    # reset, and the input comes after them.
    power_edge = await env.set_power(regs.CW_POWER_RUN)
    await env.bench.until(power_edge + 4)
    images = [image, await rewrite_y0(env, image, image, scaled=True)]
    env.source.send(signal.words)
    await env.bench.wait_for(lambda: len(env.sink.beats) > 100, 200_000, "100 bits")

    # Each epoch gets the RAM of its start, and the words written after it reach the next one
    epochs = []
    current = config
    for index in range(3):
        step = 1 if index % 2 == 0 else -1
        changed = current.copy(phase_kp_trk_mant=current.phase_kp_trk_mant + step)
        await env.write("PHASE_KP_TRK", gain_word(env, changed.phase_kp_trk_mant, changed.phase_kp_trk_shift))
        await env.write("APPLY", regs.CW_APPLY_BUSY_MASK)
        await wait_pending_low(env)
        symbol = await env.read("EPOCH_SYMBOL")
        epochs.append(fixed_channel.Epoch(symbol, changed, images[-1]))
        log(dut, f"epoch at symbol {symbol}, APPLY done at bit {len(env.sink.beats)}")
        images.append(await rewrite_y0(env, images[-1], image, scaled=index % 2 == 1))
        await wait_busy_low(env)
        current = changed

    # 80 more symbols, then the input ends
    taken = len(env.source.accepted)
    await env.bench.wait_for(lambda: len(env.source.accepted) >= taken + 80 * samples, 200_000, "80 symbols")
    env.source.words.clear()
    outcome, result = await env.drain_and_compare(
        lambda words: fixed_channel.run_channel(words, config, image, epochs=epochs))
    log(dut, f"epochs at symbols {[epoch.symbol for epoch in epochs]} with y0 at 1, 3/4, 1 and 3/4 of the image "
             f"from the start on, {outcome.matched} bits identical")


# An APPLY soon after the start: the records before the epoch keep the start set in every unit


async def early_apply(env, start, changed, image, words, delay, polls=400):
    """Starts the channel from OFF with start applied and changed in the shadows, writes APPLY delay cycles after
    the write to RUN, and compares every bit of the run with the model, the epoch at EPOCH_SYMBOL."""
    regs = env.regs
    await env.set_power(regs.CW_POWER_OFF)
    await env.program(start)
    for register, value in regs.configuration_writes(changed):
        await env.write(register, value)
    env.source.send(words)
    power_edge = await env.set_power(regs.CW_POWER_RUN)
    await env.bench.until(power_edge + delay)
    await env.write("APPLY", regs.CW_APPLY_BUSY_MASK)
    symbol = await env.wait_epoch_done(polls=polls, spacing=50)
    epoch = fixed_channel.Epoch(symbol, changed)
    outcome, result = await env.drain_and_compare(
        lambda accepted: fixed_channel.run_channel(accepted, start, image, epochs=[epoch]), after_edge=power_edge,
        label=f"APPLY {delay} cycles after RUN, epoch at symbol {symbol}: ")
    return symbol, outcome, result


@cocotb.test()
@recorded
async def early_epoch_after_start(dut):
    env = TopEnv(dut, SEED, gap_max=0)
    samples = stimulus.SAMPLES_PER_SYMBOL
    tg = stimulus.channel_config(MODE_SOQPSK_TG, samples)
    pcmfm = stimulus.pcmfm_config(samples_per_symbol=samples)
    faster = tg.copy(timing_kp_acq_shift=tg.timing_kp_acq_shift - 1)
    image = stimulus.pcmfm_coefficient_image(short=True)
    impairments = dict(ebn0_db=20, frequency_offset=0.001)
    await env.start()
    await env.load_coefficients(image)

    attempts = [("PCM/FM", pcmfm, delay) for delay in (50, 100, 150)]
    attempts += [("timing gain", faster, delay) for delay in (60, 120)]
    for number, (name, changed, delay) in enumerate(attempts):
        seed = SEED + 10 * number
        words = stimulus.soqpsk_signal(60, seed, mode=waveforms.SOQPSK_TG, **impairments).words
        if changed is pcmfm:
            words += stimulus.pcmfm_signal(100, seed + 1, **impairments).words
        else:
            words += stimulus.soqpsk_signal(100, seed + 1, mode=waveforms.SOQPSK_TG, **impairments).words
        symbol, outcome, result = await early_apply(env, tg, changed, image, words, delay)
        before = sum(1 for bit in result.bits if bit.symbol < symbol)
        log(dut, f"{name}: APPLY {delay} cycles after the write to RUN, epoch at symbol {symbol}, "
                 f"{outcome.matched} bits identical, {before} of them SOQPSK-TG bits before the epoch")


# A window that ends at CW_TAP_WINDOW_MAX in a SOQPSK-MIL epoch at 5.2 samples per symbol, which starts right
# after the symbol at which ARTM leaves FREQ_ACQ. That symbol's cell entry carries a slip of 2, and its event,
# that of the epoch's symbol m_e + 7, lands between the on-time interpolant of m_e + 8 and the next one. Applied
# there, its discards would make the record of m_e need a sample at or after A(m_e + 8), whose event is that
# record's own correction, so the slip must be dropped outside ARTM.

SLIP_SEED = 1
SLIP_TIMING_OFFSET = 0.5
SLIP_MIL_SAMPLES_PER_SYMBOL = 5.2


@cocotb.test()
@recorded
async def slip_into_window_at_limit(dut):
    env = TopEnv(dut, SEED, gap_max=0)
    regs = env.regs
    strobes = env.bench.add(SymbolWatch(dut, env.channel))
    image = every_mode_image()
    artm = stimulus.artm_config(4)
    signal = stimulus.artm_signal(artm.freq_dwell + 160, SLIP_SEED, 4, ebn0_db=20, frequency_offset=0.0005,
                                  timing_offset=SLIP_TIMING_OFFSET)
    planned = fixed_channel.run_channel(signal.words, artm, image)
    entry = scoreboard.artm_cells(planned)[0]
    assert entry.cell == 0 and entry.slip >= 2, f"cell 0 entry {entry}, expected a slip of 2 or 3"
    symbol = entry.symbol + 1

    base = stimulus.channel_config(MODE_SOQPSK_MIL, 4)
    step, reciprocal = fixed_settings.counter_registers(SLIP_MIL_SAMPLES_PER_SYMBOL)
    mil = base.copy(counter_step=step, counter_reciprocal=reciprocal,
                    tap_count=[*base.tap_count[:3], regs.CW_TAP_WINDOW_MAX - 15], tap_start=[*base.tap_start[:3], 15])

    await env.start(artm, image)
    env.source.send(signal.words)
    for register, value in regs.configuration_writes(mil):
        await env.write(register, value)
    await env.bench.wait_for(lambda: strobes.count == symbol - 1, 2_000_000, f"the strobe of symbol {symbol - 1}")
    transfer = await env.apb.write(env.address("APPLY"), regs.CW_APPLY_BUSY_MASK)
    assert not transfer.error, "APPLY refused the window ending at CW_TAP_WINDOW_MAX"
    await wait_pending_low(env)
    epoch_symbol = await env.read("EPOCH_SYMBOL")
    assert epoch_symbol == symbol, f"the epoch started at symbol {epoch_symbol}, aimed at {symbol}"
    log(dut, f"cell 0 entry at symbol {entry.symbol} with a slip of {entry.slip}, SOQPSK-MIL from symbol {symbol}")

    while not env.source.done:
        seen = len(env.source.accepted)
        await env.bench.wait_for(lambda: len(env.source.accepted) > seen or env.source.done, TAKE_GAP_LIMIT,
                                 f"sample {seen} of {len(signal.words)} (s_axis_tready held low), the epoch at "
                                 f"symbol {symbol}")
    outcome, _ = await env.drain_and_compare(
        lambda words: fixed_channel.run_channel(words, artm, image, epochs=[fixed_channel.Epoch(symbol, mil)]))
    log(dut, f"all {len(signal.words)} samples taken, {outcome.matched} bits identical")


# Windows at CW_TAP_WINDOW_MAX from a source that never pauses into a sink that never stalls: SOQPSK-MIL at both
# rates from a start, and a live change into it from PCM/FM at 8 samples per symbol, whose full windows end at
# the limit too, so that the first events of the SOQPSK-MIL epoch wait on PCM/FM records


def mil_at_window_limit(env, samples):
    base = stimulus.channel_config(MODE_SOQPSK_MIL, samples)
    start = 15
    return base.copy(tap_count=[*base.tap_count[:3], env.regs.CW_TAP_WINDOW_MAX - start],
                     tap_start=[*base.tap_start[:3], start])


def window_end(config):
    return max(start + count for start, count in zip(config.tap_start, config.tap_count) if count)


@cocotb.test()
@recorded
async def window_at_limit_steady_source(dut):
    env = TopEnv(dut, SEED, gap_max=0, stall_probability=0)
    regs = env.regs
    await env.start()
    await env.load_coefficients(stimulus.coefficient_image())

    for number, samples in enumerate((8, 4)):
        config = mil_at_window_limit(env, samples)
        assert window_end(config) == regs.CW_TAP_WINDOW_MAX
        signal = stimulus.soqpsk_signal(300, SEED + number, ebn0_db=15, frequency_offset=0.004, rate_error_ppm=50,
                                        samples_per_symbol=samples)
        await env.set_power(regs.CW_POWER_OFF)
        await env.program(config)
        power_edge = await env.set_power(regs.CW_POWER_RUN)
        await take_every_sample(env, signal.words)
        outcome, _ = await env.drain_and_compare(lambda words: stimulus.model(words, config), after_edge=power_edge,
                                                 label=f"{samples} samples per symbol: ")
        log(dut, f"{samples} samples per symbol, early-late window ending at {window_end(config)}: all "
                 f"{len(signal.words)} samples taken, {outcome.matched} bits identical")


@cocotb.test()
@recorded
async def live_change_into_window_at_limit(dut):
    env = TopEnv(dut, SEED, gap_max=0, stall_probability=0)
    regs = env.regs
    samples = 8
    pcmfm = stimulus.pcmfm_config(samples_per_symbol=samples)
    mil = mil_at_window_limit(env, samples)
    image = stimulus.pcmfm_coefficient_image(short=False)
    assert window_end(pcmfm) == regs.CW_TAP_WINDOW_MAX, f"PCM/FM windows end at {window_end(pcmfm)}"
    impairments = dict(ebn0_db=15, frequency_offset=0.004, rate_error_ppm=50, samples_per_symbol=samples)
    before = stimulus.pcmfm_signal(200, SEED, **impairments).words
    after = stimulus.soqpsk_signal(300, SEED + 1, **impairments).words

    await env.start(pcmfm, image)
    env.source.send(before + after)
    for register, value in regs.configuration_writes(mil):
        await env.write(register, value)
    await env.bench.wait_for(lambda: len(env.source.accepted) >= 196 * samples, 400_000, "196 PCM/FM symbols")
    transfer = await env.apb.write(env.address("APPLY"), regs.CW_APPLY_BUSY_MASK)
    assert not transfer.error, "APPLY refused SOQPSK-MIL with the early-late window ending at CW_TAP_WINDOW_MAX"
    await wait_pending_low(env)
    symbol = await env.read("EPOCH_SYMBOL")

    await take_every_sample(env, [])
    outcome, _ = await env.drain_and_compare(
        lambda words: fixed_channel.run_channel(words, pcmfm, image, epochs=[fixed_channel.Epoch(symbol, mil)]))
    log(dut, f"PCM/FM to SOQPSK-MIL at symbol {symbol}, all {len(before) + len(after)} samples taken, "
             f"{outcome.matched} bits identical")


# Coefficient writes after an epoch start in SOQPSK-TG, whose y0 pulse is slot 3. Every rewrite takes 3/4 of the
# taps that the RAM holds, so each epoch has taps of its own.

TG_Y0_WORD = 16 * 3


async def scale_tg_y0(env, ram):
    words = y0_words(ram[TG_Y0_WORD:], scaled=True)
    await env.load_coefficients(words, first_word=TG_Y0_WORD)
    return ram[:TG_Y0_WORD] + words + ram[TG_Y0_WORD + len(words):]


@cocotb.test()
@recorded
async def tg_coefficient_write_after_epoch_start(dut):
    env = TopEnv(dut, SEED)
    regs = env.regs
    samples = 8
    config = stimulus.channel_config(MODE_SOQPSK_TG, samples)
    image = list(stimulus.coefficient_image())
    signal = stimulus.soqpsk_signal(900, SEED, mode=waveforms.SOQPSK_TG, ebn0_db=20, frequency_offset=0.001,
                                    samples_per_symbol=samples)
    await env.start()
    await env.load_coefficients(image)
    await env.program(config)

    # Start epoch, rewritten after the core left reset and before the input
    power_edge = await env.set_power(regs.CW_POWER_RUN)
    await env.bench.until(power_edge + 4)
    ram = await scale_tg_y0(env, image)
    env.source.send(signal.words)
    await env.bench.wait_for(lambda: len(env.sink.beats) > 100, 200_000, "100 bits")

    epochs = []
    current = config
    for index in range(3):
        step = 1 if index % 2 == 0 else -1
        changed = current.copy(phase_kp_trk_mant=current.phase_kp_trk_mant + step)
        await env.write("PHASE_KP_TRK", gain_word(env, changed.phase_kp_trk_mant, changed.phase_kp_trk_shift))
        await env.write("APPLY", regs.CW_APPLY_BUSY_MASK)
        await wait_pending_low(env)
        symbol = await env.read("EPOCH_SYMBOL")
        epochs.append(fixed_channel.Epoch(symbol, changed, ram))
        ram = await scale_tg_y0(env, ram)
        await wait_busy_low(env)
        current = changed

    taken = len(env.source.accepted)
    await env.bench.wait_for(lambda: len(env.source.accepted) >= taken + 80 * samples, 200_000, "80 symbols")
    env.source.words.clear()
    outcome, _ = await env.drain_and_compare(
        lambda words: fixed_channel.run_channel(words, config, image, epochs=epochs))
    log(dut, f"SOQPSK-TG epochs at symbols {[epoch.symbol for epoch in epochs]}, slot 3 taken to 3/4 after the "
             f"start and after each epoch start, {outcome.matched} bits identical")


# Early epochs after a start from SOQPSK-TG: ARTM as the new set, and epochs before symbol 8, which a slow source
# gives because symbol 0 then reaches the sequencer after fewer strobes


def tg_then(name, seed, lead, symbols):
    impairments = dict(ebn0_db=20, frequency_offset=0.001)
    words = stimulus.soqpsk_signal(lead, seed, mode=waveforms.SOQPSK_TG, **impairments).words
    if name == "ARTM":
        return words + stimulus.artm_signal(symbols, seed + 1, 4, **impairments).words
    if name == "PCM/FM":
        return words + stimulus.pcmfm_signal(symbols, seed + 1, **impairments).words
    return words + stimulus.soqpsk_signal(symbols, seed + 1, mode=waveforms.SOQPSK_TG, **impairments).words


async def early_attempts(env, start, attempts):
    image = every_mode_image()
    await env.load_coefficients(image)
    symbols = []
    for number, (name, changed, gap, delay) in enumerate(attempts):
        # A slow run is kept short, and it still ends well after the hand-out of its epoch symbol
        env.source.gap_min = env.source.gap_max = gap
        words = tg_then(name, SEED + 10 * number, *((20, 60) if gap else (60, 100)))
        symbol, outcome, result = await early_apply(env, start, changed, image, words, delay, polls=2000)
        before = sum(1 for bit in result.bits if bit.symbol < symbol)
        log(env.dut, f"{name}: gap {gap}, APPLY {delay} cycles after the write to RUN, epoch at symbol {symbol}, "
                     f"{outcome.matched} bits identical, {before} of them SOQPSK-TG bits before the epoch")
        symbols.append(symbol)
    return symbols


@cocotb.test()
@recorded
async def early_artm_epoch_after_start(dut):
    env = TopEnv(dut, SEED, gap_max=0)
    tg = stimulus.channel_config(MODE_SOQPSK_TG, 4)
    artm = stimulus.artm_config(4)
    await env.start()
    await early_attempts(env, tg, [("ARTM", artm, 0, 50), ("ARTM", artm, 0, 150), ("ARTM", artm, 100, 0)])


@cocotb.test()
@recorded
async def early_epoch_slow_source(dut):
    env = TopEnv(dut, SEED, gap_max=0)
    tg = stimulus.channel_config(MODE_SOQPSK_TG, 4)
    faster = tg.copy(timing_kp_acq_shift=tg.timing_kp_acq_shift - 1)
    pcmfm = stimulus.pcmfm_config(samples_per_symbol=4)
    attempts = [("timing gain", faster, 0, 0), ("timing gain", faster, 30, 0), ("PCM/FM", pcmfm, 100, 0)]
    await env.start()
    symbols = await early_attempts(env, tg, attempts)
    # Coverage of the case, not an expected value: the slow runs must give epochs before symbol 8
    assert min(symbols) < 8, f"epochs at symbols {symbols}, none before symbol 8"
