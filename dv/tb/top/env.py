"""Testbench of one active channel, with the other channels held OFF and checked idle."""

import functools
import os
import traceback

import numpy as np

from bench import ApbRequester, AxisSink, AxisSource, Bench, IdleChannels, ResetWatcher
from regs import RegisterMap

ACTIVE_CHANNEL = 1
RESET_CYCLES = 6
REGISTER_ACCESS_CYCLES = 2


class TopEnv:
    def __init__(self, dut, seed, channel=ACTIVE_CHANNEL, gap_max=10, stall_probability=0.3):
        self.dut = dut
        self.seed = seed
        self.regs = RegisterMap()
        self.num_channels = len(dut.s_axis_tvalid)
        self.channel = channel
        self.rng = np.random.default_rng(seed)
        self.bench = Bench(dut, self.num_channels)
        self.apb = self.bench.add(ApbRequester(dut))
        self.source = self.bench.add(AxisSource(channel, np.random.default_rng(seed + 1), gap_max))
        self.sink = self.bench.add(AxisSink(channel, np.random.default_rng(seed + 2), stall_probability))
        others = [c for c in range(self.num_channels) if c != channel]
        self.idle = self.bench.add(IdleChannels(others))
        self.reset_watch = self.bench.add(ResetWatcher())
        self.coefficient_cycles = []
        self.bench.idle_limit = 60_000
        self.bench.cycle_limit = 2_000_000

    # reset

    async def start(self):
        await self.bench.start()
        await self.bench.cycles(RESET_CYCLES)
        self.bench.reset_level = 1
        await self.bench.cycles(4)
        self.bench.activity()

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

    async def load_coefficients(self, image, channel=None):
        transfers = [self.apb.post(True, self._coefficient_address(word, channel), value)
                     for word, value in enumerate(image)]
        for word, transfer in enumerate(transfers):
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

    async def program(self, config):
        """Writes every shadow and applies them, which in OFF goes straight to the pending set."""
        for register, value in self.regs.configuration_writes(config):
            await self.write(register, value)
        await self.write("APPLY", self.regs.CW_APPLY_BUSY_MASK)

    async def set_power(self, state):
        """Returns the completion edge E of the POWER write."""
        word = await self.read("POWER")
        word &= ~self.regs.CW_POWER_CHAN_MASK(self.channel)
        word |= state << self.regs.CW_POWER_CHAN_SHIFT(self.channel)
        transfer = await self.write("POWER", word)
        return transfer.completion_edge

    async def soft_reset(self):
        transfer = await self.write("SOFT_RESET", self.regs.CW_SOFT_RESET_CHAN_MASK(self.channel))
        return transfer.completion_edge

    async def bring_up(self, config, image):
        await self.load_coefficients(image)
        await self.program(config)
        return await self.set_power(self.regs.CW_POWER_RUN)

    # traffic

    async def run_until_quiet(self, quiet_cycles=3000, limit=2_000_000):
        """Waits until the source is done and no beat has come out for quiet_cycles."""
        start = self.bench.edge
        await self.bench.wait_for(lambda: self.source.done, limit, "sending every input beat")
        while True:
            last = self.sink.beats[-1].edge if self.sink.beats else start
            if self.bench.edge - last >= quiet_cycles:
                return
            if self.bench.edge - start > limit:
                raise AssertionError("output did not go quiet")
            await self.bench.cycles(quiet_cycles // 4)


def recorded(test):
    """Adds a short case for the designer to the cases file when a test fails."""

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
