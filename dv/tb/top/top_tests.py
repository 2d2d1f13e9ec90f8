import os

import cocotb
import numpy as np

import scoreboard
import stimulus
from cwmodel import fixed_channel
from cwmodel.fixed_common import BLOCK_LENGTH
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
LOCK_TARGET = 3000


def log(dut, message):
    dut._log.info(message)


def beats_after(beats, edge):
    return [beat for beat in beats if beat.edge > edge]


def beats_up_to(beats, edge):
    return [beat for beat in beats if beat.edge <= edge]


# Long run


@cocotb.test()
@recorded
async def bit_identical_4000_symbols(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.channel_config()
    signal = stimulus.soqpsk_signal(4000, SEED, ebn0_db=15, frequency_offset=0.005, rate_error_ppm=100)
    result = stimulus.model(signal.words, config)
    await env.start(config, stimulus.coefficient_image())

    # Long stalls stay well below the 3,000 cycles that fill the FIFO at this bit rate
    start = env.bench.edge
    for offset in (20_000, 45_000, 80_000):
        env.sink.stall(start + offset, start + offset + 1500)
    outcome, _ = await env.drain_and_compare(result, signal.words)
    assert await env.read("DROP_COUNT") == 0

    # Counters and sample-rate status after every sample has been released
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
    lock = result.first_locked_symbol()
    log(dut, f"{outcome.matched} bits identical to the model, model locks at symbol {lock}, "
             f"{env.bench.edge} cycles")
    assert lock is not None, "the model does not lock on this signal"
    assert any(beat.locked for beat in env.sink.beats)


# Acquisition


@cocotb.test()
@recorded
async def lock_from_random_start(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.channel_config()
    await env.start(config, stimulus.coefficient_image())

    lock_times = {}
    for trial, (frequency_sign, rate_sign) in enumerate(((1, 1), (-1, -1), (1, -1), (-1, 1))):
        seed = SEED + trial
        signal = stimulus.soqpsk_signal(LOCK_TARGET + 200, seed, ebn0_db=12, frequency_offset=0.02 * frequency_sign,
                                        rate_error_ppm=100 * rate_sign)
        reset_edge, first_beat = await env.lock_trial(signal.words, trial, 2_000_000)
        env.source.words.clear()
        _, result = await env.drain_and_compare(lambda words: stimulus.model(words, config), after_edge=reset_edge,
                                                label=f"seed {seed}: ")
        beats = env.sink.beats[first_beat:]
        locked = [index for index, beat in enumerate(beats) if beat.locked]
        lock_times[seed] = locked[0] if locked else None
        log(dut, f"seed {seed}: lock at symbol {lock_times[seed]}, model {result.first_locked_symbol()}")

    worst = None if None in lock_times.values() else max(lock_times.values())
    log(dut, f"lock symbols {lock_times}, worst {worst}")
    assert worst is not None and worst <= LOCK_TARGET, f"lock symbols {lock_times}, target {LOCK_TARGET}"


# Output path


@cocotb.test()
@recorded
async def output_overflow(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(1600, SEED, ebn0_db=20, frequency_offset=0.001)
    result = stimulus.model(signal.words, config)
    await env.start(config, stimulus.coefficient_image())
    env.source.send(signal.words)

    # First overflow, counted exactly
    await env.bench.wait_for(lambda: len(env.sink.beats) > 100, 100_000, "the first 100 bits")
    env.sink.hold = True
    await env.bench.cycles(7000)
    env.sink.hold = False
    await env.bench.cycles(2000)
    first_drops = await env.read("DROP_COUNT")
    status = await env.read("STATUS")
    assert first_drops > 0, "a 7,000-cycle stall dropped nothing"
    assert status & env.regs.CW_STATUS_OVERFLOW_MASK

    # Second overflow with a clear of the counter while bits are dropped
    await env.bench.cycles(2000)
    env.sink.hold = True
    await env.bench.cycles(6000)
    before_clear = await env.read("DROP_COUNT")
    await env.write("DROP_COUNT", 0)
    await env.bench.cycles(2000)
    env.sink.hold = False
    await env.run_until_quiet()
    after_clear = await env.read("DROP_COUNT")

    outcome = scoreboard.compare(env.sink.beats, result, allow_gaps=True)
    gaps = [length for _, length in outcome.gaps]
    log(dut, f"gaps {gaps}, first count {first_drops}, before clear {before_clear}, after clear {after_clear}")
    assert len(gaps) == 2, f"expected two gaps in the output, found {gaps}"
    assert gaps[0] == first_drops, f"{gaps[0]} bits missing, DROP_COUNT {first_drops}"
    assert before_clear > first_drops and after_clear > 0
    unseen = gaps[1] - (before_clear - first_drops) - after_clear

    # A drop between the read and the clear three cycles later is counted by neither value
    assert unseen in (0, 1), f"{gaps[1]} bits missing in the second gap, counts give " \
                             f"{before_clear - first_drops} + {after_clear}"
    scoreboard.check_count(outcome.matched, outcome.dropped, result)


# Resets


@cocotb.test()
@recorded
async def block_reset_in_traffic(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config()
    first = stimulus.soqpsk_signal(800, SEED, ebn0_db=20, frequency_offset=0.001)
    second = stimulus.soqpsk_signal(800, SEED + 7, ebn0_db=20, frequency_offset=-0.001)
    image = stimulus.coefficient_image()
    await env.start(config, image)
    env.source.send(first.words)
    await env.bench.wait_for(lambda: len(env.source.accepted) >= 1600, 100_000, "400 symbols of input")

    # rst_n low for four cycles, with a beat on s_axis and an APB read waiting
    env.source.words.clear()
    env.source.send(second.words)
    env.sink.stall_probability = 0.0
    env.bench.reset_level = 0
    reset_edge = env.bench.edge + 1
    await env.bench.cycles(1)
    id_read = env.apb.post(False, env.address("ID"))
    await env.bench.cycles(4)
    env.bench.reset_level = 1
    release_edge = env.bench.edge + 1
    await id_read.done.wait()
    log(dut, f"rst_n low at edge {reset_edge}, high from edge {release_edge}, ID read completes at edge "
             f"{id_read.completion_edge}")
    assert id_read.rdata == env.regs.CW_ID_RESET and not id_read.error
    assert id_read.completion_edge >= release_edge + 3, "PREADY before the third edge with rst_n high"
    assert id_read.completion_edge <= release_edge + 5, "the waiting read took too long after the release"

    # Registers are back at reset, the coefficient RAM is kept
    assert await env.read("VERSION") == env.regs.CW_VERSION_RESET
    assert await env.read("TRACEBACK_DEPTH") == env.regs.CW_TRACEBACK_DEPTH_RESET
    assert await env.read("POWER") == env.regs.CW_POWER_RESET
    assert await env.read("SOFT_RESET") == env.regs.CW_SOFT_RESET_RESET(env.num_channels)
    for word in (0, 5, 17, 33):
        assert await env.coefficient(word) == image[word]

    before = beats_up_to(env.sink.beats, reset_edge)
    first_result = stimulus.model(env.source.accepted_words(up_to_edge=reset_edge - 1), config)
    scoreboard.compare(before, first_result, label="before rst_n: ")
    assert not beats_after(env.sink.beats, reset_edge), "a beat came out after rst_n"

    # The presented beat is taken at the first edge allowed after RUN
    await env.program(config)
    run_edge = await env.set_power(env.regs.CW_POWER_RUN)
    await env.bench.wait_for(lambda: env.source.accepted[-1][0] > reset_edge, 100, "the first beat after reset")
    taken = [edge for edge, _, _ in env.source.accepted if edge > reset_edge]
    log(dut, f"RUN written at edge {run_edge}, first beat taken at edge {taken[0]}")
    assert taken[0] == run_edge + 3, f"first beat at edge {taken[0]}, expected {run_edge + 3}"

    env.sink.stall_probability = 0.3
    await env.drain_and_compare(lambda words: stimulus.model(words, config), after_edge=run_edge,
                                label="after rst_n: ")


@cocotb.test()
@recorded
async def channel_reset_and_off(dut):
    env = TopEnv(dut, SEED, gap_max=0)
    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(2400, SEED, ebn0_db=20, frequency_offset=0.001)
    await env.start(config, stimulus.coefficient_image())
    env.source.send(signal.words)
    segments = []
    segment_start = 0

    for action in ("soft_reset", "off"):
        await env.bench.wait_for(lambda: len(env.sink.beats) > len(segments) * 400 + 250, 200_000,
                                 "bits before the reset")
        env.sink.hold = True
        await env.bench.cycles(1500)
        presented = env.sink.presented
        assert presented is not None, "no beat waiting on m_axis while the sink stalls"
        beats_before = len(env.sink.beats)

        # TREADY rises in the first cycle after the write completes. The sink's random stalls stay off
        # until the waiting beat is taken, or one of them could move the take to a later edge.
        address = env.address("SOFT_RESET") if action == "soft_reset" else env.address("POWER")
        if action == "soft_reset":
            value = env.regs.CW_SOFT_RESET_CHAN_MASK(env.channel)
        else:
            power = await env.read("POWER")
            value = power & ~env.regs.CW_POWER_CHAN_MASK(env.channel)
        drops_before = await env.read("DROP_COUNT")
        stall_probability = env.sink.stall_probability
        env.sink.stall_probability = 0
        transfer = env.apb.post(True, address, value)
        env.sink.hold = lambda: not transfer.completion_edge
        await transfer.done.wait()
        edge = transfer.completion_edge
        env.sink.hold = False
        await env.bench.cycles(8)
        env.sink.stall_probability = stall_probability
        taken = env.sink.beats[beats_before]
        assert taken.edge == edge + 1 and (taken.bit | taken.reliability << 4, taken.discontinuity
                                           | taken.locked << 1) == presented, \
            f"the beat waiting at the {action} was not taken unchanged at edge {edge + 1}"

        if action == "off":
            await env.bench.cycles(200)
            assert not [e for e, _, _ in env.source.accepted if edge <= e], "s_axis took a beat while OFF"
            run_edge = await env.set_power(env.regs.CW_POWER_RUN)
            await env.bench.cycles(10)
            first_after = min(e for e, _, _ in env.source.accepted if e > run_edge)
            assert first_after == run_edge + 3, f"first beat after RUN at edge {first_after}, expected " \
                                                f"{run_edge + 3}"
            restart = run_edge
        else:
            await env.bench.cycles(10)
            first_after = min(e for e, _, _ in env.source.accepted if e > edge - 1)
            assert first_after == edge + 4, f"first beat after the soft reset at edge {first_after}, " \
                                            f"expected {edge + 4}"
            restart = edge

        discarded = await env.read("DROP_COUNT") - drops_before
        status = await env.read("STATUS")
        assert not status & env.regs.CW_STATUS_OVERFLOW_MASK, "a channel reset set OVERFLOW"
        segments.append((segment_start, edge, beats_before + 1, discarded))
        segment_start = restart

    await env.run_until_quiet()

    # Each segment runs from its own reset, the first from the bring-up
    first_beat = 0
    for index, (start, stop, last_beat, discarded) in enumerate(segments):
        words = env.source.accepted_words(after_edge=start, up_to_edge=stop - 1)
        result = stimulus.model(words, config)
        beats = env.sink.beats[first_beat:last_beat]
        scoreboard.compare(beats, result, label=f"segment {index}: ")
        handed = len(beats) + discarded
        log(dut, f"segment {index}: {len(beats)} beats, {discarded} discarded, model {len(result.bits)} "
                 f"({result.certain_bits()} certain)")
        assert discarded > 0, "the stalled FIFO held no bit at the reset"
        assert result.certain_bits() - BLOCK_LENGTH <= handed <= len(result.bits), \
            "beats and discarded bits do not add up to the bits the model hands out before the reset"
        first_beat = last_beat
        assert env.sink.beats[first_beat].discontinuity == 1, "first bit after the reset lacks the flag"

    words = env.source.accepted_words(after_edge=segment_start)
    result = stimulus.model(words, config)
    outcome = scoreboard.compare(env.sink.beats[first_beat:], result, label="last segment: ")
    scoreboard.check_count(outcome.matched, 0, result)


# Coefficient RAM


@cocotb.test()
@recorded
async def coefficient_access_by_power_state(dut):
    env = TopEnv(dut, SEED)
    rng = np.random.default_rng(SEED)
    image = stimulus.coefficient_image()
    await env.start()

    # OFF: random words, read back, then the real image
    random_image = [int(v) for v in rng.integers(0, 1 << 32, 256, dtype=np.uint64)]
    await env.load_coefficients(random_image)
    assert await env.read_coefficients() == random_image
    await env.load_coefficients(image)
    assert await env.read_coefficients() == image

    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(2000, SEED, ebn0_db=20, frequency_offset=0.001)
    await env.program(config)
    await env.set_power(env.regs.CW_POWER_RUN)
    env.source.send(signal.words)

    # RUN: read back and rewrite under traffic, and across a flushing epoch that reloads the pulse cache
    await env.bench.wait_for(lambda: len(env.sink.beats) > 200, 200_000, "200 bits")
    assert await env.read_coefficients() == image
    await env.load_coefficients(image)
    await env.write("TRACEBACK_DEPTH", 24)
    apply = env.apb.post(True, env.address("APPLY"), env.regs.CW_APPLY_BUSY_MASK)
    reads = [env.apb.post(False, env._coefficient_address(word, None)) for word in range(64)]
    await apply.done.wait()
    assert not apply.error
    for word, transfer in enumerate(reads):
        await transfer.done.wait()
        env._check_coefficient_access(transfer, word)
        assert transfer.rdata == image[word]
    epoch_symbol = await env.wait_epoch_done()

    # HOLD: the core clock stops, RAM accesses still complete, and the channel continues in RUN
    await env.bench.wait_for(lambda: len(env.sink.beats) > 700, 200_000, "700 bits")
    hold_edge = await env.set_power(env.regs.CW_POWER_HOLD)
    await env.bench.cycles(100)
    state = await env.read("STATE")
    assert not state & env.regs.CW_STATE_CORE_CLOCK_MASK, "core clock still running in HOLD"
    late = [e for e, _, _ in env.source.accepted if e > hold_edge]
    assert not late, f"s_axis took beats in HOLD at edges {late[:4]}"
    assert await env.read_coefficients() == image
    await env.load_coefficients(image)
    run_edge = await env.set_power(env.regs.CW_POWER_RUN)
    await env.bench.cycles(20)
    first_after = min(e for e, _, _ in env.source.accepted if e > hold_edge)
    assert first_after == run_edge + 1, f"first beat after HOLD at edge {first_after}, expected {run_edge + 1}"

    epochs = [fixed_channel.Epoch(epoch_symbol, config.copy(traceback_depth=24))]
    await env.drain_and_compare(lambda words: stimulus.model(words, config, epochs))
    log(dut, f"epoch at symbol {epoch_symbol}, longest coefficient access phase {max(env.coefficient_cycles)} "
             f"cycles over {len(env.coefficient_cycles)} accesses")


# Input timing


@cocotb.test()
@recorded
async def input_pause_and_burst(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(1500, SEED, ebn0_db=20, frequency_offset=0.001)
    result = stimulus.model(signal.words, config)
    await env.start(config, stimulus.coefficient_image())

    split = 600 * stimulus.SAMPLES_PER_SYMBOL
    env.source.send(signal.words[:split])
    await env.bench.wait_for(lambda: env.source.done, 200_000, "the first part")
    await env.bench.cycles(20_000)

    env.source.gap_max = 0
    outcome, _ = await env.drain_and_compare(result, signal.words[split:])
    status = await env.read("STATUS")
    log(dut, f"{outcome.matched} bits identical, STATUS {status:#x}")


# Tracking


@cocotb.test()
@recorded
async def phase_step_in_tracking(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config()
    step_symbol = 1200
    signal = stimulus.soqpsk_signal(2600, SEED, ebn0_db=20, frequency_offset=0.001,
                                    phase_step=(step_symbol, np.radians(30)))
    result = stimulus.model(signal.words, config)
    lock = result.first_locked_symbol()
    assert lock is not None and lock < step_symbol - 200, f"the model locks at {lock}, after the planned step"

    # Settling in the model: the decided correlation returns within 5 degrees
    correlation = np.array([d.correlation for d in result.trace.decisions], dtype=float)
    angle = np.degrees(np.arctan2(correlation[:, 1], correlation[:, 0]))
    window = 64
    settled = None
    for start in range(step_symbol, len(angle) - window, 16):
        if abs(np.mean(angle[start : start + window])) < 5:
            settled = start - step_symbol
            break
    log(dut, f"model: lock at {lock}, phase settles {settled} symbols after the step, "
             f"{result.lock_losses} lock losses")
    assert settled is not None and settled < 800, "the model does not settle after the phase step"
    assert result.lock_losses == 0

    await env.start(config, stimulus.coefficient_image())
    outcome, _ = await env.drain_and_compare(result, signal.words)
    assert await env.read("LOCK_LOSS_COUNT") == 0
    assert all(beat.locked for beat in env.sink.beats[step_symbol : outcome.matched])


# Epochs


@cocotb.test()
@recorded
async def apply_without_flush(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(1600, SEED, ebn0_db=20, frequency_offset=0.001)
    await env.start(config, stimulus.coefficient_image())
    env.source.send(signal.words)

    # A tracking gain is no flushing field, so the channel keeps its trellis across the epoch
    await env.bench.wait_for(lambda: len(env.sink.beats) > 600, 200_000, "600 bits")
    changed = config.copy(phase_kp_trk_shift=config.phase_kp_trk_shift + 1)
    await env.program(changed)
    epoch_symbol = await env.wait_epoch_done()

    epochs = [fixed_channel.Epoch(epoch_symbol, changed)]
    outcome, _ = await env.drain_and_compare(lambda words: stimulus.model(words, config, epochs))
    assert not any(beat.discontinuity for beat in env.sink.beats[1:]), "the epoch flushed the trellis"
    log(dut, f"epoch at symbol {epoch_symbol}, {outcome.matched} bits identical")
