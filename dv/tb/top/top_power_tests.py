import os

import cocotb
from cocotb.triggers import FallingEdge

import stimulus
from cwmodel.fixed_common import MODE_SOQPSK_MIL, MODE_SOQPSK_TG
from env import TopEnv

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
WINDOW_CYCLES = int(os.environ.get("CW_POWER_WINDOW", "4000"))
SETTLE_CYCLES = 2000
LOCK_LIMIT = 400_000

# Channel roles: traced lanes with their mode, symbol rate in Msym/s and samples per symbol
RUN_LANES = {
    0: (MODE_SOQPSK_MIL, 10.0, 8),
    1: (MODE_SOQPSK_MIL, 20.0, 4),
}
HOLD_CHANNEL = 3
HOLD_LANE = (MODE_SOQPSK_TG, 5.0, 4)
OFF_CHANNEL = 2
CLOCK_MHZ = 480


def log(dut, message):
    dut._log.info(message)


def cycles_per_sample(lane):
    _, symbol_rate, samples_per_symbol = lane
    return CLOCK_MHZ / (symbol_rate * samples_per_symbol)


def lane_signal(channel, lane, cycles):
    mode, _, samples_per_symbol = lane
    waveform = stimulus.waveforms.SOQPSK_TG if mode == MODE_SOQPSK_TG else stimulus.waveforms.SOQPSK_MIL
    symbols = int(cycles / (cycles_per_sample(lane) * samples_per_symbol))
    return stimulus.soqpsk_signal(symbols, SEED + channel, mode=waveform, ebn0_db=20,
                                  frequency_offset=0.001, rate_error_ppm=50, samples_per_symbol=samples_per_symbol)


@cocotb.test()
async def steady_state_activity(dut):
    lanes = dict(RUN_LANES)
    lanes[HOLD_CHANNEL] = HOLD_LANE
    env = TopEnv(dut, SEED, channel=0, channels=sorted(lanes), stall_probability=0)
    image = stimulus.coefficient_image()
    await env.start()

    # Real-time sources, one beat every cycles_per_sample cycles
    for channel, lane in lanes.items():
        gap = int(round(cycles_per_sample(lane))) - 1
        env.sources[channel].gap_min = gap
        env.sources[channel].gap_max = gap
        mode, _, samples_per_symbol = lane
        await env.load_coefficients(image, channel)
        await env.program(stimulus.quick_lock_config(mode, samples_per_symbol), channel)
    for channel in lanes:
        await env.set_power(env.regs.CW_POWER_RUN, channel)
    for channel, lane in lanes.items():
        env.sources[channel].send(lane_signal(channel, lane, LOCK_LIMIT).words)

    # Lock on the traced lanes, HOLD on the other
    def locked(channel):
        return any(beat.locked for beat in env.sinks[channel].beats)

    await env.bench.wait_for(lambda: all(locked(c) for c in RUN_LANES), LOCK_LIMIT, "lock on every running lane")
    await env.set_power(env.regs.CW_POWER_HOLD, HOLD_CHANNEL)
    await env.bench.cycles(SETTLE_CYCLES)
    assert all(not source.done for source in env.sources.values()), "a source ran dry before the window"

    await FallingEdge(dut.clk)
    start = env.bench.edge
    dut.u_power_trace.trace_start.value = 1
    beats = {channel: len(env.sinks[channel].beats) for channel in RUN_LANES}
    await env.bench.cycles(WINDOW_CYCLES)
    for channel in RUN_LANES:
        count = len(env.sinks[channel].beats) - beats[channel]
        log(dut, f"channel {channel}: {count} bits in the window")
        assert count > 0, f"channel {channel}: no output in the window"
    log(dut, f"activity window from edge {start}, {WINDOW_CYCLES} cycles")
