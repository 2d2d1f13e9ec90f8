import os

import cocotb
from cocotb.triggers import FallingEdge

import stimulus
from cwmodel import waveforms
from cwmodel.fixed_common import MODE_SOQPSK_MIL, MODE_SOQPSK_TG
from env import TopEnv
from top_artm_tests import program as program_artm

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
WINDOW_CYCLES = int(os.environ.get("CW_POWER_WINDOW", "4000"))
SETTLE_CYCLES = 2000
LOCK_LIMIT = 400_000
CLOCK_MHZ = 480

# Channels and their lanes: symbol rate in Msym/s and samples per symbol
ARTM_CHANNEL = 0
SOQPSK_CHANNEL = 1
OFF_CHANNEL = 2
HOLD_CHANNEL = 3
LANES = {
    ARTM_CHANNEL: (10.0, 8),
    SOQPSK_CHANNEL: (20.0, 4),
    HOLD_CHANNEL: (5.0, 4),
}


def log(dut, message):
    dut._log.info(message)


def cycles_per_sample(channel):
    symbol_rate, samples_per_symbol = LANES[channel]
    return CLOCK_MHZ / (symbol_rate * samples_per_symbol)


def symbols_for(channel, cycles):
    return int(cycles / (cycles_per_sample(channel) * LANES[channel][1]))


@cocotb.test()
async def steady_state_activity(dut):
    env = TopEnv(dut, SEED, channel=ARTM_CHANNEL, channels=sorted(LANES), stall_probability=0)
    assert OFF_CHANNEL in env.idle.channels
    image = stimulus.artm_coefficient_image()
    artm = stimulus.artm_signal(symbols_for(ARTM_CHANNEL, LOCK_LIMIT), SEED, ebn0_db=15,
                                frequency_offset=0.0005, rate_error_ppm=50, timing_offset=0.05)
    soqpsk = stimulus.soqpsk_signal(symbols_for(SOQPSK_CHANNEL, LOCK_LIMIT), SEED + 1, ebn0_db=15,
                                    frequency_offset=0.001, rate_error_ppm=50)
    held = stimulus.soqpsk_signal(symbols_for(HOLD_CHANNEL, LOCK_LIMIT), SEED + 3, mode=waveforms.SOQPSK_TG,
                                  ebn0_db=15, frequency_offset=0.001, rate_error_ppm=-50)

    # The trace starts on a rising edge of trace_start, which comes up at a random value
    dut.u_power_trace.trace_start.value = 0
    await env.start()

    # Bring-up, OFF_CHANNEL stays OFF
    for channel in LANES:
        await env.load_coefficients(image, channel)
    await program_artm(env, stimulus.artm_config())
    await env.program(stimulus.quick_lock_config(MODE_SOQPSK_MIL, 4), SOQPSK_CHANNEL)
    await env.program(stimulus.quick_lock_config(MODE_SOQPSK_TG, 4), HOLD_CHANNEL)
    for channel in LANES:
        await env.set_power(env.regs.CW_POWER_RUN, channel)

    # Real-time sources, one beat every cycles_per_sample cycles
    for channel, signal in ((ARTM_CHANNEL, artm), (SOQPSK_CHANNEL, soqpsk), (HOLD_CHANNEL, held)):
        gap = int(round(cycles_per_sample(channel))) - 1
        env.sources[channel].gap_min = gap
        env.sources[channel].gap_max = gap
        env.sources[channel].send(signal.words)

    def locked(channel):
        return any(beat.locked for beat in env.sinks[channel].beats)

    running = (ARTM_CHANNEL, SOQPSK_CHANNEL)
    await env.bench.wait_for(lambda: all(locked(c) for c in running), LOCK_LIMIT,
                             "lock of the ARTM and SOQPSK lanes")
    await env.set_power(env.regs.CW_POWER_HOLD, HOLD_CHANNEL)
    await env.bench.cycles(SETTLE_CYCLES)
    assert all(not source.done for source in env.sources.values()), "a source ran dry before the window"

    # Traced window
    await FallingEdge(dut.clk)
    start = env.bench.edge
    dut.u_power_trace.trace_start.value = 1
    beats = {channel: len(env.sinks[channel].beats) for channel in running}
    await env.bench.cycles(WINDOW_CYCLES)
    for channel in running:
        window_beats = env.sinks[channel].beats[beats[channel]:]
        log(dut, f"channel {channel}: {len(window_beats)} bits in the window, "
                 f"{sum(b.locked for b in window_beats)} of them locked")
        assert window_beats and all(b.locked for b in window_beats), f"channel {channel} not locked in the window"
    log(dut, f"activity window of {WINDOW_CYCLES} cycles from edge {start}")
