"""Gate-level tests of the netlist from X: reset and bring-up, and a short frame after them."""

import os

import cocotb

import stimulus
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))

# Cycles after the POWER write that puts the channel in RUN, with no input
IDLE_CYCLES = 500

# A short frame runs the first few hundred loop corrections and brings out its bits in a few minutes of
# Icarus. The whole-frame test runs in Verilator.
FRAME_SYMBOLS = 300


def log(dut, message):
    dut._log.info(message)


# The bench fails on X or Z on a control output at every edge it samples, from the third edge in reset on,
# and on X or Z in a valid beat or in the data of an APB read


@cocotb.test()
@recorded
async def bring_up_from_x(dut):
    env = TopEnv(dut, SEED)
    await env.start(stimulus.channel_config(), stimulus.coefficient_image())
    await env.bench.cycles(IDLE_CYCLES)
    assert await env.read("DROP_COUNT") == 0
    log(dut, f"channel in RUN at edge {env.bench.edge - IDLE_CYCLES}, every control output known to edge "
             f"{env.bench.edge}")


@cocotb.test()
@recorded
async def short_frame_from_x(dut):
    env = TopEnv(dut, SEED)
    config = stimulus.channel_config()
    signal = stimulus.soqpsk_signal(FRAME_SYMBOLS, SEED, ebn0_db=15, frequency_offset=0.005, rate_error_ppm=100)
    result = stimulus.model(signal.words, config)
    await env.start(config, stimulus.coefficient_image())
    log(dut, f"channel in RUN at edge {env.bench.edge}")

    outcome, _ = await env.drain_and_compare(result, signal.words)
    assert await env.read("DROP_COUNT") == 0
    log(dut, f"{outcome.matched} bits identical to the model, {len(signal.words)} samples, "
             f"{env.bench.edge} cycles")
