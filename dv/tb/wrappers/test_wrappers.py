# Smoke tests of the RAM and reset synchronizer wrappers

import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import cw_runner
from cw_runner import BUILD_ROOT

CLOCK_PERIOD_NS = 10


def run_simulation(test_name, file_list, top, testcase, seed, parameters, settings):
    cw_runner.build_and_run(top, BUILD_ROOT / test_name, Path(__file__).stem, testcase, seed,
                            file_lists=[file_list], parameters=parameters, settings=settings)


# Pytest entry points

@pytest.mark.parametrize(
    ("depth", "width", "seed"), [(256, 32, 11), (64, 256, 12)], ids=["256x32", "64x256"]
)
def test_sram_1p(depth, width, seed):
    run_simulation(
        test_name=f"test_sram_1p_{depth}x{width}",
        file_list="rtl/cw_sram_1p.f",
        top="cw_sram_1p",
        testcase="sram_random_access",
        seed=seed,
        parameters={"DEPTH": depth, "WIDTH": width},
        settings={"CW_SRAM_DEPTH": depth, "CW_SRAM_WIDTH": width},
    )


@pytest.mark.parametrize(("stages", "seed"), [(2, 21), (3, 22)], ids=["2stage", "3stage"])
def test_reset_sync(stages, seed):
    run_simulation(
        test_name=f"test_reset_sync_{stages}",
        file_list="rtl/cw_reset_sync.f",
        top="cw_reset_sync",
        testcase="reset_release_timing",
        seed=seed,
        parameters={"STAGES": stages},
        settings={"CW_RESET_STAGES": stages},
    )


# RAM wrapper

class GatedClockCounter:
    """Counts rising edges of the RAM's gated clock."""

    def __init__(self, signal):
        self.count = 0
        cocotb.start_soon(self._run(signal))

    async def _run(self, signal):
        while True:
            await RisingEdge(signal)
            self.count += 1


@cocotb.test()
async def sram_random_access(dut):
    depth = int(os.environ["CW_SRAM_DEPTH"])
    width = int(os.environ["CW_SRAM_WIDTH"])
    cycles = 4000 if depth * width <= 8192 else 2500

    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    dut.rst_n.value = 0
    dut.chip_select.value = 0
    dut.write_enable.value = 0
    dut.address.value = 0
    dut.write_data.value = 0

    # The gate latch starts random, so edges are counted from the first low phase on
    await FallingEdge(dut.clk)
    gated_edges = GatedClockCounter(dut.array_clk)
    for _ in range(2):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    contents = {}
    state = {"pending": None, "read_value": None, "accesses": 0}

    async def cycle(operation, address=0, data=0):
        """Drive one cycle at the falling edge and check the previous one."""
        pending = state["pending"]
        if pending is not None:
            kind, last_address, last_data = pending
            if kind == "write":
                contents[last_address] = last_data
                state["read_value"] = None
            elif kind == "read":
                state["read_value"] = contents.get(last_address)

        if state["read_value"] is not None:
            observed = int(dut.read_data.value)
            assert observed == state["read_value"], (
                f"read data {observed:#x}, expected {state['read_value']:#x}"
            )

        dut.chip_select.value = int(operation != "idle")
        dut.write_enable.value = int(operation == "write")
        dut.address.value = address
        dut.write_data.value = data
        accessed = operation != "idle"
        state["pending"] = (operation, address, data) if accessed else None
        state["accesses"] += int(accessed)
        await FallingEdge(dut.clk)

    def pick_address():
        if contents and random.random() < 0.7:
            return random.choice(sorted(contents))
        return random.randrange(depth)

    # Random traffic
    for _ in range(cycles):
        choice = random.random()
        if choice < 0.4:
            await cycle("write", pick_address(), random.getrandbits(width))
        elif choice < 0.8:
            await cycle("read", pick_address())
        else:
            await cycle("idle")
    await cycle("idle")
    assert len(contents) > depth // 2

    # Read data holds while idle
    await cycle("read", pick_address())
    for _ in range(5):
        await cycle("idle")

    # Reset in mid-traffic. The callers keep the RAM idle in reset, and an access issued there still
    # completes, so a write in flight when the reset falls is never cut short.
    known = random.sample(sorted(contents), 4)
    dut.rst_n.value = 0
    for address in known:
        await cycle("write", address, ~contents[address] & ((1 << width) - 1))
        await cycle("read", address)
    for _ in range(3):
        await cycle("idle")
    dut.rst_n.value = 1

    # First cycle after reset reads back what was written in it
    for address in known:
        await cycle("read", address)
    await cycle("idle")
    await cycle("idle")

    assert gated_edges.count == state["accesses"], (
        f"{gated_edges.count} gated clock edges for {state['accesses']} accesses"
    )


# Reset synchronizer

@cocotb.test()
async def reset_release_timing(dut):
    stages = int(os.environ["CW_RESET_STAGES"])

    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    for _ in range(2):
        await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    assert int(dut.rst_sync_n.value) == 0

    for _ in range(40):
        # Release anywhere between two rising edges, away from both
        await Timer(random.randint(1, CLOCK_PERIOD_NS - 2), unit="ns")
        dut.rst_n.value = 1
        for edge in range(1, stages + 1):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            expected = int(edge == stages)
            assert int(dut.rst_sync_n.value) == expected, (
                f"rst_sync_n is {int(dut.rst_sync_n.value)} after edge {edge} of {stages}"
            )

        for _ in range(random.randint(1, 4)):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            assert int(dut.rst_sync_n.value) == 1

        # Assertion takes effect before the next clock edge
        await Timer(random.randint(1, CLOCK_PERIOD_NS - 2), unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        assert int(dut.rst_sync_n.value) == 0

        for _ in range(random.randint(0, 3)):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            assert int(dut.rst_sync_n.value) == 0
