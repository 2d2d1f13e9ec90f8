import os

import cocotb

import stimulus
import top_artm_tests
from cwmodel import fixed_channel
from cwmodel.fixed_common import MODE_ARTM, SEQ_LOCKED
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
AFTER_LOCK = 150
CANDIDATE_SEEDS = 4


def log(dut, message):
    dut._log.info(message)


# A live APPLY that changes only PARITY_OFFSET


def locking_plan(name, model, make_signal):
    """The first candidate seed whose model run locks, its signal and the symbol AFTER_LOCK past the lock."""
    for seed in range(SEED, SEED + CANDIDATE_SEEDS):
        signal = make_signal(seed)
        states = model(signal.words).trace.states
        if SEQ_LOCKED in states:
            return seed, signal, states.index(SEQ_LOCKED) + AFTER_LOCK
    raise AssertionError(f"{name}: no candidate seed locks in the model")


async def run_parity_change(dut, name, config, image, make_signal, bits_per_symbol):
    def model(words, epochs=()):
        return fixed_channel.run_channel(words, config, image, epochs=epochs)

    seed, signal, target = locking_plan(name, model, make_signal)
    sps = signal.samples_per_symbol

    env = TopEnv(dut, seed)
    await env.start()
    if config.mode == MODE_ARTM:
        await top_artm_tests.bring_up(env, config)
    else:
        await env.bring_up(config, image)
    env.source.send(signal.words)

    # The APPLY goes in as the source reaches the planned symbol, and the epoch lands a few symbols later
    await env.bench.wait_for(lambda: len(env.source.words) <= len(signal.words) - (target - 20) * sps, 3_000_000,
                             f"symbol {target - 20} at the input")
    changed = config.copy(parity_offset=config.parity_offset ^ 1)
    await env.write("PARITY_OFFSET", env.regs.field("PARITY_OFFSET", "VALUE", changed.parity_offset))
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    epoch_symbol = await env.wait_epoch_done()

    epochs = [fixed_channel.Epoch(epoch_symbol, changed)]
    outcome, result = await env.drain_and_compare(lambda words: model(words, epochs))
    flagged = [index for index, beat in enumerate(env.sink.beats) if beat.discontinuity]
    log(dut, f"{name} seed {seed}: PARITY_OFFSET {config.parity_offset} to {changed.parity_offset} at symbol {epoch_symbol} "
             f"(planned {target}), {outcome.matched} bits identical, new trellises at beats {flagged}")

    # Without the flush the two symbols around the epoch would share one parity inside one trellis
    before, after = result.trace.tags[epoch_symbol - 1], result.trace.tags[epoch_symbol]
    assert result.trace.states[epoch_symbol - 1] == SEQ_LOCKED, "the channel is not locked at the epoch"
    assert before.parity == after.parity, "the epoch does not repeat the parity"
    assert after.flush, "the model does not flush at the epoch"
    assert flagged[:2] == [0, bits_per_symbol * epoch_symbol], "the epoch did not start one new trellis"
    assert await env.read("LOCK_LOSS_COUNT") == result.lock_losses
    assert await env.read("REACQ_COUNT") == result.reacquisitions
    if config.mode == MODE_ARTM:
        await top_artm_tests.check_status(env, result)


@cocotb.test()
@recorded
async def artm_parity_offset_apply(dut):
    await run_parity_change(dut, "ARTM", stimulus.artm_quick_config(), stimulus.artm_coefficient_image(),
                            lambda seed: stimulus.artm_signal(1400, seed, ebn0_db=20, frequency_offset=0.004),
                            top_artm_tests.BITS_PER_SYMBOL)


@cocotb.test()
@recorded
async def mil_parity_offset_apply(dut):
    await run_parity_change(dut, "SOQPSK-MIL", stimulus.quick_lock_config(), stimulus.coefficient_image(),
                            lambda seed: stimulus.soqpsk_signal(1400, seed, ebn0_db=20, frequency_offset=0.001), 1)
