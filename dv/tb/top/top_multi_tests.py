import os
from dataclasses import dataclass

import cocotb
import numpy as np

import scoreboard
import stimulus
from cwmodel import fixed_channel, fixed_settings, waveforms
from cwmodel.fixed_common import ARTM_SLOTS, MODE_ARTM, MODE_PCMFM, MODE_SLOTS, MODE_SOQPSK_MIL, MODE_SOQPSK_TG
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
CLOCK_MHZ = 480
TRAFFIC_CYCLES = 80_000
SLOT_WORDS = 16
STATUS_REGISTERS = ("STATUS", "STATE", "AGC_GAIN", "FLL_FREQUENCY", "EBN0", "EPOCH_SYMBOL")
COUNTERS = ("INPUT_SAT_COUNT", "AGC_SAT_COUNT", "DROP_COUNT", "LOCK_LOSS_COUNT", "REACQ_COUNT")


def log(dut, message):
    dut._log.info(message)


@dataclass
class Lane:
    """One channel's traffic: mode, symbol rate in Msym/s and samples per symbol."""

    mode: int
    symbol_rate: float
    samples_per_symbol: float

    @property
    def cycles_per_sample(self):
        return CLOCK_MHZ / (self.symbol_rate * self.samples_per_symbol)

    def config(self):
        if self.mode == MODE_ARTM:
            return stimulus.artm_quick_config(self.samples_per_symbol)
        if self.mode == MODE_PCMFM:
            return stimulus.pcmfm_config(samples_per_symbol=self.samples_per_symbol)
        return stimulus.quick_lock_config(self.mode, self.samples_per_symbol)

    def signal(self, symbols, seed, **impairments):
        if self.mode == MODE_ARTM:
            return stimulus.artm_signal(symbols, seed, samples_per_symbol=self.samples_per_symbol, **impairments)
        if self.mode == MODE_PCMFM:
            return stimulus.pcmfm_signal(symbols, seed, samples_per_symbol=self.samples_per_symbol, **impairments)
        waveform = waveforms.SOQPSK_TG if self.mode == MODE_SOQPSK_TG else waveforms.SOQPSK_MIL
        return stimulus.soqpsk_signal(symbols, seed, mode=waveform, samples_per_symbol=self.samples_per_symbol,
                                      **impairments)


# Every mode at once, ARTM at its highest rate and SOQPSK-TG at 20 Msym/s
LANES = {
    0: Lane(MODE_SOQPSK_MIL, 2.0, 4),
    1: Lane(MODE_SOQPSK_TG, 20.0, 4),
    2: Lane(MODE_ARTM, 10.0, 8),
    3: Lane(MODE_PCMFM, 5.0, 4),
}
REAPPLY_CHANNEL = 0


def slots_in_use(mode):
    if mode == MODE_ARTM:
        return {slot for parity_set in ARTM_SLOTS for slot in parity_set}
    return {slot for slot in MODE_SLOTS[mode] if slot is not None}


def coefficient_image():
    """One RAM image with the slots of every mode and the short PCM/FM windows of 4 samples per symbol."""
    slots = fixed_settings.coefficient_slots()
    slots.update(fixed_settings.artm_coefficient_slots())
    slots.update(fixed_settings.pcmfm_coefficient_slots(short=True))
    return fixed_settings.build_image(slots)


async def coefficient_traffic(env, channel, lane, image, rng):
    """Random words into the slots the mode does not use, read back with the slots it uses."""
    used = slots_in_use(lane.mode)
    free_words = [w for w in range(256) if w // SLOT_WORDS not in used]
    written = {w: int(v) for w, v in zip(free_words, rng.integers(0, 1 << 32, len(free_words), dtype=np.uint64))}
    transfers = [env.apb.post(True, env._coefficient_address(w, channel), v) for w, v in written.items()]
    for word, transfer in zip(written, transfers):
        await transfer.done.wait()
        env._check_coefficient_access(transfer, word)
    expected = [written.get(w, image[w]) for w in range(256)]
    seen = await env.read_coefficients(channel)
    wrong = [w for w in range(256) if seen[w] != expected[w]]
    assert not wrong, f"channel {channel}: coefficient words {wrong[:8]} read back wrong"


async def apb_traffic(env, configs, image, rng, record):
    """Status reads, counter and status clears, and coefficient traffic on every channel in turn."""
    for channel in env.channels:
        for register in STATUS_REGISTERS:
            await env.read(register, channel)
        await env.bench.cycles(2000)

    for channel in env.channels:
        for counter in COUNTERS:
            await env.write(counter, 0, channel)
        await env.write("STATUS", 0xFF, channel)
        await coefficient_traffic(env, channel, LANES[channel], image, rng)
        summary = await env.read("IRQ_SUMMARY")
        assert summary == 0, f"IRQ_SUMMARY {summary:#x} with every IRQ_ENABLE clear"

    # The slots in use rewritten with their own words, then an APPLY of the same settings
    used = sorted(slots_in_use(LANES[REAPPLY_CHANNEL].mode))
    for slot in used:
        for word in range(slot * SLOT_WORDS, (slot + 1) * SLOT_WORDS):
            await env.coefficient(word, image[word], REAPPLY_CHANNEL)

    # Reads queued behind the APPLY meet the cache load of the new epoch
    apply = env.apb.post(True, env.address("APPLY", REAPPLY_CHANNEL), env.regs.CW_APPLY_BUSY_MASK)
    words = [w for slot in used for w in range(slot * SLOT_WORDS, (slot + 1) * SLOT_WORDS)]
    reads = [env.apb.post(False, env._coefficient_address(w, REAPPLY_CHANNEL)) for w in words * 4]
    await apply.done.wait()
    assert not apply.error, "APPLY refused"
    for word, transfer in zip(words * 4, reads):
        await transfer.done.wait()
        env._check_coefficient_access(transfer, word)
        assert transfer.rdata == image[word], f"channel {REAPPLY_CHANNEL}: word {word} read back wrong"
    record["epoch_symbol"] = await env.wait_epoch_done(REAPPLY_CHANNEL)
    record["longest_read"] = max(transfer.access_cycles for transfer in reads)

    for channel in env.channels:
        for register in STATUS_REGISTERS:
            await env.read(register, channel)


@cocotb.test()
@recorded
async def four_channels_with_apb_traffic(dut):
    env = TopEnv(dut, SEED, channel=0, channels=sorted(LANES))
    assert sorted(env.sources) == list(range(env.num_channels)) == sorted(env.sinks), \
        f"the env drives channels {sorted(env.sources)} of {env.num_channels}"
    assert not env.idle.channels
    rng = np.random.default_rng(SEED)
    image = coefficient_image()

    configs = {}
    signals = {}
    for channel, lane in LANES.items():
        # Random gaps with the mean of a real-time source at this rate
        mean_gap = lane.cycles_per_sample - 1
        env.sources[channel].gap_max = int(round(2 * mean_gap))
        configs[channel] = lane.config()
        symbols = int(TRAFFIC_CYCLES / (lane.cycles_per_sample * lane.samples_per_symbol))
        signals[channel] = lane.signal(symbols, SEED + channel, ebn0_db=20,
                                       frequency_offset=0.001 * (1 - 2 * (channel % 2)),
                                       rate_error_ppm=100 * (1 - 2 * (channel // 2)))

    await env.start()
    for channel in LANES:
        await env.load_coefficients(image, channel)
        await env.program(configs[channel], channel)
    for channel in LANES:
        await env.set_power(env.regs.CW_POWER_RUN, channel)
    for channel in LANES:
        env.sources[channel].send(signals[channel].words)

    record = {}
    traffic = cocotb.start_soon(apb_traffic(env, configs, image, rng, record))
    await env.run_until_quiet(poll=100)
    await traffic
    counters = {channel: {name: await env.read(name, channel) for name in COUNTERS} for channel in LANES}

    for channel, lane in LANES.items():
        epochs = []
        if channel == REAPPLY_CHANNEL:
            epochs = [fixed_channel.Epoch(record["epoch_symbol"], configs[channel])]
        words = env.sources[channel].accepted_words()
        result = fixed_channel.run_channel(words, configs[channel], image, epochs=epochs)
        beats = env.sinks[channel].beats
        outcome = scoreboard.compare(beats, result, label=f"channel {channel}: ")
        scoreboard.check_count(outcome.matched, 0, result, label=f"channel {channel}: ")
        taken = [edge for edge, _, _ in env.sources[channel].accepted]
        period = (taken[-1] - taken[0]) / (len(taken) - 1)
        log(dut, f"channel {channel}: {lane.symbol_rate} Msym/s at {lane.samples_per_symbol} samples per symbol, "
                 f"one beat per {period:.1f} cycles, {outcome.matched} bits identical, "
                 f"{sum(b.locked for b in beats)} locked, epochs {result.epoch_starts}, counters {counters[channel]}")
        assert len(words) == len(signals[channel].words), f"channel {channel}: not every beat was taken"
        assert outcome.matched > 100, f"channel {channel}: only {outcome.matched} bits"
        assert counters[channel]["DROP_COUNT"] == 0
        assert counters[channel]["LOCK_LOSS_COUNT"] <= result.lock_losses
        assert counters[channel]["REACQ_COUNT"] <= result.reacquisitions
    log(dut, f"re-APPLY of channel {REAPPLY_CHANNEL} at symbol {record['epoch_symbol']}, longest read after it "
             f"{record['longest_read']} cycles, longest coefficient access phase {max(env.coefficient_cycles)} "
             f"cycles over {len(env.coefficient_cycles)} accesses, {env.bench.edge} cycles")
