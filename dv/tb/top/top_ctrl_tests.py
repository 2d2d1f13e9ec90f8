import os

import cocotb
import numpy as np

import scoreboard
import stimulus
from cwmodel import fixed_channel, fixed_common, fixed_settings
from env import TopEnv, recorded
from top_power_state_tests import hold_until_stopped

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
STOPPED_CYCLES = 20_000
POLL_CYCLES = 2_000
# Starts of apply_waits_through_hold
ATTEMPTS = 12
# Cycles from a symbol strobe to the APPLY and HOLD writes of apply_at_last_core_edge, one attempt each. A
# symbol takes about 20 cycles (4 samples at the 5-cycle meter), and the writes take 6, so the window is swept
# twice around the delay at which the next strobe meets the HOLD write.
LAST_EDGE_DELAYS = [*range(8, 20), *range(8, 20)]
HOLD_CYCLES = 300
PCMFM_TABLES = ("pcmfm_feed_forward", "pcmfm_expected", "pcmfm_energy", "pcmfm_phase_step")


def log(dut, message):
    dut._log.info(message)


async def apply_bits(env):
    word = await env.read("APPLY")
    return {
        "busy": env.regs.read_field("APPLY", "BUSY", word),
        "pending": env.regs.read_field("APPLY", "PENDING", word),
        "flushing": env.regs.read_field("APPLY", "FLUSHING", word),
    }


async def hold_while_stopped(env, expected):
    """APPLY keeps its value for as long as no input arrives."""
    for _ in range(STOPPED_CYCLES // POLL_CYCLES):
        await env.bench.cycles(POLL_CYCLES)
        seen = await apply_bits(env)
        assert seen == expected, f"APPLY {seen} with the input stopped, expected {expected}"


async def wait_busy_low(env, limit_polls=200):
    for _ in range(limit_polls):
        if not (await apply_bits(env))["busy"]:
            return
        await env.bench.cycles(200)
    raise AssertionError("APPLY.BUSY did not fall")


def gain_word(env, mant, shift):
    return env.regs.field("GAIN", "MANT", mant) | env.regs.field("GAIN", "SHIFT", shift)


# Registers


@cocotb.test()
@recorded
async def table_registers(dut):
    env = TopEnv(dut, SEED)
    regs = env.regs
    rng = np.random.default_rng(SEED)
    await env.start()

    tables = [("ARTM_ENERGY_GAIN", "VALUE"), ("PCMFM_PHASE_STEP", "VALUE"), ("TIMING_LIMIT", "VALUE"),
              ("FREQ_DISC", ("MANT", "SHIFT", "ENABLE")), ("PHASE_SLOPE_LIMIT", "VALUE"),
              ("ARTM_ACQ", ("ENABLE", "EST_LENGTH_LOG2", "PSP_SHIFT", "PSP_GEAR_SHIFT")),
              ("ARTM_CELL", ("CELL_DWELL", "PSP_GEAR_TIME")), ("ARTM_CELL_THRESHOLD", "VALUE")]
    tables += [(f"PCMFM_FEED_FORWARD[{k}]", "VALUE") for k in range(regs.CW_PCMFM_FEED_FORWARD_COUNT)]
    tables += [(f"PCMFM_EXPECTED[{k}]", ("I", "Q")) for k in range(regs.CW_PCMFM_EXPECTED_COUNT)]
    tables += [(f"PCMFM_ENERGY[{k}]", "VALUE") for k in range(regs.CW_PCMFM_ENERGY_COUNT)]
    for channel in range(env.num_channels):
        for register, _ in tables:
            assert await env.read(register, channel) == 0, f"{register} of channel {channel} not 0 after reset"

    # Every bit of every field, and nothing outside the fields
    written = {}
    for register, fields in tables:
        stem = register.split("[")[0]
        mask = 0
        for name in (fields if isinstance(fields, tuple) else (fields,)):
            mask |= regs.names[f"CW_{stem}_{name}_MASK"]
        value = int(rng.integers(0, 1 << 32))
        await env.write(register, value)
        written[register] = value & mask
    for register, expected in written.items():
        seen = await env.read(register)
        assert seen == expected, f"{register} reads {seen:#010x}, wrote {expected:#010x} within its fields"
    for channel in range(env.num_channels):
        if channel != env.channel:
            assert await env.read("ARTM_ENERGY_GAIN", channel) == 0, "a write reached another channel"

    # The estimate result is read only and reads 0 with the ARTM acquisition never run
    for channel in range(env.num_channels):
        assert await env.read("ARTM_EST_RESULT", channel) == regs.CW_ARTM_EST_RESULT_RESET
    await env.write("ARTM_EST_RESULT", 0xFFFFFFFF, expect_error=1)
    assert await env.read("ARTM_EST_RESULT") == 0, "a refused write changed ARTM_EST_RESULT"

    # The gaps around the tables answer with an error
    base = regs.CW_CHAN_BASE(env.channel)
    gaps = (0x0BC, 0x138)
    for offset in gaps:
        read = await env.apb.read(base + offset)
        write = await env.apb.write(base + offset, 0xFFFFFFFF)
        assert read.error and write.error and read.rdata == 0, f"offset {offset:#05x} is not a gap"
    log(dut, f"{len(tables)} table registers per channel, {len(gaps)} gaps checked")


@cocotb.test()
@recorded
async def count_clear_beside_other_counts(dut):
    """A write of 0 to INPUT_SAT_COUNT clears that counter alone, and AGC_SAT_COUNT keeps its count."""
    env = TopEnv(dut, SEED)
    config = fixed_settings.open_loop(stimulus.channel_config()).copy(
        agc_gain_init=env.regs.CW_AGC_GAIN_INIT_RESET)
    words = [fixed_common.pack_axis_word(-2048, 0)]
    result = stimulus.model(words, config)
    counts = {"INPUT_SAT_COUNT": result.input_saturations, "AGC_SAT_COUNT": result.agc_saturations}
    assert counts == {"INPUT_SAT_COUNT": 1, "AGC_SAT_COUNT": 1}, f"the model counts {counts} for I = -2048"
    await env.start(config, stimulus.coefficient_image())
    env.source.send(words)
    await env.bench.wait_for(lambda: env.source.done, 200, "the beat being taken")
    await env.bench.cycles(40)
    seen = {name: await env.read(name) for name in counts}
    assert seen == counts, f"counters read {seen} after the beat, expected {counts}"

    # The clear of one counter leaves the other
    clear = await env.write("INPUT_SAT_COUNT", 0)
    counts["INPUT_SAT_COUNT"] = 0
    seen = {name: await env.read(name) for name in counts}
    log(dut, f"INPUT_SAT_COUNT cleared at edge {clear.completion_edge}, counters read {seen}")
    assert seen == counts, f"counters read {seen} after the clear of INPUT_SAT_COUNT, expected {counts}"


# Counts of every counter at once: three beats at -2048 at the AGC's unity start gain and two more once the AGC has
# settled below unity give INPUT_SAT_COUNT 5 and AGC_SAT_COUNT 3. With a lock-on threshold of 0 and the lock-off
# threshold at its maximum, each PHASE_ACQ on the signal goes to TRACK and loses the lock at once, and the zeros
# after the signal keep the lock metric at 0 until PHASE_ACQ runs out of dwell.
COUNTERS = ("INPUT_SAT_COUNT", "AGC_SAT_COUNT", "LOCK_LOSS_COUNT", "REACQ_COUNT")
COUNTER_CLEARS = (("AGC_SAT_COUNT", 0), ("INPUT_SAT_COUNT", 0), ("LOCK_LOSS_COUNT", 0xFFFFFFFF),
                  ("REACQ_COUNT", 0x5A5A5A5A))


@cocotb.test()
@recorded
async def count_clears_of_every_counter(dut):
    """Each counter cleared on its own while the others hold counts, so that every clear property checks the
    clear of its own counter. INPUT_SAT_COUNT is cleared after AGC_SAT_COUNT, with LOCK_LOSS_COUNT and
    REACQ_COUNT still counting, so a property of those two that took the clear of INPUT_SAT_COUNT would fire."""
    env = TopEnv(dut, SEED)
    config = stimulus.channel_config().copy(
        agc_gain_init=env.regs.CW_AGC_GAIN_INIT_RESET, freq_dwell=8, phase_dwell=40, freq_aid_dwell=0,
        phase_slope_limit=0, lock_on_threshold=0, lock_off_threshold=(1 << 20) - 1)
    full_scale = fixed_common.pack_axis_word(-2048, 0)
    signal = stimulus.soqpsk_signal(120, SEED, ebn0_db=20, frequency_offset=0.001)
    words = [full_scale] * 3 + signal.words + [full_scale] * 2 + [fixed_common.pack_axis_word(0, 0)] * 600
    result = stimulus.model(words, config)
    counts = dict(zip(COUNTERS, (result.input_saturations, result.agc_saturations, result.lock_losses,
                                 result.reacquisitions)))
    assert all(counts.values()) and len(set(counts.values())) == len(counts), f"the model counts {counts}"

    await env.start(config, stimulus.coefficient_image())
    outcome, _ = await env.drain_and_compare(result, words)
    await hold_until_stopped(env)
    seen = {name: await env.read(name) for name in COUNTERS}
    assert seen == counts, f"counters read {seen} in HOLD after the input, the model counts {counts}"

    for name, value in COUNTER_CLEARS:
        clear = await env.write(name, value)
        counts[name] = 0
        seen = {counter: await env.read(counter) for counter in COUNTERS}
        assert seen == counts, f"counters read {seen} after a write of {value:#x} to {name} at edge " \
                               f"{clear.completion_edge}, expected {counts}"
    log(dut, f"{outcome.matched} bits identical, each counter cleared alone with the others holding their counts")


@cocotb.test()
@recorded
async def artm_acq_apply_flushing(dut):
    """A waiting APPLY flushes when ARTM_ACQ.ENABLE changes, in every mode, and not for the other fields of the
    ARTM acquisition. The input stops so that each snapshot waits, and a soft reset copies it."""
    env = TopEnv(dut, SEED)
    regs = env.regs
    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(400, SEED, ebn0_db=20, frequency_offset=0.001)
    busy_mask = regs.CW_APPLY_BUSY_MASK
    await env.start()
    await env.bring_up(config, stimulus.coefficient_image())
    env.source.send(signal.words)
    await env.bench.wait_for(lambda: env.source.done, 400_000, "the signal")
    await env.bench.cycles(3000)

    steps = [
        ("ARTM_CELL", regs.field("ARTM_CELL", "CELL_DWELL", 700) | regs.field("ARTM_CELL", "PSP_GEAR_TIME", 90), 0),
        ("ARTM_CELL_THRESHOLD", regs.field("ARTM_CELL_THRESHOLD", "VALUE", 0xABCDE), 0),
        ("ARTM_ACQ", regs.field("ARTM_ACQ", "EST_LENGTH_LOG2", 10) | regs.field("ARTM_ACQ", "PSP_SHIFT", 7)
         | regs.field("ARTM_ACQ", "PSP_GEAR_SHIFT", 2), 0),
        ("ARTM_ACQ", regs.field("ARTM_ACQ", "ENABLE", 1) | regs.field("ARTM_ACQ", "EST_LENGTH_LOG2", 10), 1),
        ("ARTM_ACQ", 0, 1),
    ]
    for register, value, flushing in steps:
        await env.write(register, value)
        await env.write("APPLY", busy_mask)
        waiting = {"busy": 1, "pending": 1, "flushing": flushing}
        seen = await apply_bits(env)
        assert seen == waiting, f"APPLY {seen} after {register} = {value:#x}, expected {waiting}"
        await env.soft_reset()
        assert await apply_bits(env) == {"busy": 0, "pending": 0, "flushing": 0}
        assert await env.read(register) == value
        assert await env.read("ARTM_EST_RESULT") == 0, "SOQPSK-MIL gave an estimate result"
    log(dut, f"{len(steps)} APPLY writes of the ARTM acquisition registers, FLUSHING only for ENABLE")


# APPLY with the input stopped


@cocotb.test()
@recorded
async def apply_busy_after_input_stops(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config()
    first = stimulus.soqpsk_signal(1400, SEED, ebn0_db=20, frequency_offset=0.001)
    await env.start()
    await env.bring_up(config, stimulus.coefficient_image())
    busy_mask = env.regs.CW_APPLY_BUSY_MASK
    epoch_done = env.regs.CW_STATUS_EPOCH_DONE_MASK

    # An epoch taken about 15 symbols before the input stops cannot reach the survivor output
    split = len(first.words) - 400
    env.source.send(first.words[:split])
    await env.bench.wait_for(lambda: len(env.source.words) <= 60, 400_000, "the last 15 symbols")
    changed = config.copy(phase_kp_trk_shift=config.phase_kp_trk_shift + 1)
    await env.write("PHASE_KP_TRK", gain_word(env, changed.phase_kp_trk_mant, changed.phase_kp_trk_shift))
    await env.write("APPLY", busy_mask)
    await env.bench.wait_for(lambda: env.source.done, 100_000, "the end of the first part")
    await env.bench.cycles(3000)
    taken = {"busy": 1, "pending": 0, "flushing": 0}
    assert await apply_bits(env) == taken, "the epoch was not taken before the input stopped"
    epoch_symbol = await env.read("EPOCH_SYMBOL")
    await hold_while_stopped(env, taken)
    assert not await env.read("STATUS") & epoch_done
    log(dut, f"epoch taken at symbol {epoch_symbol} and held {STOPPED_CYCLES} cycles with the input stopped")

    # More input completes the epoch, and no bit is lost
    env.source.send(first.words[split:])
    await wait_busy_low(env)
    assert await env.read("STATUS") & epoch_done, "BUSY fell without EPOCH_DONE"
    assert await env.read("EPOCH_SYMBOL") == epoch_symbol
    await env.run_until_quiet()
    result = stimulus.model(env.source.accepted_words(), config, [fixed_channel.Epoch(epoch_symbol, changed)])
    outcome = scoreboard.compare(env.sink.beats, result)
    scoreboard.check_count(outcome.matched, 0, result)
    log(dut, f"{outcome.matched} bits identical across the stop")

    # A snapshot waits for a symbol strobe that never comes, and a soft reset copies it
    await env.write("STATUS", env.regs.CW_STATUS_MASK)
    assert not env.regs.read_field("STATE", "PARITY", await env.read("STATE"))
    again = changed.copy(track_dwell=changed.track_dwell + 37, parity_offset=1)
    await env.write("TRACK_DWELL", env.regs.field("TRACK_DWELL", "VALUE", again.track_dwell))
    await env.write("PARITY_OFFSET", env.regs.field("PARITY_OFFSET", "VALUE", again.parity_offset))
    await env.write("PCMFM_ENERGY[3]", 0x1234)
    await env.write("APPLY", busy_mask)
    waiting = {"busy": 1, "pending": 1, "flushing": int(fixed_common.is_flushing_change(changed, again))}
    assert await apply_bits(env) == waiting
    await hold_while_stopped(env, waiting)
    await env.write("APPLY", busy_mask, expect_error=1)
    reset_edge = await env.soft_reset()
    assert await apply_bits(env) == {"busy": 0, "pending": 0, "flushing": 0}, "BUSY stays through the soft reset"
    assert not await env.read("STATUS") & epoch_done, "the soft reset set EPOCH_DONE"
    assert await env.read("EPOCH_SYMBOL") == 0
    first_beat = len(env.sink.beats)

    # The channel starts again from the copied set, and the next APPLY completes as usual
    second = stimulus.soqpsk_signal(1200, SEED + 1, ebn0_db=20, frequency_offset=0.001)
    env.source.send(second.words)
    await env.bench.wait_for(lambda: len(env.sink.beats) > first_beat + 500, 400_000, "500 bits after the reset")
    await env.write("APPLY", busy_mask)
    await wait_busy_low(env)
    assert await env.read("STATUS") & epoch_done, "the APPLY after the reset set no EPOCH_DONE"
    last_epoch = await env.read("EPOCH_SYMBOL")
    assert env.regs.read_field("STATE", "PARITY", await env.read("STATE")) == 1, "STATE.PARITY is not the offset"
    await env.run_until_quiet()
    result = stimulus.model(env.source.accepted_words(after_edge=reset_edge), again,
                            [fixed_channel.Epoch(last_epoch, again)])
    beats = env.sink.beats[first_beat:]
    outcome = scoreboard.compare(beats, result, label="after the soft reset: ")
    scoreboard.check_count(outcome.matched, 0, result, label="after the soft reset: ")
    log(dut, f"{outcome.matched} bits identical after the soft reset, epoch at symbol {last_epoch}")


class SymbolStrobes:
    """Every symbol strobe that the core of the channel takes, with the power state and the edge."""

    def __init__(self, dut, channel):
        self.scope = dut.g_channel[channel].u_channel
        self.strobes = []

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        scope = self.scope
        if int(scope.core_clock_enable_q.value) and int(scope.u_interp.symbol_strobe.value):
            self.strobes.append((snapshot.edge, int(scope.ctrl_chan_power.value)))

    def quiet_edges(self, bench):
        return 0

    def skip(self, edges):
        pass

    def after(self, edge, power):
        return [e for e, state in self.strobes if e >= edge and state == power]


@cocotb.test()
@recorded
async def apply_waits_through_hold(dut):
    """APPLY and then HOLD back to back in traffic, once symbol 0 of the start has reached every unit. An APPLY
    that no symbol strobe in RUN took waits through HOLD, also once the core clock has stopped. Whether a strobe
    comes in RUN between the two writes depends on the timing, so each attempt that misses the case completes
    its APPLY in RUN and starts the channel again with a soft reset."""
    env = TopEnv(dut, SEED)
    current = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(3000, SEED, ebn0_db=20, frequency_offset=0.001)
    await env.start()
    await env.bring_up(current, stimulus.coefficient_image())
    busy_mask = env.regs.CW_APPLY_BUSY_MASK
    run_word = env.regs.CW_POWER_RUN << env.regs.CW_POWER_CHAN_SHIFT(env.channel)
    hold_word = env.regs.CW_POWER_HOLD << env.regs.CW_POWER_CHAN_SHIFT(env.channel)
    watch = env.bench.add(SymbolStrobes(dut, env.channel))
    env.source.send(signal.words)
    reset_edge = 0

    for attempt in range(ATTEMPTS):
        step = 1 if attempt % 2 == 0 else -1
        changed = current.copy(phase_kp_trk_shift=current.phase_kp_trk_shift + step)
        await env.write("PHASE_KP_TRK", gain_word(env, changed.phase_kp_trk_mant, changed.phase_kp_trk_shift))

        # APPLY and HOLD back to back. A write takes effect at E - 1, so a strobe sampled at E or later sees it.
        started = len(watch.strobes)
        await env.bench.wait_for(lambda: len(watch.strobes) > started + 50, 200_000, "50 symbols")
        apply = env.apb.post(True, env.address("APPLY"), busy_mask)
        hold = env.apb.post(True, env.address("POWER"), hold_word)
        await hold.done.wait()
        assert not apply.error and not hold.error
        await env.bench.cycles(50)
        in_run = watch.after(apply.completion_edge, env.regs.CW_POWER_RUN)
        in_hold = watch.after(apply.completion_edge, env.regs.CW_POWER_HOLD)
        log(dut, f"attempt {attempt}: APPLY at edge {apply.completion_edge}, HOLD at {hold.completion_edge}, "
                 f"symbol strobes after the APPLY in RUN {in_run} and in HOLD {in_hold}")
        if not in_run:
            break

        # Missed: the APPLY completes in RUN, and a soft reset starts the channel from the new set
        await env.write("POWER", run_word)
        await env.wait_epoch_done()
        await env.write("STATUS", env.regs.CW_STATUS_MASK)
        current = changed
        reset_edge = await env.soft_reset()
    else:
        raise AssertionError(f"no attempt of {ATTEMPTS} went to HOLD before a symbol strobe in RUN")

    # No strobe in RUN, so the snapshot waits, also once the core clock has stopped
    waiting = {"busy": 1, "pending": 1, "flushing": 0}
    assert not env.regs.read_field("STATE", "CORE_CLOCK", await env.read("STATE")), "core clock runs in HOLD"
    assert await apply_bits(env) == waiting, "the snapshot was copied in HOLD"
    await env.bench.cycles(2000)
    assert await apply_bits(env) == waiting, "APPLY changed in HOLD with the core clock stopped"
    assert not await env.read("STATUS") & env.regs.CW_STATUS_EPOCH_DONE_MASK

    # Back in RUN the copy takes place, the epoch completes, and every bit after the last start follows the model
    await env.write("POWER", run_word)
    epoch_symbol = await env.wait_epoch_done()
    assert await env.read("STATUS") & env.regs.CW_STATUS_EPOCH_DONE_MASK, "BUSY fell without EPOCH_DONE"
    await env.run_until_quiet()
    result = stimulus.model(env.source.accepted_words(after_edge=reset_edge), current,
                            [fixed_channel.Epoch(epoch_symbol, changed)])
    # The beat waiting on m_axis at the soft reset belongs to the run before it, and the new run starts flagged
    beats = [beat for beat in env.sink.beats if beat.edge > reset_edge]
    if reset_edge:
        starts = [index for index, beat in enumerate(beats) if beat.discontinuity]
        assert starts and starts[0] <= 1, f"first flagged beat after the soft reset: {starts[:1]}"
        beats = beats[starts[0]:]
    outcome = scoreboard.compare(beats, result, label=f"attempt {attempt}: ")
    scoreboard.check_count(outcome.matched, 0, result, label=f"attempt {attempt}: ")
    log(dut, f"attempt {attempt}: epoch at symbol {epoch_symbol}, {outcome.matched} bits identical")

@cocotb.test()
@recorded
async def apply_at_last_core_edge(dut):
    """APPLY and then HOLD with no cache load running, placed a swept number of cycles after a symbol strobe, so
    that in some attempts the last core edge after the HOLD write has a symbol strobe. An APPLY that no strobe in
    RUN took waits through HOLD and is taken by the first strobe after RUN. Every epoch is non-flushing, and every
    bit follows the model."""
    env = TopEnv(dut, SEED, gap_max=0)
    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(3000, SEED, ebn0_db=20, frequency_offset=0.001)
    run = env.regs.CW_POWER_RUN
    hold = env.regs.CW_POWER_HOLD
    run_word = run << env.regs.CW_POWER_CHAN_SHIFT(env.channel)
    hold_word = hold << env.regs.CW_POWER_CHAN_SHIFT(env.channel)
    busy_mask = env.regs.CW_APPLY_BUSY_MASK
    await env.start()
    watch = env.bench.add(SymbolStrobes(dut, env.channel))
    await env.bring_up(config, stimulus.coefficient_image())
    env.source.send(signal.words)
    await env.bench.wait_for(lambda: len(watch.strobes) > 50, 100_000, "50 symbols")

    current = config
    epochs = []
    hits = []
    for attempt, delay in enumerate(LAST_EDGE_DELAYS):
        step = 1 if attempt % 2 == 0 else -1
        changed = current.copy(phase_kp_trk_shift=current.phase_kp_trk_shift + step)
        await env.write("PHASE_KP_TRK", gain_word(env, changed.phase_kp_trk_mant, changed.phase_kp_trk_shift))

        # The writes start a fixed number of cycles after a strobe. A write takes effect at E - 1, so a strobe
        # sampled at E or later sees it.
        seen = len(watch.strobes)
        await env.bench.wait_for(lambda: len(watch.strobes) > seen, 1000, "a symbol strobe")
        await env.bench.cycles(delay)
        apply = env.apb.post(True, env.address("APPLY"), busy_mask)
        hold_write = env.apb.post(True, env.address("POWER"), hold_word)
        await hold_write.done.wait()
        assert not apply.error and not hold_write.error
        await env.bench.cycles(HOLD_CYCLES // 2)
        assert not env.regs.read_field("STATE", "CORE_CLOCK", await env.read("STATE")), "core clock runs in HOLD"
        in_run = [index for index, (edge, power) in enumerate(watch.strobes)
                  if edge >= apply.completion_edge and power == run]
        in_hold = [(index, edge - hold_write.completion_edge) for index, (edge, power) in enumerate(watch.strobes)
                   if edge >= apply.completion_edge and power == hold]
        if not in_run and in_hold:
            hits.append(delay)

        # Taken by a strobe in RUN before the HOLD, or else waiting through the HOLD
        expected = {"busy": 1, "pending": 0 if in_run else 1, "flushing": 0}
        for _ in range(2):
            seen_bits = await apply_bits(env)
            assert seen_bits == expected, (
                f"delay {delay}: APPLY {seen_bits} in HOLD, expected {expected} (APPLY at edge "
                f"{apply.completion_edge}, HOLD at {hold_write.completion_edge}, strobes in RUN {in_run[:2]}, "
                f"in HOLD {in_hold})")
            await env.bench.cycles(HOLD_CYCLES // 2)
        strobes_in_hold = len(watch.strobes)

        await env.write("POWER", run_word)
        epoch_symbol = await env.wait_epoch_done()
        assert await env.read("STATUS") & env.regs.CW_STATUS_EPOCH_DONE_MASK, "BUSY fell without EPOCH_DONE"
        await env.write("STATUS", env.regs.CW_STATUS_EPOCH_DONE_MASK)
        taking = in_run[0] if in_run else strobes_in_hold
        assert epoch_symbol == taking & 0xFFFF, (
            f"delay {delay}: epoch at symbol {epoch_symbol}, the strobe that must take it is symbol {taking}")
        epochs.append(fixed_channel.Epoch(epoch_symbol, changed))
        current = changed
        log(dut, f"delay {delay}: APPLY at edge {apply.completion_edge}, HOLD at {hold_write.completion_edge}, "
                 f"strobes after the APPLY in RUN {in_run[:1]} and in HOLD {in_hold} (symbol, edge after the "
                 f"HOLD write), epoch at symbol {epoch_symbol}")
    assert hits, "no attempt had a symbol strobe at the last core edge in HOLD before any in RUN"

    # The rest of the signal adds nothing, so the input ends here
    env.source.words.clear()
    await env.run_until_quiet()
    result = stimulus.model(env.source.accepted_words(), config, epochs)
    outcome = scoreboard.compare(env.sink.beats, result)
    scoreboard.check_count(outcome.matched, 0, result)
    log(dut, f"strobe at the last core edge with the APPLY waiting at delays {hits}, {len(epochs)} epochs, "
             f"{outcome.matched} bits identical")


@cocotb.test()
@recorded
async def pcmfm_tables_apply_without_flush(dut):
    """A waiting APPLY that changes only the PCM/FM tables reads FLUSHING 0, and the trellis runs on through the
    epoch without a discontinuity."""
    env = TopEnv(dut, SEED)
    config = stimulus.pcmfm_config()
    changed = config.copy(**fixed_settings.pcmfm_fields(0.71, short=True))
    assert all(getattr(changed, name) != getattr(config, name) for name in PCMFM_TABLES)
    assert not fixed_common.is_flushing_change(config, changed)
    samples = stimulus.SAMPLES_PER_SYMBOL
    signal = stimulus.pcmfm_signal(1100, SEED, ebn0_db=15, frequency_offset=0.002)
    split = 900 * samples
    await env.start()
    await env.bring_up(config, stimulus.pcmfm_coefficient_image(short=True))

    # The tables change with the input stopped, so the snapshot waits
    env.source.send(signal.words[:split])
    await env.bench.wait_for(lambda: env.source.done, 400_000, "the first part")
    await env.bench.cycles(3000)
    for register, value in env.regs.table_writes(changed):
        if register.startswith("PCMFM"):
            await env.write(register, value)
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    waiting = {"busy": 1, "pending": 1, "flushing": 0}
    for _ in range(3):
        seen = await apply_bits(env)
        assert seen == waiting, f"APPLY {seen} for a change of the PCM/FM tables alone, expected {waiting}"
        await env.bench.cycles(POLL_CYCLES)

    env.source.send(signal.words[split:])
    await wait_busy_low(env)
    assert await env.read("STATUS") & env.regs.CW_STATUS_EPOCH_DONE_MASK, "BUSY fell without EPOCH_DONE"
    epoch_symbol = await env.read("EPOCH_SYMBOL")
    await env.run_until_quiet()
    result = stimulus.pcmfm_model(env.source.accepted_words(), config, [fixed_channel.Epoch(epoch_symbol, changed)])
    outcome = scoreboard.compare(env.sink.beats, result)
    scoreboard.check_count(outcome.matched, 0, result)
    flagged = [index for index, beat in enumerate(env.sink.beats) if beat.discontinuity]
    assert result.reacquisitions == 0 and result.lock_losses == 0, "the model flushes for a loss of lock"
    assert flagged == [0], f"discontinuity flags at beats {flagged}"
    log(dut, f"epoch at symbol {epoch_symbol}, FLUSHING 0 while it waited, {outcome.matched} bits identical, "
             f"model lock at symbol {result.first_locked_symbol()}")


def tap_words(env, counts, starts):
    fields = ("Y0", "Y1", "Y2", "EL")
    count_word = sum(env.regs.field("TAP_COUNT", name, value) for name, value in zip(fields, counts))
    start_word = sum(env.regs.field("TAP_START", name, value) for name, value in zip(fields, starts))
    return count_word, start_word


@cocotb.test()
@recorded
async def apply_refuses_long_window(dut):
    """APPLY is refused when a window ends past CW_TAP_WINDOW_MAX, and the channel runs on with its old set."""
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(1200, SEED, ebn0_db=20, frequency_offset=0.001)
    limit = env.regs.CW_TAP_WINDOW_MAX
    await env.start()
    await env.bring_up(config, stimulus.coefficient_image())
    env.source.send(signal.words)
    await env.bench.wait_for(lambda: len(env.sink.beats) > 300, 400_000, "300 bits")

    # The early-late window from interpolant 15 with 32 taps ends at 47
    counts = list(config.tap_count[:3]) + [32]
    starts = list(config.tap_start[:3]) + [15]
    count_word, start_word = tap_words(env, counts, starts)
    await env.write("TAP_COUNT", count_word)
    await env.write("TAP_START", start_word)
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK, expect_error=1)
    assert await apply_bits(env) == {"busy": 0, "pending": 0, "flushing": 0}, "the refused APPLY left a mark"
    await env.run_until_quiet()
    result = stimulus.model(env.source.accepted_words(), config)
    outcome = scoreboard.compare(env.sink.beats, result)
    scoreboard.check_count(outcome.matched, 0, result)
    log(dut, f"APPLY refused, {outcome.matched} bits identical with the old set")

    # In OFF the APPLY copies at once, and each window is checked against the limit on its own
    await env.set_power(env.regs.CW_POWER_OFF)
    for pulse in range(4):
        for end, error in ((limit, 0), (limit + 1, 1)):
            counts = list(config.tap_count)
            starts = list(config.tap_start)
            counts[pulse] = 32
            starts[pulse] = end - 32
            count_word, start_word = tap_words(env, counts, starts)
            await env.write("TAP_COUNT", count_word)
            await env.write("TAP_START", start_word)
            await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK, expect_error=error)
            assert await apply_bits(env) == {"busy": 0, "pending": 0, "flushing": 0}
    log(dut, f"windows ending at {limit} taken and at {limit + 1} refused for every pulse")


# Interrupts


class IrqLog:
    """The level of irq at every rising edge, as sampled just before it."""

    def __init__(self):
        self.levels = {}

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        self.levels[snapshot.edge] = snapshot.irq

    def quiet_edges(self, bench):
        return 0

    def skip(self, edges):
        pass

    def check(self, first, last, level, what):
        wrong = [edge for edge in range(first, last + 1) if self.levels.get(edge) != level]
        assert not wrong, f"{what}: irq not {level} at edges {wrong[:5]} of {first} to {last}"


async def irq_step(env, irq, register, value, channel, before, after, what):
    """The write takes effect at E - 1 and irq follows at E, so the new level is first sampled at E + 1."""
    transfer = await env.write(register, value, channel)
    edge = transfer.completion_edge
    await env.bench.cycles(3)
    irq.check(edge - 1, edge, before, f"{what}, before the write")
    irq.check(edge + 1, edge + 3, after, f"{what}, after the write")
    return edge


@cocotb.test()
@recorded
async def irq_enable_and_summary(dut):
    channels = (0, 1)
    env = TopEnv(dut, SEED, channel=0, channels=channels)
    irq = env.bench.add(IrqLog())
    lock = env.regs.CW_STATUS_LOCK_MASK
    all_channels = (1 << env.num_channels) - 1
    config = stimulus.quick_lock_config()
    await env.start()
    start = env.bench.edge

    # Reset values
    assert await env.read("IRQ_SUMMARY") == 0
    assert await env.read("IRQ_SUMMARY_ENABLE") == all_channels
    for channel in range(env.num_channels):
        assert await env.read("IRQ_ENABLE", channel) == 0, f"IRQ_ENABLE of channel {channel} after reset"
        assert await env.read("STATUS", channel) == 0, f"STATUS of channel {channel} after reset"
    irq.check(start, env.bench.edge, 0, "after reset")

    # Lock both channels, with only LOCK of channel 0 enabled
    await env.write("IRQ_ENABLE", lock, 0)
    for channel in channels:
        await env.bring_up(config, stimulus.coefficient_image(), channel)
    for channel in channels:
        signal = stimulus.soqpsk_signal(1000, SEED + 10 * channel, ebn0_db=20, frequency_offset=0.001)
        env.sources[channel].send(signal.words)

    # Every STATUS read bounds the edge at which irq rises
    locked = [False, False]
    while not all(locked):
        if env.bench.edge > start + 400_000:
            raise AssertionError(f"LOCK did not set, channels locked {locked}")
        await env.bench.cycles(300)
        for channel in channels:
            read = await env.apb.read(env.address("STATUS", channel))
            assert not read.error
            locked[channel] = bool(read.rdata & lock)
            if channel == 0:
                irq.check(read.completion_edge, read.completion_edge, int(locked[0]),
                          f"STATUS of channel 0 reads {read.rdata:#04x}")
        summary = await env.read("IRQ_SUMMARY")
        assert not summary & 0b10, "IRQ_SUMMARY shows channel 1, whose IRQ_ENABLE is clear"
        assert summary & 1 or not locked[0], "IRQ_SUMMARY misses channel 0 with LOCK set and enabled"
    log(dut, f"both channels show LOCK at edge {env.bench.edge}, irq rose at edge "
             f"{min(edge for edge, level in irq.levels.items() if level)}")

    # The lock comes from the signal, so the model must lock too
    for channel in channels:
        outcome, result = await env.drain_and_compare(lambda words: stimulus.model(words, config),
                                                      channel=channel, label=f"channel {channel}: ")
        assert result.locked_flags.any(), f"the model of channel {channel} never locks"
    log(dut, "both channels identical to the model")

    # A STATUS bit with its IRQ_ENABLE bit clear raises nothing
    assert await env.read("STATUS", 1) & lock
    assert await env.read("IRQ_SUMMARY") == 0b01
    irq.check(env.bench.edge - 100, env.bench.edge, 1, "channel 0 locked")

    # IRQ_SUMMARY_ENABLE masks irq but not IRQ_SUMMARY
    await irq_step(env, irq, "IRQ_SUMMARY_ENABLE", all_channels & ~0b01, None, 1, 0, "channel 0 masked")
    assert await env.read("IRQ_SUMMARY") == 0b01
    await irq_step(env, irq, "IRQ_ENABLE", lock, 1, 0, 1, "LOCK of channel 1 enabled")
    assert await env.read("IRQ_SUMMARY") == 0b11
    await irq_step(env, irq, "IRQ_SUMMARY_ENABLE", all_channels & ~0b11, None, 1, 0, "both masked")
    assert await env.read("IRQ_SUMMARY") == 0b11
    held = await irq_step(env, irq, "IRQ_SUMMARY_ENABLE", all_channels, None, 0, 1, "both unmasked")

    # The soft reset keeps STATUS, IRQ_ENABLE and irq
    await env.soft_reset(1)
    await env.bench.cycles(200)
    assert await env.read("STATUS", 1) & lock, "the soft reset cleared LOCK"
    assert await env.read("IRQ_ENABLE", 1) == lock, "the soft reset changed IRQ_ENABLE"
    assert await env.read("IRQ_SUMMARY") == 0b11
    await irq_step(env, irq, "IRQ_ENABLE", 0, 0, 1, 1, "LOCK of channel 0 disabled")
    assert await env.read("IRQ_SUMMARY") == 0b10
    irq.check(held + 1, env.bench.edge, 1, "through the soft reset of channel 1")

    # The W1C clear drops IRQ_SUMMARY and irq
    await irq_step(env, irq, "STATUS", lock, 1, 1, 0, "LOCK of channel 1 cleared")
    assert not await env.read("STATUS", 1) & lock
    assert await env.read("IRQ_SUMMARY") == 0
    await env.bench.cycles(200)
    await irq_step(env, irq, "IRQ_ENABLE", lock, 0, 0, 1, "LOCK of channel 0 enabled again")
    assert await env.read("IRQ_SUMMARY") == 0b01
    await irq_step(env, irq, "IRQ_SUMMARY_ENABLE", 0b01, None, 1, 1, "channel 0 alone unmasked")

    # rst_n drops irq at once and clears every interrupt register
    env.bench.reset_level = 0
    reset_edge = env.bench.edge + 1
    await env.bench.cycles(4)
    env.bench.reset_level = 1
    await env.bench.cycles(4)
    assert await env.read("IRQ_SUMMARY") == 0
    assert await env.read("IRQ_SUMMARY_ENABLE") == all_channels
    for channel in channels:
        assert await env.read("IRQ_ENABLE", channel) == 0
        assert await env.read("STATUS", channel) == 0
    irq.check(reset_edge, env.bench.edge, 0, "from rst_n on")
    log(dut, f"irq low from edge {reset_edge}, the edge of rst_n low, to {env.bench.edge}")
