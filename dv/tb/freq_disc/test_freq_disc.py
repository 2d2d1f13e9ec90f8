# Unit tests of cw_freq_disc against the discriminator and the ARTM timing estimate of the bit-exact model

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

from cwmodel import artm_timing_estimate, freq_disc  # noqa: E402

HARNESS = Path(__file__).resolve().parent / "cw_freq_disc_tb.sv"
CLOCK_PERIOD_NS = 10
SAMPLE_SPACING = 5
DRAIN_CYCLES = 200
MODES = {"soqpsk_mil": 0, "soqpsk_tg": 1, "pcmfm": 2, "artm": 3}
SOQPSK_MODES = (0, 1)
AGC_LEVEL = 724
INTERPOLANT_LATENCY = 3
COUNTER_STEPS = ((0x40000000, 0x2000), (0x3FFF0000, 0x2001))
ARTM = 3
# The estimate takes the angle of the interpolant, not of the boxcar (ESTIMATE_ON_BOXCAR in cw_freq_disc.sv)
ESTIMATE_ON_BOXCAR = False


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


def random_epochs(rng, symbols, switch_chance, enable_chance=0.7, estimate_chance=0.0):
    """Configuration of every symbol, new epochs at random symbols. Most epochs run the stage. With
    estimate_chance, that share of the epochs is ARTM with the acquisition enabled, and the other epochs
    have the enable set or not at random."""
    def draw():
        if rng.random() < estimate_chance:
            clock = COUNTER_STEPS[0] if rng.random() < 0.7 else rng.choice(COUNTER_STEPS)
            return {"mode": ARTM, "enable": rng.getrandbits(1), "artm_acq": 1, "mant": rng.randint(0, 255),
                    "shift": rng.randint(0, 31), "clock": clock}
        run = rng.random() < enable_chance
        mode = rng.choice(SOQPSK_MODES) if run or rng.random() < 0.3 else rng.choice((2, 3))
        enable = run or rng.random() < 0.5
        clock = COUNTER_STEPS[0] if rng.random() < 0.7 else rng.choice(COUNTER_STEPS)
        config = {"mode": mode, "enable": int(enable), "mant": rng.randint(0, 255),
                  "shift": rng.randint(0, 31), "clock": clock}
        if estimate_chance and mode != ARTM:
            config["artm_acq"] = rng.getrandbits(1)
        return config

    configs = []
    current = draw()
    for symbol in range(symbols):
        if symbol > 0 and rng.random() < switch_chance:
            current = draw()
        configs.append(current)
    return configs


def sample_schedule(rng, count, hold_chance):
    """Cycles of the samples into the interpolator and of the interpolants, with the basepoint of each
    interpolant. Sample j decides basepoint j - 2, which gives none, one or two interpolants a few cycles
    later, the second two cycles after the first."""
    sample_times, times, basepoints = [], [], []
    cycle = 10
    j = 0
    while len(times) < count:
        sample_times.append(cycle)
        if j >= 2:
            burst = rng.choices((0, 1, 2), weights=(2, 5, 3))[0]
            for beat in range(burst):
                times.append(cycle + INTERPOLANT_LATENCY + 2 * beat)
                basepoints.append(j - 2)
        cycle += SAMPLE_SPACING + rng.choice((0, 0, 0, 1, 2, 7))
        if rng.random() < hold_chance:
            cycle += rng.randint(20, 300)
        j += 1
    return sample_times, times[:count], basepoints[:count]


def fll_events(rng, samples, change_chance, event_chance=0.3):
    """FLL run flag events on the samples, as (event, flag) per sample. A change is at least eight samples
    after the one before, and the flag stays clear for shorter runs than it stays set."""
    events = []
    flag = True
    since_change = 100
    for _ in range(samples):
        event = rng.random() < event_chance
        chance = change_chance if flag else min(1.0, 4 * change_chance)
        if event and since_change >= 8 and rng.random() < chance:
            flag = not flag
            since_change = 0
        since_change += 1
        events.append((event, flag))
    return events


def flags_in_effect(events):
    flags = []
    flag = True
    for event, event_flag in events:
        if event:
            flag = event_flag
        flags.append(flag)
    return flags


# Model

def restart_key(settings):
    return settings["mode"], settings["clock"], settings.get("artm_acq", 0)


def estimate_runs(settings, flag):
    return settings["mode"] == ARTM and bool(settings.get("artm_acq", 0)) and bool(flag)


def expected_steps(samples, configs, basepoints, flags):
    """Per-symbol steps of the model for the symbols that run the discriminator, as (count, step), the
    counts of the symbols that do not, and the estimate: the values e_0..e_3 of every symbol n whose next
    symbol completes them, as (count, values), and per symbol whether it runs the estimate and whether it
    completes the values of the symbol before. A symbol runs when its epoch enables the stage and the FLL
    flag is set at its basepoint. The stage clears when it starts and at an epoch that changes the mode, the
    counter step or the ARTM acquisition enable."""
    stage = freq_disc.FrequencyDiscriminator()
    estimate = artm_timing_estimate.ArtmTimingEstimate(boxcar=ESTIMATE_ON_BOXCAR)
    steps, idle, estimates = [], [], []
    runs_estimate, completes = [], []
    running = False
    front_running = False
    estimating = False
    values = []
    for index, sample in enumerate(samples):
        symbol, phase = divmod(index, 4)
        settings = configs[symbol]
        config = SimpleNamespace(mode=settings["mode"], freq_disc_enable=settings["enable"],
                                 freq_disc_mant=settings["mant"], freq_disc_shift=settings["shift"])
        if phase == 0:
            flag = flags[basepoints[index]]
            runs = freq_disc.symbol_runs(config, flag)
            estimating = estimate_runs(settings, flag)
            before = configs[symbol - 1] if symbol > 0 else settings
            restart = before is not settings and restart_key(before) != restart_key(settings)
            if runs and (not running or restart):
                stage.clear()
            clear = estimating and (not front_running or restart)
            if clear:
                estimate.clear()
            running = runs
            front_running = runs or estimating
            runs_estimate.append(estimating)
            completes.append(estimating and not clear)
            if not runs:
                idle.append(symbol & 0xFFFF)
            values = []
        if estimating:
            values.append(tuple(sample))
            if phase == 3:
                out = estimate.interpolants(values, 0)
                if out is not None:
                    estimates.append(((symbol - 1) & 0xFFFF, tuple(out[1])))
        if not running:
            continue
        value = stage.interpolant(index, sample)
        if value is not None:
            steps.append((symbol & 0xFFFF, freq_disc.frequency_step(value.value, config)))
    return SimpleNamespace(steps=steps, idle=idle, idle_set=set(idle), estimates=estimates,
                           runs_estimate=runs_estimate, completes=completes)


# Driver and monitor

class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.steps = []
        self.estimates = []
        self.reads = []
        self.waiting = {}
        self.readable = []
        self.driven = -1
        self.cycle = 0
        self.model = None

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.read_request.value = 0
        dut.read_count.value = 0
        dut.sample_valid.value = 0
        dut.sample_index.value = 0
        dut.sample_event.value = 0
        dut.sample_fll_enable.value = 0
        dut.cfg_counter_step.value = COUNTER_STEPS[0][0]
        dut.cfg_counter_reciprocal.value = COUNTER_STEPS[0][1]
        dut.cfg_filler.value = self.rng.getrandbits(32)
        dut.cfg_mode.value = 0
        dut.cfg_enable.value = 0
        dut.cfg_artm_acq_enable.value = 0
        dut.cfg_mant.value = 0
        dut.cfg_shift.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def set_config(self, config):
        self.dut.cfg_mode.value = config["mode"]
        self.dut.cfg_enable.value = config["enable"]
        self.dut.cfg_artm_acq_enable.value = config.get("artm_acq", 0)
        self.dut.cfg_mant.value = config["mant"]
        self.dut.cfg_shift.value = config["shift"]
        self.dut.cfg_counter_step.value = config["clock"][0]
        self.dut.cfg_counter_reciprocal.value = config["clock"][1]

    def estimate_values(self):
        word = int(self.dut.estimate.value)
        return tuple((word >> (16 * p)) & 0xFFFF for p in range(4))

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.step_valid.value):
                count = int(dut.step_count.value)
                self.steps.append((count, signed(int(dut.step.value), 32)))
                self.done(count, "step")
            if int(dut.estimate_valid.value):
                count = int(dut.estimate_count.value)
                self.estimates.append((count, self.estimate_values()))
                self.done(count, "estimate")
            if int(dut.read_valid.value):
                self.reads.append((int(dut.read_step_count.value), signed(int(dut.step.value), 32),
                                   self.estimate_values()))

    def done(self, count, part):
        """An entry may be read once its step and its estimate are written or known not to come."""
        waiting = self.waiting.get(count)
        if waiting is None:
            return
        waiting.discard(part)
        if not waiting:
            del self.waiting[count]
            self.readable.append(count)

    def symbol_driven(self, symbol):
        """At the first interpolant of a symbol: what its own entry waits for, and the estimate of the
        symbol before when this symbol does not complete it."""
        count = symbol & 0xFFFF
        waiting = set()
        if count not in self.model.idle_set:
            waiting.add("step")
        if self.model.runs_estimate[symbol]:
            waiting.add("estimate")
        self.waiting[count] = waiting
        self.done(count, None)
        if symbol > 0 and not self.model.completes[symbol]:
            self.done((symbol - 1) & 0xFFFF, "estimate")

    async def reader(self):
        """Reads back now and then an entry of the last twelve symbols, as the loops do some symbols later.
        An older entry may already hold the step of a symbol sixteen later. A symbol that did not run the
        stage is asked for too, and must read 0. An entry is asked for only once nothing more is written to
        it, which the record rule of the channel makes sure of."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            recent = [count for count in self.readable[-12:] if (self.driven - count) & 0xFFFF < 12]
            request = bool(recent) and self.rng.random() < 0.05
            dut.read_request.value = int(request)
            if request:
                dut.read_count.value = self.rng.choice(recent)

    async def drive(self, samples, configs, schedule, events):
        """Drives the samples and the interpolants at their cycles. A new epoch's set is written up to twelve
        cycles ahead of its first interpolant, while interpolants of the old epoch may still pass, as in the
        channel."""
        dut = self.dut
        sample_times, times, basepoints = schedule
        sample_at = {time: j for j, time in enumerate(sample_times)}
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
                self.drive_sample(sample_at.get(self.cycle), events)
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
            dut.in_sample_index.value = basepoints[index] & 0xFFFF if phase == 0 else self.rng.getrandbits(16)
            dut.in_parity.value = self.rng.getrandbits(1)
            dut.in_flush.value = self.rng.getrandbits(1)
            await FallingEdge(dut.clk)
            self.cycle += 1
            if phase == 0:
                self.driven = symbol & 0xFFFF
                self.symbol_driven(symbol)
        dut.in_valid.value = 0
        dut.sample_valid.value = 0
        for _ in range(DRAIN_CYCLES):
            await FallingEdge(dut.clk)

    def drive_sample(self, j, events):
        dut = self.dut
        dut.sample_valid.value = int(j is not None)
        if j is None:
            return
        event, flag = events[j]
        dut.sample_index.value = j & 0xFFFF
        dut.sample_event.value = int(event)
        dut.sample_fll_enable.value = int(flag) if event else self.rng.getrandbits(1)


async def run_case(dut, seed, samples, configs, hold_chance=0.02, change_chance=0.0):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
    bench = Bench(dut, rng)
    await bench.reset()
    cocotb.start_soon(bench.monitor())
    cocotb.start_soon(bench.reader())
    schedule = sample_schedule(rng, len(samples), hold_chance)
    events = fll_events(rng, len(schedule[0]), change_chance)
    model = expected_steps(samples, configs, schedule[2], flags_in_effect(events))
    bench.model = model
    await bench.drive(samples, configs, schedule, events)

    assert not int(dut.writes_met.value), "a step and an estimate were written in the same cycle"
    assert len(bench.steps) == len(model.steps), f"{len(bench.steps)} steps, model {len(model.steps)}"
    for seen, wanted in zip(bench.steps, model.steps):
        assert seen == wanted, f"step of symbol {wanted[0]}: {seen[1]}, model {wanted[1]}"
    assert len(bench.estimates) == len(model.estimates), \
        f"{len(bench.estimates)} estimates, model {len(model.estimates)}"
    for seen, wanted in zip(bench.estimates, model.estimates):
        assert seen == wanted, f"estimate of symbol {wanted[0]}: {seen[1]}, model {wanted[1]}"

    # Every symbol reads its own step and estimate, or 0 where it has none
    steps = dict(model.steps)
    estimates = dict(model.estimates)
    for count, step, values in bench.reads:
        wanted = steps.get(count, 0)
        assert step == wanted, f"step of symbol {count} read back as {step}, model {wanted}"
        wanted = estimates.get(count, (0, 0, 0, 0))
        assert values == wanted, f"estimate of symbol {count} read back as {values}, model {wanted}"
    assert bench.reads, "nothing was read back"
    nonzero = sum(1 for _, step in model.steps if step)
    dut._log.info("%d symbols, %d steps compared, %d nonzero, %d estimates compared, %d read back, %d epochs, "
                  "%d symbols idle", len(configs), len(model.steps), nonzero, len(model.estimates),
                  len(bench.reads), len({id(config) for config in configs}), len(model.idle))
    return model


# Tests

@cocotb.test()
async def full_scale_random(dut):
    """Random full-scale interpolants, random epochs and gains, gaps and holds."""
    rng = random.Random(11)
    symbols = 1500
    samples = full_scale_samples(rng, symbols)
    configs = random_epochs(rng, symbols, 1 / 60)
    model = await run_case(dut, 12, samples, configs, change_chance=0.002)
    assert len(model.steps) > symbols // 3


@cocotb.test()
async def agc_level_offsets(dut):
    """Quarter-turn steps at the AGC level with carrier offsets up to 1/8 cycle per symbol and noise."""
    rng = random.Random(21)
    samples, configs = [], []
    for offset in (0.02, -0.02, 0.11, -0.124, 0.0):
        block = 300
        samples += soqpsk_like_samples(rng, block, AGC_LEVEL, offset, 60.0)
        config = {"mode": rng.choice(SOQPSK_MODES), "enable": 1, "mant": rng.randint(1, 255),
                  "shift": rng.randint(8, 24), "clock": COUNTER_STEPS[0]}
        configs += [config] * block
    model = await run_case(dut, 22, samples, configs)
    assert len(model.steps) == len(configs)


@cocotb.test()
async def sparse_enables(dut):
    """Short epochs, most of them disabled or in PCM/FM and ARTM, so the history waits across them."""
    rng = random.Random(31)
    symbols = 1200
    samples = soqpsk_like_samples(rng, symbols, AGC_LEVEL, 0.03, 30.0)
    configs = random_epochs(rng, symbols, 1 / 8, enable_chance=0.35)
    await run_case(dut, 32, samples, configs, hold_chance=0.05, change_chance=0.005)


@cocotb.test()
async def fll_flag_and_restarts(dut):
    """The FLL run flag turns often, some runs only two or three symbols long, and epochs that change the
    mode or the counter step restart the stage while it runs."""
    rng = random.Random(41)
    symbols = 1500
    samples = soqpsk_like_samples(rng, symbols, AGC_LEVEL, -0.04, 30.0)
    configs = random_epochs(rng, symbols, 1 / 25, enable_chance=0.9)
    model = await run_case(dut, 42, samples, configs, change_chance=0.08)
    assert sum(1 for _, step in model.steps if step) > symbols // 4


def cpm_like_samples(rng, symbols, amplitude, offset, noise):
    """Continuous phase that moves by +-1/2 or +-3/2 of the index over a symbol, the index alternating
    between 4/16 and 5/16 as in ARTM, on a carrier offset (cycles per symbol)."""
    samples = []
    phase = rng.random()
    for symbol in range(symbols):
        index = (4 if symbol % 2 == 0 else 5) / 16
        step = rng.choice((-3, -1, 1, 3)) * index / 2 + offset
        for _ in range(4):
            phase += step / 4
            value = amplitude * cmath.exp(2j * math.pi * phase)
            value += complex(rng.gauss(0, noise), rng.gauss(0, noise))
            samples.append((max(-2048, min(2047, round(value.real))),
                            max(-2048, min(2047, round(value.imag)))))
    return samples


@cocotb.test()
async def artm_estimate_random(dut):
    """ARTM epochs with the acquisition enabled among SOQPSK epochs with and without the discriminator and
    ARTM and PCM/FM epochs without it, full-scale random interpolants, FLL flag changes and epochs that
    restart the stage while it runs."""
    rng = random.Random(51)
    symbols = 1500
    samples = full_scale_samples(rng, symbols)
    configs = random_epochs(rng, symbols, 1 / 40, enable_chance=0.5, estimate_chance=0.5)
    model = await run_case(dut, 52, samples, configs, change_chance=0.01)
    assert len(model.estimates) > symbols // 4
    assert len(model.steps) > symbols // 10


@cocotb.test()
async def artm_estimate_signal(dut):
    """Long ARTM epochs with the acquisition enabled on a CPM-like signal at the AGC level with noise and
    carrier offsets, a short epoch with it off in between, and a new counter step that restarts the stage."""
    rng = random.Random(61)
    samples, configs = [], []
    plan = ((0.01, 1, COUNTER_STEPS[0]), (-0.03, 0, COUNTER_STEPS[0]), (0.0, 1, COUNTER_STEPS[0]),
            (0.05, 1, COUNTER_STEPS[1]))
    for offset, enable, clock in plan:
        block = 300 if enable else 40
        samples += cpm_like_samples(rng, block, AGC_LEVEL, offset, 40.0)
        config = {"mode": ARTM, "enable": rng.getrandbits(1), "artm_acq": enable, "mant": rng.randint(0, 255),
                  "shift": rng.randint(0, 31), "clock": clock}
        configs += [config] * block
    model = await run_case(dut, 62, samples, configs, hold_chance=0.03)
    assert len(model.estimates) > 800
    assert not model.steps


@cocotb.test()
async def artm_estimate_saturation(dut):
    """Symbols that turn by exactly a half turn give a turn of -2^15, whose square saturates at 65535,
    between random symbols and runs of zeros."""
    rng = random.Random(71)
    samples = []
    while len(samples) < 4 * 600:
        if rng.random() < 0.3:
            value = (rng.randint(1, 2047), rng.randint(-2047, 2047))
            samples += [value] * 4 + [(-value[0], -value[1])] * 4
        else:
            samples += full_scale_samples(rng, 1)
    samples = samples[:4 * 600]
    config = {"mode": ARTM, "enable": 0, "artm_acq": 1, "mant": 0, "shift": 0, "clock": COUNTER_STEPS[0]}
    model = await run_case(dut, 72, samples, [config] * 600)
    saturated = sum(values.count(0xFFFF) for _, values in model.estimates)
    assert saturated > 20, f"{saturated} saturated values"


TESTCASES = ["full_scale_random", "agc_level_offsets", "sparse_enables", "fll_flag_and_restarts",
             "artm_estimate_random", "artm_estimate_signal", "artm_estimate_saturation"]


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
