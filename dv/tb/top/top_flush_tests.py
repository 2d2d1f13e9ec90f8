import os

import cocotb

import stimulus
from cwmodel import fixed_channel
from env import TopEnv, recorded
from meter_margin import SURVIVOR_LEAD_LIMIT, MeterMargin, SurvivorHolds, SurvivorLead, SymbolWatch
from top_power_state_tests import REAL_TIME_PERIOD, discard_bursts, every_mode_image, flush_symbols, real_time_source

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
SYMBOL_MASK = 0xFFFF

# doc/numerics.rst, "Survivor memory and traceback"
BLOCK_SYMBOLS = 8


def log(dut, message):
    dut._log.info(message)


class FlushBench:
    """One channel fed at 80 Msample/s by a source that discards a sample arriving while the previous one
    still waits, with probes on the meter, the survivor memory and the symbol strobes."""

    def __init__(self, dut):
        self.env = TopEnv(dut, SEED, stall_probability=0.0)
        self.source = real_time_source(self.env)
        bench = self.env.bench
        self.margin = bench.add(MeterMargin(dut, self.env.channel))
        self.holds = bench.add(SurvivorHolds(dut, self.env.channel))
        self.strobes = bench.add(SymbolWatch(dut, self.env.channel))

    async def apply_at(self, symbol, writes):
        """Writes the shadows, then APPLY after the strobe of symbol - 1, so that the epoch starts at symbol.
        Returns the epoch symbol once BUSY has fallen."""
        env = self.env
        for register, value in writes:
            await env.write(register, value)
        target = (symbol - 1) & SYMBOL_MASK
        assert self.strobes.count is None or self.strobes.count < target, \
            f"symbol {self.strobes.count} has passed before the APPLY aimed at symbol {symbol}"
        await env.bench.wait_for(lambda: self.strobes.count == target, 2_000_000, f"the strobe of symbol {symbol - 1}")
        await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
        return await env.wait_epoch_done(polls=2000, spacing=20)

    def depth_writes(self, depth):
        return [("TRACEBACK_DEPTH", self.env.regs.field("TRACEBACK_DEPTH", "VALUE", depth))]

    async def finish(self, dut, model):
        """Every bit against the model run on the samples taken, none discarded. Returns the model result."""
        env = self.env
        outcome, result = await env.drain_and_compare(model)
        drops = await env.read("DROP_COUNT")
        taken = [edge for edge, _, _ in self.source.accepted]
        gaps = [b - a for a, b in zip(taken, taken[1:])]
        log(dut, f"{outcome.matched} bits identical of {len(result.bits)} in the model, new trellises at symbols "
                 f"{flush_symbols(result)}, {len(self.source.discarded)} samples discarded, longest wait "
                 f"{max(gaps) - REAL_TIME_PERIOD} cycles, DROP_COUNT {drops}")
        log(dut, self.holds.summary())
        log(dut, f"meter margin: {self.margin.summary()}")
        assert drops == 0, f"{drops} bits dropped at the output"
        assert not self.source.discarded, f"{len(self.source.discarded)} samples discarded, bursts (first edge, " \
                                          f"symbol, samples, last symbol) {discard_bursts(self.source, result)}"
        return result


def first_flush_after(result, symbol):
    later = [flush for flush in flush_symbols(result) if flush > symbol]
    assert later, f"the model has no new trellis after symbol {symbol}"
    return later[0]


# A flushing depth change, then a change of mode as soon as APPLY takes one


@cocotb.test()
@recorded
async def depth_then_mode_change(dut):
    flush = FlushBench(dut)
    env = flush.env
    image = every_mode_image()
    impairments = dict(ebn0_db=20, frequency_offset=0.0005, timing_offset=0.05)
    mil = stimulus.quick_lock_config(traceback_depth=48)
    shallow = mil.copy(traceback_depth=16)
    pcmfm = stimulus.pcmfm_config(traceback_depth=16)
    # The mode change comes 60 symbols after the depth change, because its shadow writes follow BUSY
    depth_at = 360
    switch = 420
    words = (stimulus.soqpsk_signal(switch, SEED, **impairments).words
             + stimulus.pcmfm_signal(500, SEED + 1, **impairments).words)
    await env.start(mil, image)
    flush.source.send(words)

    # The mode change waits for BUSY of the depth change, which falls when the epoch's first symbol leaves the
    # trellis at D + 8 symbols
    depth_symbol = await flush.apply_at(depth_at, flush.depth_writes(16))
    mode_symbol = await flush.apply_at(switch, env.regs.configuration_writes(pcmfm))
    epochs = [fixed_channel.Epoch(depth_symbol, shallow), fixed_channel.Epoch(mode_symbol, pcmfm)]
    log(dut, f"depth 48 to 16 at symbol {depth_symbol}, SOQPSK-MIL to PCM/FM at symbol {mode_symbol}")
    result = await flush.finish(dut, lambda accepted: fixed_channel.run_channel(accepted, mil, image, epochs=epochs))

    assert (depth_symbol, mode_symbol) == (depth_at, switch), "an epoch did not start at the aimed symbol"
    assert {depth_symbol, mode_symbol} <= set(flush_symbols(result)), "an epoch did not flush in the model"


# A flushing depth change one symbol before a reacquisition flushes again


@cocotb.test()
@recorded
async def depth_then_reacquisition(dut):
    flush = FlushBench(dut)
    env = flush.env
    # Short dwells and a lock threshold never reached, so the channel reacquires every 128 symbols
    config = stimulus.quick_lock_config(freq_dwell=64, phase_dwell=64, lock_on_threshold=(1 << 20) - 1,
                                        traceback_depth=48)
    shallow = config.copy(traceback_depth=16)
    signal = stimulus.soqpsk_signal(900, SEED, ebn0_db=20, frequency_offset=0.001)

    # The reacquisition does not move with a depth change, so the model without the epoch places it
    planned = stimulus.model(signal.words, config)
    first = first_flush_after(planned, 200)
    second = first_flush_after(planned, first + 64)
    await env.start(config, stimulus.coefficient_image())
    flush.source.send(signal.words)

    epochs = [fixed_channel.Epoch(await flush.apply_at(first - 1, flush.depth_writes(16)), shallow)]
    epochs.append(fixed_channel.Epoch(await flush.apply_at(second - 2, flush.depth_writes(48)), config))
    log(dut, f"reacquisition flushes at symbols {first} and {second}, depth epochs at "
             f"{[epoch.symbol for epoch in epochs]}")
    result = await flush.finish(dut, lambda accepted: stimulus.model(accepted, config, epochs))

    assert [epoch.symbol for epoch in epochs] == [first - 1, second - 2], "an epoch did not start at the aimed symbol"
    assert {first - 1, first, second - 2, second} <= set(flush_symbols(result)), \
        "the model does not flush at both epochs and both reacquisitions"
    assert flush.holds.longest_flush_wait() > 1, \
        "no flush waited for the trellis closed before it, so the case was not reached"


# A flushing depth change two symbols before the ARTM parity retry flushes again


@cocotb.test()
@recorded
async def depth_then_parity_retry(dut):
    flush = FlushBench(dut)
    env = flush.env
    # The wrong parity and noise alone over the first PHASE_ACQ force the parity retry
    config = stimulus.artm_config(artm_acq_enable=0, parity_offset=1, fll_shift=31, freq_dwell=100,
                                  phase_dwell=300)
    shallow = config.copy(traceback_depth=40)
    image = stimulus.artm_coefficient_image()
    signal = stimulus.artm_signal(900, SEED, ebn0_db=12, carrier_phase=0.5, timing_offset=0.05,
                                  frequency_offset=0.001, fade=(0, 420))

    planned = stimulus.artm_model(signal.words, config)
    flips = [event.symbol for event in planned.trace.events if event.parity_flip]
    assert len(flips) == 1, f"parity flips at symbols {flips} in the model"
    retry = first_flush_after(planned, flips[0] - 1)
    await env.start(config, image)
    flush.source.send(signal.words)

    epoch = fixed_channel.Epoch(await flush.apply_at(retry - 2, flush.depth_writes(40)), shallow)
    log(dut, f"parity flip in the event of symbol {flips[0]}, retry trellis from symbol {retry}, depth epoch at "
             f"{epoch.symbol}")
    result = await flush.finish(dut, lambda accepted: stimulus.artm_model(accepted, config, [epoch]))

    assert epoch.symbol == retry - 2, "the epoch did not start at the aimed symbol"
    assert result.parity_flips == 1 and {retry - 2, retry} <= set(flush_symbols(result)), \
        "the model does not flush at the epoch and at the retry"
    assert flush.holds.longest_flush_wait() > 1, \
        "no flush waited for the trellis closed before it, so the case was not reached"


# An ARTM trellis at depth 48 closed right after a block end by a change to SOQPSK-MIL


@cocotb.test()
@recorded
async def artm_block_end_then_mil(dut):
    flush = FlushBench(dut)
    env = flush.env
    lead = env.bench.add(SurvivorLead(dut, env.channel))
    image = every_mode_image()
    artm = stimulus.artm_quick_config()
    mil = stimulus.quick_lock_config(traceback_depth=48)
    depth = artm.traceback_depth
    assert depth == 48, f"the ARTM settings have depth {depth}"
    impairments = dict(ebn0_db=20, frequency_offset=0.0005, timing_offset=0.05)
    artm_signal = stimulus.artm_signal(200, SEED, **impairments)

    # The epoch follows a block end, so the closed trellis has D + 8 symbols left to hand out, and the ninth
    # SOQPSK pass must wait while the oldest of them is still out. Near symbol 100 the ARTM passes still run
    # back to back (39 cycles apart against 48 cycles of input), so SOQPSK symbols are waiting at the epoch
    # and come in a burst.
    planned = fixed_channel.run_channel(artm_signal.words, artm, image)
    first = [symbol for symbol in flush_symbols(planned) if symbol < 100][-1]
    switch = next(symbol for symbol in range(max(100, first + depth + BLOCK_SYMBOLS), 190)
                  if (symbol - first) % BLOCK_SYMBOLS == 0)
    cut = int(planned.trace.basepoints[switch])
    words = artm_signal.words[:cut] + stimulus.soqpsk_signal(150, SEED + 1, **impairments).words
    await env.start(artm, image)
    flush.source.send(words)

    epoch = fixed_channel.Epoch(await flush.apply_at(switch, env.regs.configuration_writes(mil)), mil)
    log(dut, f"ARTM trellis from symbol {first}, SOQPSK-MIL from symbol {epoch.symbol}, input switched at "
             f"sample {cut}")
    result = await flush.finish(dut, lambda accepted: fixed_channel.run_channel(accepted, artm, image,
                                                                                epochs=[epoch]))
    log(dut, f"survivor lead: {lead.summary()}")

    assert epoch.symbol == switch, "the epoch did not start at the aimed symbol"
    assert switch in flush_symbols(result), "the model does not flush at the epoch"
    closest = lead.closest()
    assert closest is not None, "no pass of the new trellis started while the ARTM trellis was traced out"
    edge, symbol, oldest = closest
    assert symbol - oldest < SURVIVOR_LEAD_LIMIT, \
        f"the pass of symbol {symbol} started at edge {edge} with symbol {oldest} still to be handed out"
    assert flush.holds.room_cycles or symbol - oldest >= SURVIVOR_LEAD_LIMIT - 1, \
        f"the new trellis came only {symbol - oldest} symbols past the oldest one still to be handed out, so " \
        f"the test no longer probes the survivor limit of {SURVIVOR_LEAD_LIMIT}"
