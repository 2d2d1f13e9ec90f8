# Coefficient RAM behind the control unit: a block reset that falls while an APB write is at the RAM

import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import cw_runner
from cw_runner import BUILD_ROOT

HARNESS = Path(__file__).resolve().parent / "cw_coef_ram_tb.sv"
CLOCK_PERIOD_PS = 10_000
WORDS = 256
# Channel 0 window, coefficient words from 0x800
COEF_BASE = 0x1000 + 0x800
APB_WAIT_MAX = 20


class Apb:
    """APB4 requester. Signals change at the falling edge, PREADY is sampled at the rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.idle()

    def idle(self):
        self.dut.apb_psel.value = 0
        self.dut.apb_penable.value = 0
        self.dut.apb_pwrite.value = 0
        self.dut.apb_paddr.value = 0
        self.dut.apb_pwdata.value = 0

    async def setup(self, write, word, data=0):
        """Drives the setup phase and then the access phase, and returns at the falling edge that starts
        the access phase."""
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = COEF_BASE + 4 * word
        dut.apb_pwdata.value = data
        await FallingEdge(dut.clk)
        dut.apb_penable.value = 1

    async def finish(self):
        """Waits for the rising edge with PREADY high and returns at the falling edge after it."""
        for _ in range(APB_WAIT_MAX):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.apb_pready.value):
                assert not int(self.dut.apb_pslverr.value), "PSLVERR on a coefficient access"
                data = int(self.dut.apb_prdata.value)
                await FallingEdge(self.dut.clk)
                self.idle()
                return data
        raise AssertionError(f"no PREADY within {APB_WAIT_MAX} cycles")

    async def write(self, word, data):
        await self.setup(True, word, data)
        await self.finish()

    async def read(self, word):
        await self.setup(False, word)
        return await self.finish()


def macro_pins(dut):
    ram = dut.u_coef_ram.u_sram
    return {
        "chip enable": int(ram.array_access.value),
        "write enable": int(ram.write_enable.value),
        "address": int(ram.address.value),
        "write data": int(ram.write_data.value),
    }


async def reset_block(dut, cycles):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(2):
        await FallingEdge(dut.clk)


async def check_contents(apb, contents, what):
    for word in range(WORDS):
        value = await apb.read(word)
        assert value == contents[word], (
            f"{what}: word {word} reads {value:#010x}, expected {contents[word]:#010x}"
        )


@cocotb.test()
async def reset_during_write(dut):
    """rst_n falls at several points of the cycle in which an APB write is at the RAM. The macro pins hold
    until the next rising edge, the write completes, and no other word changes. A reset one cycle earlier,
    while the request is still in arbitration, issues no access at all."""
    rng = random.Random(31)
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
    dut.rst_n.value = 1
    apb = Apb(dut)
    await Timer(1, unit="ns")
    await reset_block(dut, 3)

    contents = [rng.getrandbits(32) for _ in range(WORDS)]
    for word, value in enumerate(contents):
        await apb.write(word, value)

    trials = [(offset, True) for offset in (200, 2_500, 5_000, 7_500, 9_800)] + [(5_000, False)]
    for offset, in_write_cycle in trials:
        word = rng.randrange(1, WORDS)
        value = rng.getrandbits(32) | 1
        value ^= contents[word] & (1 << 31)
        await apb.setup(True, word, value)

        # Edge at which the write reaches the RAM (access_apb_q set), or the one before it
        for _ in range(APB_WAIT_MAX):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.u_coef_ram.access_apb_q.value):
                break
            if not in_write_cycle and int(dut.u_ctrl.coef_request_q.value):
                break
        else:
            raise AssertionError("the write never reached the RAM")
        issued = macro_pins(dut)
        if in_write_cycle:
            assert issued == {"chip enable": 1, "write enable": 1, "address": word, "write data": value}, (
                f"write of word {word} not at the macro pins: {issued}"
            )

        # rst_n falls between two edges, and the pins are checked at once and just before the next edge
        await Timer(offset, unit="ps")
        dut.rst_n.value = 0
        for label, wait in (("after rst_n fell", 1), ("before the next edge", CLOCK_PERIOD_PS - offset - 2)):
            await Timer(wait, unit="ps")
            await ReadOnly()
            pins = macro_pins(dut)
            changed = {name: (issued[name], pins[name]) for name in pins if pins[name] != issued[name]}
            assert not changed, f"rst_n at {offset} ps: pins changed {label}: {changed}"

        await FallingEdge(dut.clk)
        apb.idle()
        await reset_block(dut, 3)

        if in_write_cycle:
            contents[word] = value
        await check_contents(apb, contents, f"rst_n at {offset} ps of the "
                             f"{'write' if in_write_cycle else 'arbitration'} cycle")
        dut._log.info("rst_n at %d ps of the %s cycle: word %d %s, no other word changed", offset,
                      "write" if in_write_cycle else "arbitration", word,
                      "written" if in_write_cycle else "kept")


# Pytest entry point

@pytest.fixture(scope="module")
def coef_ram_build():
    build_dir = BUILD_ROOT / "test_coef_ram"
    simulator = cw_runner.build(
        "cw_coef_ram_tb", build_dir, file_lists=["rtl/cw_ctrl.f"],
        sources=["rtl/cw_sram_1p.sv", "rtl/cw_coef_ram.sv", "rtl/sva/cw_sram_1p_checker.sv",
                 "rtl/sva/cw_coef_ram_checker.sv", HARNESS])
    return simulator, build_dir


@pytest.mark.parametrize("testcase", ["reset_during_write"])
def test_coef_ram(coef_ram_build, testcase):
    simulator, build_dir = coef_ram_build
    cw_runner.run(simulator, "cw_coef_ram_tb", Path(__file__).stem, testcase, 3100, build_dir,
                  results_xml=build_dir / f"results_{testcase}.xml")
