"""Testbench of the active channels, with the other channels held OFF and checked idle."""

import functools
import os
import traceback

import numpy as np

import scoreboard
from bench import ApbRequester, AxisSink, AxisSource, Bench, IdleChannels, ResetWatcher
from regs import RegisterMap

ACTIVE_CHANNEL = 1
RESET_CYCLES = 6
REGISTER_ACCESS_CYCLES = 2


class TopEnv:
    """One active channel by default, channel 1 or the only channel of a one-channel build. With channels, each
    listed channel gets its own source and sink, and the channel given as channel is the default target of the
    register helpers."""

    def __init__(self, dut, seed, channel=None, gap_max=10, stall_probability=0.3, channels=None):
        self.dut = dut
        self.seed = seed
        self.regs = RegisterMap()
        self.num_channels = len(dut.s_axis_tvalid)
        if channel is None:
            channel = min(ACTIVE_CHANNEL, self.num_channels - 1)
        self.channel = channel
        self.channels = [channel] if channels is None else list(channels)
        self.rng = np.random.default_rng(seed)
        self.bench = Bench(dut, self.num_channels)
        self.apb = self.bench.add(ApbRequester(dut))
        self.sources = {}
        self.sinks = {}
        for active in self.channels:
            # The first channel keeps the generators of the single-channel tests
            offset = 0 if active == self.channels[0] else 100 * (active + 1)
            self.sources[active] = self.bench.add(
                AxisSource(active, np.random.default_rng(seed + offset + 1), gap_max))
            self.sinks[active] = self.bench.add(
                AxisSink(active, np.random.default_rng(seed + offset + 2), stall_probability))
        self.source = self.sources.get(channel)
        self.sink = self.sinks.get(channel)
        others = [c for c in range(self.num_channels) if c not in self.channels]
        self.idle = self.bench.add(IdleChannels(others))
        self.reset_watch = self.bench.add(ResetWatcher())
        self.coefficient_cycles = []
        self.bench.idle_limit = 60_000
        self.bench.cycle_limit = 2_000_000

    # reset

    async def start(self, config=None, image=None):
        """Releases rst_n and, given a configuration, brings the channel up in RUN."""
        await self.bench.start()
        await self.bench.cycles(RESET_CYCLES)
        self.bench.reset_level = 1
        await self.bench.cycles(4)
        self.bench.activity()
        if config is not None:
            await self.bring_up(config, image)

    # registers

    def address(self, register, channel=None):
        if channel is None and register in ("ID", "VERSION", "CHAN_COUNT", "POWER", "SOFT_RESET", "IRQ_SUMMARY",
                                            "IRQ_SUMMARY_ENABLE"):
            return self.regs.names[f"CW_{register}_OFFSET"]
        return self.regs.channel_address(self.channel if channel is None else channel, register)

    async def write(self, register, value, channel=None, expect_error=0):
        transfer = await self.apb.write(self.address(register, channel), value)
        self._check_register_access(transfer, register, expect_error)
        return transfer

    async def read(self, register, channel=None):
        transfer = await self.apb.read(self.address(register, channel))
        self._check_register_access(transfer, register, 0)
        return transfer.rdata

    def _check_register_access(self, transfer, register, expect_error):
        kind = "write" if transfer.write else "read"
        if transfer.error != expect_error:
            raise AssertionError(f"{kind} of {register} at {transfer.address:#06x}: PSLVERR {transfer.error}")
        if transfer.access_cycles != REGISTER_ACCESS_CYCLES:
            raise AssertionError(f"{kind} of {register}: access phase of {transfer.access_cycles} cycles, "
                                 f"a register access has exactly {REGISTER_ACCESS_CYCLES}")

    async def coefficient(self, word, value=None, channel=None):
        channel = self.channel if channel is None else channel
        address = self.regs.CW_CHAN_BASE(channel) + self.regs.CW_COEF_WORD_OFFSET(word)
        if value is None:
            transfer = await self.apb.read(address)
        else:
            transfer = await self.apb.write(address, value)
        self._check_coefficient_access(transfer, word)
        return transfer.rdata

    def _check_coefficient_access(self, transfer, word):
        self.coefficient_cycles.append(transfer.access_cycles)
        if transfer.error:
            raise AssertionError(f"coefficient word {word}: PSLVERR")
        if transfer.access_cycles > self.regs.CW_COEF_ACCESS_CYCLES_MAX:
            raise AssertionError(f"coefficient word {word}: access phase of {transfer.access_cycles} cycles, "
                                 f"the bound is {self.regs.CW_COEF_ACCESS_CYCLES_MAX}")

    async def load_coefficients(self, image, channel=None, first_word=0):
        """Writes the words of image back to back from first_word on."""
        transfers = [self.apb.post(True, self._coefficient_address(word, channel), value)
                     for word, value in enumerate(image, first_word)]
        for word, transfer in enumerate(transfers, first_word):
            await transfer.done.wait()
            self._check_coefficient_access(transfer, word)

    async def read_coefficients(self, channel=None):
        transfers = [self.apb.post(False, self._coefficient_address(word, channel)) for word in range(256)]
        values = []
        for word, transfer in enumerate(transfers):
            await transfer.done.wait()
            self._check_coefficient_access(transfer, word)
            values.append(transfer.rdata)
        return values

    def _coefficient_address(self, word, channel):
        channel = self.channel if channel is None else channel
        return self.regs.CW_CHAN_BASE(channel) + self.regs.CW_COEF_WORD_OFFSET(word)

    async def program(self, config, channel=None):
        """Writes every shadow and applies them, which in OFF goes straight to the pending set."""
        for register, value in self.regs.configuration_writes(config):
            await self.write(register, value, channel)
        await self.write("APPLY", self.regs.CW_APPLY_BUSY_MASK, channel)

    async def set_power(self, state, channel=None):
        """Returns the completion edge E of the POWER write."""
        channel = self.channel if channel is None else channel
        word = await self.read("POWER")
        word &= ~self.regs.CW_POWER_CHAN_MASK(channel)
        word |= state << self.regs.CW_POWER_CHAN_SHIFT(channel)
        transfer = await self.write("POWER", word)
        return transfer.completion_edge

    async def soft_reset(self, channel=None):
        channel = self.channel if channel is None else channel
        transfer = await self.write("SOFT_RESET", self.regs.CW_SOFT_RESET_CHAN_MASK(channel))
        return transfer.completion_edge

    async def bring_up(self, config, image, channel=None):
        await self.load_coefficients(image, channel)
        await self.program(config, channel)
        return await self.set_power(self.regs.CW_POWER_RUN, channel)

    async def wait_epoch_done(self, channel=None, polls=200, spacing=200):
        """Polls APPLY until BUSY falls and returns EPOCH_SYMBOL."""
        for _ in range(polls):
            if not (await self.read("APPLY", channel)) & self.regs.CW_APPLY_BUSY_MASK:
                return await self.read("EPOCH_SYMBOL", channel)
            await self.bench.cycles(spacing)
        raise AssertionError(f"APPLY.BUSY of channel {self.channel if channel is None else channel} did not fall")

    # traffic

    async def lock_trial(self, words, trial, limit):
        """Sends the frame of one lock trial and returns at its first locked bit or at its end. Every trial after
        the first starts from a soft reset. Returns the reset edge (0 for the first trial) and the index of the
        trial's first beat."""
        reset_edge = 0
        if trial:
            await self.bench.wait_for(lambda: self.source.current is None, 100, "the source going idle")
            reset_edge = await self.soft_reset()
        first_beat = len(self.sink.beats)
        self.source.send(words)

        def locked_or_done():
            return self.source.done or any(b.locked for b in self.sink.beats[first_beat:])

        await self.bench.wait_for(locked_or_done, limit, "lock or the end of the frame")
        return reset_edge, first_beat

    async def drain_and_compare(self, model, words=None, after_edge=0, channel=None, poll=1, label=""):
        """Sends words when given, waits until the output is quiet and compares every beat of the channel after
        after_edge with the model, none missing. model is a model result, or a function that takes the words
        accepted after after_edge and returns one. Returns the comparison and the model result."""
        channel = self.channel if channel is None else channel
        if words is not None:
            self.sources[channel].send(words)
        await self.run_until_quiet(poll=poll)

        accepted = self.sources[channel].accepted_words(after_edge=after_edge)
        result = model(accepted) if callable(model) else model
        beats = [beat for beat in self.sinks[channel].beats if beat.edge > after_edge]
        outcome = scoreboard.compare(beats, result, label=label)
        scoreboard.check_count(outcome.matched, 0, result, label=label)
        return outcome, result

    async def run_until_quiet(self, quiet_cycles=3000, limit=2_000_000, poll=1):
        """Waits until every source is done and no beat has come out for quiet_cycles."""
        start = self.bench.edge
        while not all(source.done for source in self.sources.values()):
            if self.bench.edge - start > limit:
                raise AssertionError(f"sending every input beat did not happen within {limit} cycles")
            await self.bench.cycles(poll)
        while True:
            last = max([start] + [sink.beats[-1].edge for sink in self.sinks.values() if sink.beats])
            if self.bench.edge - last >= quiet_cycles:
                return
            if self.bench.edge - start > limit:
                raise AssertionError("output did not go quiet")
            await self.bench.cycles(quiet_cycles // 4)


def recorded(test):
    """Adds a short case to the cases file when a test fails."""

    @functools.wraps(test)
    async def wrapper(dut):
        try:
            await test(dut)
        except Exception as error:
            path = os.environ.get("CW_CASES_FILE")
            if path:
                with open(path, "a") as cases:
                    cases.write(f"\n## {test.__name__} (seed {os.environ.get('CW_TEST_SEED')})\n\n")
                    cases.write(f"{error}\n\n")
                    frames = traceback.extract_tb(error.__traceback__)
                    where = [f for f in frames if f.filename.endswith("_tests.py")]
                    if where:
                        name = os.path.basename(where[-1].filename)
                        cases.write(f"Check at {name} line {where[-1].lineno}: `{where[-1].line}`\n")
            raise

    return wrapper
