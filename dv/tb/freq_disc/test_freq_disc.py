# Unit tests of cw_freq_disc against the discriminator of the bit-exact model

import cmath
import math
import random
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import cw_runner
from cw_runner import BUILD_ROOT, REPO_ROOT

# The model package, also for the simulator process, which gets sys.path as PYTHONPATH
MODEL_DIR = REPO_ROOT / "dv" / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from cwmodel import freq_disc  # noqa: E402

HARNESS = Path(__file__).resolve().parent / "cw_freq_disc_tb.sv"
CLOCK_PERIOD_NS = 10
SAMPLE_SPACING = 5
DRAIN_CYCLES = 200
MODES = {"soqpsk_mil": 0, "soqpsk_tg": 1, "pcmfm": 2, "artm": 3}
SOQPSK_MODES = (0, 1)
AGC_LEVEL = 724


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Stimulus

def full_scale_samples(rng, symbols):
    """Random full-scale interpolants, with runs of zeros and of the corner values now and then."""
    samples = []
    while len(samples) < 4 * symbols:
        if rng.random() < 0.05:
            corner = rng.choice([(0, 0), (-2048, -2048), (-2048, 2047), (2047, -2048), (-2048, 0), (0, -2048)])
            samples += [corner] * rng.randint(1, 12)
        else:
            samples.append((rng.randint(-2048, 2047), rng.randint(-2048, 2047)))
    return samples[:4 * symbols]


def soqpsk_like_samples(rng, symbols, amplitude, offset, noise):
    """Quarter-turn symbol steps on a carrier offset (cycles per symbol), four interpolants a symbol."""
    samples = []
    phase = rng.random()
    for _ in range(symbols):
        step = rng.choice((-0.25, 0.0, 0.0, 0.25)) + offset
        for _ in range(4):
            phase += step / 4
            value = amplitude * cmath.exp(2j * math.pi * phase)
            value += complex(rng.gauss(0, noise), rng.gauss(0, noise))
            samples.append((max(-2048, min(2047, round(value.real))),
                            max(-2048, min(2047, round(value.imag)))))
    return samples


def random_epochs(rng, symbols, switch_chance, enable_chance=0.7):
    """Configuration of every symbol, new epochs at random symbols. Most epochs run the stage."""
    def draw():
        run = rng.random() < enable_chance
        mode = rng.choice(SOQPSK_MODES) if run or rng.random() < 0.3 else rng.choice((2, 3))
        enable = run or rng.random() < 0.5
        return {"mode": mode, "enable": int(enable), "mant": rng.randint(0, 255),
                "shift": rng.randint(0, 31)}

    configs = []
    current = draw()
    for symbol in range(symbols):
        if symbol > 0 and rng.random() < switch_chance:
            current = draw()
        configs.append(current)
    return configs


def interpolant_times(rng, count, hold_chance):
    """Cycle of every interpolant, grouped as the interpolator delivers them: a sample every five cycles or
    more gives none, one or two, the second two cycles after the first."""
    times = []
    cycle = 10
    while len(times) < count:
        burst = rng.choices((0, 1, 2), weights=(2, 5, 3))[0]
        for beat in range(burst):
            times.append(cycle + 2 * beat)
        cycle += SAMPLE_SPACING + rng.choice((0, 0, 0, 1, 2, 7))
        if rng.random() < hold_chance:
            cycle += rng.randint(20, 300)
    return times[:count]


# Model

def expected_steps(samples, configs):
    """Per-symbol steps of the model for the symbols whose epoch runs the stage, as (count, step)."""
    stage = freq_disc.FrequencyDiscriminator()
    steps = []
    for index, sample in enumerate(samples):
        symbol = index // 4
        config = SimpleNamespace(mode=configs[symbol]["mode"], freq_disc_enable=configs[symbol]["enable"],
                                 freq_disc_mant=configs[symbol]["mant"],
                                 freq_disc_shift=configs[symbol]["shift"])
        if not freq_disc.stage_runs(config):
            continue
        value = stage.interpolant(index, sample)
        if value is not None:
            steps.append((symbol & 0xFFFF, freq_disc.frequency_step(value.value, config)))
    return steps


# Driver and monitor

class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.steps = []
        self.reads = []
        self.cycle = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.read_request.value = 0
        dut.read_count.value = 0
        dut.cfg_filler.value = self.rng.getrandbits(32)
        dut.cfg_mode.value = 0
        dut.cfg_enable.value = 0
        dut.cfg_mant.value = 0
        dut.cfg_shift.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def set_config(self, config):
        self.dut.cfg_mode.value = config["mode"]
        self.dut.cfg_enable.value = config["enable"]
        self.dut.cfg_mant.value = config["mant"]
        self.dut.cfg_shift.value = config["shift"]

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.step_valid.value):
                self.steps.append((int(dut.step_count.value), signed(int(dut.step.value), 32)))
            if int(dut.read_valid.value):
                self.reads.append((int(dut.read_step_count.value), signed(int(dut.step.value), 32)))

    async def reader(self):
        """Reads back now and then a step of the last twelve symbols, as the loops do some symbols later.
        An older entry may already hold the step of a symbol sixteen later."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            recent = []
            if self.steps:
                latest = self.steps[-1][0]
                recent = [count for count, _ in self.steps[-12:] if (latest - count) & 0xFFFF < 12]
            request = bool(recent) and self.rng.random() < 0.05
            dut.read_request.value = int(request)
            if request:
                dut.read_count.value = self.rng.choice(recent)

    async def drive(self, samples, configs, times):
        """Drives the interpolants at their cycles. A new epoch's set is written up to twelve cycles ahead
        of its first interpolant, while interpolants of the old epoch may still pass, as in the channel."""
        dut = self.dut
        changes = {}
        for symbol in range(1, len(configs)):
            if configs[symbol] is not configs[symbol - 1] and 4 * symbol < len(times):
                earliest = times[4 * (symbol - 1)] + 1
                changes[max(earliest, times[4 * symbol] - self.rng.randint(0, 12))] = configs[symbol]
        self.set_config(configs[0])
        epoch = 0
        for index, (sample, time) in enumerate(zip(samples, times)):
            symbol, phase = divmod(index, 4)
            while True:
                if self.cycle in changes:
                    self.set_config(changes[self.cycle])
                if self.cycle >= time:
                    break
                dut.in_valid.value = 0
                dut.cfg_filler.value = self.rng.getrandbits(32)
                await FallingEdge(dut.clk)
                self.cycle += 1
            if phase == 0 and symbol > 0 and configs[symbol] is not configs[symbol - 1]:
                epoch ^= 1
            dut.in_valid.value = 1
            dut.in_i.value = sample[0]
            dut.in_q.value = sample[1]
            dut.in_phase.value = phase
            dut.in_count.value = symbol & 0xFFFF if phase == 0 else self.rng.getrandbits(16)
            dut.in_epoch.value = epoch if phase == 0 else self.rng.getrandbits(1)
            dut.in_sample_index.value = self.rng.getrandbits(16)
            dut.in_parity.value = self.rng.getrandbits(1)
            dut.in_flush.value = self.rng.getrandbits(1)
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.in_valid.value = 0
        for _ in range(DRAIN_CYCLES):
            await FallingEdge(dut.clk)


async def run_case(dut, seed, samples, configs, hold_chance=0.02):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
    bench = Bench(dut, rng)
    await bench.reset()
    cocotb.start_soon(bench.monitor())
    cocotb.start_soon(bench.reader())
    times = interpolant_times(rng, len(samples), hold_chance)
    await bench.drive(samples, configs, times)

    expected = expected_steps(samples, configs)
    assert len(bench.steps) == len(expected), f"{len(bench.steps)} steps, model {len(expected)}"
    for seen, wanted in zip(bench.steps, expected):
        assert seen == wanted, f"step of symbol {wanted[0]}: {seen[1]}, model {wanted[1]}"
    by_count = dict(expected)
    for count, step in bench.reads:
        assert step == by_count[count], f"step of symbol {count} read back as {step}, model {by_count[count]}"
    assert bench.reads, "no step was read back"
    nonzero = sum(1 for _, step in expected if step)
    dut._log.info("%d symbols, %d steps compared, %d nonzero, %d read back, %d epochs", len(configs),
                  len(expected), nonzero, len(bench.reads), len({id(config) for config in configs}))
    return expected


# Tests

@cocotb.test()
async def full_scale_random(dut):
    """Random full-scale interpolants, random epochs and gains, gaps and holds."""
    rng = random.Random(11)
    symbols = 1500
    samples = full_scale_samples(rng, symbols)
    configs = random_epochs(rng, symbols, 1 / 60)
    expected = await run_case(dut, 12, samples, configs)
    assert len(expected) > symbols // 3


@cocotb.test()
async def agc_level_offsets(dut):
    """Quarter-turn steps at the AGC level with carrier offsets up to 1/8 cycle per symbol and noise."""
    rng = random.Random(21)
    samples, configs = [], []
    for offset in (0.02, -0.02, 0.11, -0.124, 0.0):
        block = 300
        samples += soqpsk_like_samples(rng, block, AGC_LEVEL, offset, 60.0)
        config = {"mode": rng.choice(SOQPSK_MODES), "enable": 1, "mant": rng.randint(1, 255),
                  "shift": rng.randint(8, 24)}
        configs += [config] * block
    expected = await run_case(dut, 22, samples, configs)
    assert len(expected) == len(configs)


@cocotb.test()
async def sparse_enables(dut):
    """Short epochs, most of them disabled or in PCM/FM and ARTM, so the history waits across them."""
    rng = random.Random(31)
    symbols = 1200
    samples = soqpsk_like_samples(rng, symbols, AGC_LEVEL, 0.03, 30.0)
    configs = random_epochs(rng, symbols, 1 / 8, enable_chance=0.35)
    await run_case(dut, 32, samples, configs, hold_chance=0.05)


TESTCASES = ["full_scale_random", "agc_level_offsets", "sparse_enables"]


@pytest.fixture(scope="module")
def freq_disc_build():
    build_dir = BUILD_ROOT / "test_freq_disc"
    simulator = cw_runner.build("cw_freq_disc_tb", build_dir, file_lists=["rtl/cw_freq_disc.f"],
                                sources=[HARNESS])
    return simulator, build_dir


@pytest.mark.parametrize("testcase", TESTCASES)
def test_freq_disc(freq_disc_build, testcase):
    simulator, build_dir = freq_disc_build
    cw_runner.run(simulator, "cw_freq_disc_tb", Path(__file__).stem, testcase,
                  2000 + TESTCASES.index(testcase), build_dir, test_dir=build_dir / testcase)
