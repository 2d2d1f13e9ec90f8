# Unit tests of cw_interp against an independent model of the interpolator numerics, and for the placed slips
# against the counter and Farrow of cwmodel

import math
import random
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import cw_runner
from cw_runner import BUILD_ROOT, REPO_ROOT

# The model package, also for the simulator process, which gets sys.path as PYTHONPATH
MODEL_DIR = REPO_ROOT / "dv" / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from cwmodel import fixed_front  # noqa: E402

HARNESS = Path(__file__).resolve().parent / "cw_interp_tb.sv"
CLOCK_PERIOD_NS = 10
SAMPLE_SPACING = 5
FEEDBACK_GAP = 6
WATCHDOG_CYCLES = 400000
ONE = 1 << 31
STEP_MIN = 11 << 26
STEP_MAX = 3 << 30


# Packed structs of cw_pkg, fields listed from the most significant end

class Packed:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


SAMPLE_RECORD = Packed(
    ("q", 12), ("i", 12), ("index", 16), ("correction_valid", 1), ("count", 16),
    ("nco_frequency", 32), ("counter_step", 32), ("counter_kick", 32),
    ("fll_step", 32),
    ("fll_enable", 1), ("agc_subsample", 1), ("flush", 1), ("parity_flip", 1), ("slip", 2),
    ("epoch_switch", 1),
)
INTERPOLANT = Packed(
    ("q", 12), ("i", 12), ("phase", 2), ("sample_index", 16), ("count", 16), ("parity", 1),
    ("epoch", 1), ("flush", 1),
)
REPORT = Packed(("count", 16), ("basepoint", 16), ("epoch_start", 1))
CHAN_CFG = Packed(
    ("mode", 3), ("dc_shift", 4), ("agc_enable", 1), ("agc_gain_init", 16), ("agc_gain_min", 16),
    ("agc_gain_max", 16), ("agc_reference", 24), ("agc_window_log2", 4), ("agc_attack_shift", 5),
    ("agc_decay_shift", 5), ("agc_track_subsample_log2", 3), ("nco_frequency_init", 32),
    ("fll_shift", 5), ("counter_step", 32), ("counter_reciprocal", 16), ("parity_offset", 1),
    ("tap_count", 24), ("tap_start", 16), ("mf_shift", 4), ("traceback_depth", 6),
    ("margin_shift", 4), ("artm_energy_gain", 16), ("pcmfm_feed_forward", 7 * 16),
    ("pcmfm_expected", 8 * 32), ("pcmfm_energy", 8 * 16), ("pcmfm_phase_step", 16),
    *[(f"gain{index}", 13) for index in range(9)], ("freq_dwell", 16),
    ("phase_dwell", 16), ("freq_aid_dwell", 16), ("track_dwell", 16), ("lock_shift", 4),
    ("lock_on_threshold", 20), ("lock_off_threshold", 20), ("ebn0_window_log2", 4),
    ("timing_limit", 31), ("freq_disc_enable", 1), ("freq_disc_mant", 8), ("freq_disc_shift", 5),
    ("phase_slope_limit", 32), ("artm_acq_enable", 1), ("artm_est_length_log2", 4), ("psp_shift", 5),
    ("psp_gear_shift", 4), ("cell_dwell", 16), ("psp_gear_time", 16), ("cell_threshold", 20),
)


# Reference model, written from the numerics specification

def rsh(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def farrow(a, c0, c1, c2, mu):
    v3 = -a + 3 * c0 - 3 * c1 + c2
    v2 = 3 * a - 6 * c0 + 3 * c1
    v1 = -2 * a - 3 * c0 + 6 * c1 - c2
    v0 = 6 * c0
    t2 = v2 + rsh(v3 * mu, 16)
    t1 = v1 + rsh(t2 * mu, 16)
    t0 = v0 + rsh(t1 * mu, 16)
    return saturate(rsh(t0 * 10923, 16), 12)


class InterpolatorModel:
    """Counter, Farrow and tags for a list of samples with the events they carried."""

    def __init__(self, fields):
        self.fields = fields
        self.eta = 0
        self.integrator = 0
        self.count = 0
        self.epoch = 0
        self.epoch_parity = fields[2]
        self.flip = 0
        self.flush_pending = True
        self.doubles = 0
        self.double_basepoints = []
        self.clamps = [0, 0]
        self.mu_clamps = 0
        self.saturations = 0
        self.basepoints = []
        self.tail_counts = []
        self.drops_left = 0
        self.dropped = 0
        self.drop_basepoints = []

    def run(self, samples, events, switches, takes, take_fields=None):
        """The epoch's parity offset holds from its first symbol, the other fields from its switch."""
        interpolants, reports = [], []

        def window(index, component):
            return samples[index][component] if index >= 0 else 0

        for base in range(len(samples)):
            event = events[base]
            if base in switches:
                self.fields = switches[base]
            step, reciprocal, _ = self.fields
            kick = 0
            if event["correction_valid"]:
                self.integrator = signed(event["timing"] & 0xFFFFFFFF, 32)
                kick = signed(event["kick"] & 0xFFFFFFFF, 32)
                self.flush_pending |= event["flush"]
                self.flip ^= event.get("parity_flip", 0)
                self.drops_left = max(self.drops_left, event.get("slip", 0))
            width = step + self.integrator + kick
            self.clamps[0] += width < STEP_MIN
            self.clamps[1] += width > STEP_MAX
            width = min(max(width, STEP_MIN), STEP_MAX)

            difference = self.eta - width
            if difference >= 0:
                positions = []
                self.eta = difference
            elif difference >= -ONE:
                positions = [self.eta]
                self.eta = difference + ONE
            else:
                positions = [self.eta, self.eta + ONE]
                self.eta = difference + 2 * ONE
                self.doubles += 1
                self.double_basepoints.append(base)

            # A slip drops the first interpolants decided from its basepoint on, and nothing counts them
            drops = min(self.drops_left, len(positions))
            self.drops_left -= drops
            if drops:
                self.dropped += drops
                self.drop_basepoints.append(base)
            positions = positions[drops:]

            # The last two basepoints are decided but wait for samples that never come. The drops of the
            # newest one are returned to the pending count only once it settles.
            if base >= len(samples) - 2:
                self.tail_counts.append(len(positions) + (drops if base == len(samples) - 1 else 0))
                continue

            for position in positions:
                mu = min((position * reciprocal) >> 29, 65535)
                self.mu_clamps += (position * reciprocal) >> 29 > 65535
                values = [farrow(*(window(base + offset, component) for offset in (-1, 0, 1, 2)), mu)
                          for component in (0, 1)]
                self.saturations += sum(abs(value) >= 2047 for value in values)
                phase = len(interpolants) % 4
                tag = None
                if phase == 0:
                    take = self.count in takes
                    self.epoch ^= int(take)
                    if take and take_fields is not None:
                        self.epoch_parity = take_fields[self.count][2]
                    tag = {
                        "sample_index": base & 0xFFFF,
                        "count": self.count & 0xFFFF,
                        "parity": (self.count + (self.epoch_parity ^ self.flip)) & 1,
                        "epoch": self.epoch,
                        "flush": int(self.flush_pending or (take and takes[self.count])),
                    }
                    self.flush_pending = False
                    reports.append((self.count & 0xFFFF, base & 0xFFFF, int(take)))
                    self.basepoints.append(base)
                    self.count += 1
                interpolants.append((values[0], values[1], phase, tag))
        return interpolants, reports


def reciprocal_of(step):
    return min(round((1 << 14) * ONE / step), 0xFFFF)


# Bench

class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.interpolants = []
        self.reports = []
        self.takes = {}
        self.take_fields = {}
        self.cycle = 0
        self.send_cycles = []

    async def start(self):
        # The harness holds clock and reset low from time 0, so no flop leaves reset at random
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        assert len(self.dut.ctrl_chan_pending_cfg) == CHAN_CFG.width
        assert len(self.dut.freq_interp_record) == SAMPLE_RECORD.width
        assert len(self.dut.interp_mf_interpolant) == INTERPOLANT.width
        self.dut.freq_interp_valid.value = 0
        self.dut.freq_interp_record.value = 0
        self.dut.ctrl_chan_apply_pending.value = 0
        self.dut.ctrl_chan_apply_flushing.value = 0

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.dut.freq_interp_valid.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def set_fields(self, step, reciprocal, parity_offset):
        self.dut.ctrl_chan_pending_cfg.value = CHAN_CFG.pack(
            mode=self.rng.randrange(4), counter_step=step, counter_reciprocal=reciprocal,
            parity_offset=parity_offset, nco_frequency_init=self.rng.getrandbits(32),
            tap_count=self.rng.getrandbits(24), mf_shift=self.rng.getrandbits(4),
        )

    def sample(self):
        """Outputs after the rising edge."""
        dut = self.dut
        taken = int(dut.interp_ingress_taken.value)
        if int(dut.interp_mf_valid.value):
            fields = INTERPOLANT.unpack(int(dut.interp_mf_interpolant.value))
            self.interpolants.append(fields)
        report = None
        if int(dut.interp_ingress_symbol_valid.value):
            report = REPORT.unpack(int(dut.interp_ingress_symbol.value))
            self.reports.append(report)
        take = int(dut.interp_ctrl_apply_take.value)
        return taken, report, take

    async def run(self, samples, event_for, gap_for, initial_fields, applies=(), reset_at=None,
                  start_now=False):
        """Drive samples with events and gaps, act as the control unit for APPLY, and return
        the events as sent, the epoch switches with their fields, the takes and the sample count."""
        dut = self.dut
        self.set_fields(*initial_fields)
        events, switches, sent = [], {}, 0
        switch_at = {}
        applies = list(applies)
        apply_state = None
        taken_apply = None
        next_valid = self.cycle
        drain = 0
        while drain < 40:
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError(f"watchdog: still running after {self.cycle} cycles")
            if start_now:
                start_now = False
            else:
                await FallingEdge(dut.clk)
            self.cycle += 1
            if reset_at is not None and sent >= reset_at:
                return events, switches, dict(self.takes), sent

            # APPLY from the control unit: copy the new set at the take, raise the next one later
            if taken_apply is not None:
                dut.ctrl_chan_apply_pending.value = 0
                dut.ctrl_chan_apply_flushing.value = 0
                self.set_fields(*taken_apply)
                taken_apply = None
            elif apply_state is None and applies and sent >= applies[0][0]:
                _, flushing, new_fields = applies.pop(0)
                apply_state = (flushing, new_fields)
                dut.ctrl_chan_apply_pending.value = 1
                dut.ctrl_chan_apply_flushing.value = int(flushing)

            # Next sample
            valid = sent < len(samples) and self.cycle >= next_valid
            if valid:
                index = sent
                event = event_for(index)
                switch = index in switch_at
                if switch:
                    switches[index] = switch_at[index]
                events.append(event)
                dut.freq_interp_record.value = SAMPLE_RECORD.pack(
                    i=samples[index][0], q=samples[index][1], index=index & 0xFFFF,
                    correction_valid=event["correction_valid"], count=self.rng.getrandbits(16),
                    nco_frequency=self.rng.getrandbits(32),
                    counter_step=event["timing"], counter_kick=event["kick"],
                    fll_step=(index * 0x9E3779B1) & 0xFFFFFFFF,
                    fll_enable=self.rng.getrandbits(1), agc_subsample=self.rng.getrandbits(1),
                    flush=event["flush"], parity_flip=event.get("parity_flip", 0), slip=event.get("slip", 0),
                    epoch_switch=int(switch),
                )
                sent += 1
                self.send_cycles.append(self.cycle)
                next_valid = self.cycle + SAMPLE_SPACING + gap_for(self.rng)
            dut.freq_interp_valid.value = int(valid)
            if sent == len(samples) and not valid:
                drain += 1

            await RisingEdge(dut.clk)
            await ReadOnly()
            _, report, take = self.sample()
            if take:
                flushing, new_fields = apply_state
                self.takes[report["count"]] = flushing
                self.take_fields[report["count"]] = new_fields
                switch_at[report["basepoint"] + FEEDBACK_GAP] = new_fields
                apply_state = None
                taken_apply = new_fields
        return events, switches, dict(self.takes), sent

    def check(self, model_interpolants, model_reports, prefix=False):
        dut_count, model_count = len(self.interpolants), len(model_interpolants)
        for number, (got, expected) in enumerate(zip(self.interpolants, model_interpolants)):
            value = (signed(got["i"], 12), signed(got["q"], 12), got["phase"])
            assert value == expected[:3], f"interpolant {number}: {value} != {expected[:3]}"
            if expected[3] is not None:
                tag = {name: got[name] for name in expected[3]}
                assert tag == expected[3], f"tag of interpolant {number}: {tag} != {expected[3]}"
        if prefix:
            assert dut_count <= model_count
        else:
            assert dut_count == model_count, f"{dut_count} interpolants, model has {model_count}"
        reports = [(report["count"], report["basepoint"], report["epoch_start"])
                   for report in self.reports]
        if prefix:
            assert reports == model_reports[:len(reports)]
        else:
            assert reports == model_reports, "symbol reports differ"


def quiet_event(_index):
    return {"correction_valid": 0, "timing": 0, "kick": 0, "flush": 0}


def random_samples(rng, count, amplitude=2047):
    return [(rng.randint(-amplitude - 1, amplitude), rng.randint(-amplitude - 1, amplitude))
            for _ in range(count)]


def tone_samples(rng, count, samples_per_symbol):
    """Band-limited test signal at about 3/4 of full scale, with some noise."""
    phase = rng.random() * 2 * math.pi
    values = []
    for index in range(count):
        angle = phase + 2 * math.pi * index / (2 * samples_per_symbol)
        values.append((saturate(round(1500 * math.cos(angle) + rng.gauss(0, 40)), 12),
                       saturate(round(1500 * math.sin(0.7 * angle) + rng.gauss(0, 40)), 12)))
    return values


def gaps(short, long_probability=0.02, long_gap=200):
    def gap_for(rng):
        if rng.random() < long_probability:
            return rng.randint(1, long_gap)
        return rng.choice(short)
    return gap_for


async def run_case(dut, seed, samples, fields, event_for=quiet_event, gap_for=gaps([0]),
                   applies=()):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.reset()
    events, switches, takes, _ = await bench.run(samples, event_for, gap_for, fields, applies)
    model = InterpolatorModel(fields)
    interpolants, reports = model.run(samples, events, switches, takes)
    bench.check(interpolants, reports)
    pending = int(dut.interp_mf_pending.value)
    assert pending == sum(model.tail_counts), f"{pending} pending, model {model.tail_counts}"
    dut._log.info("%d samples, %d interpolants, %d symbols, %d double underflows, %d cycles",
                  len(samples), len(interpolants), len(reports), model.doubles, bench.cycle)
    return bench, model, interpolants, reports


# Tests

@cocotb.test()
async def four_samples_per_symbol_fast(dut):
    """4 samples per symbol at +100 ppm, the integrator pushing the step further up so that
    double underflows recur; back-to-back samples and random gaps."""
    rng = random.Random(101)
    step = round(ONE * 1.0001)
    fields = (step, reciprocal_of(step), 0)
    samples = tone_samples(rng, 6000, 4)

    def event_for(index):
        if index % 500 == 10:
            return {"correction_valid": 1, "timing": rng.randint(0, ONE // 1500), "kick": 0,
                    "flush": 0}
        return quiet_event(index)

    bench, model, _, _ = await run_case(dut, 1, samples, fields, event_for,
                                        gaps([0, 0, 0, 1, 3]))
    assert model.doubles >= 3, "too few double underflows"
    # A basepoint with two interpolants issues them in the five cycles before the next sample
    tight = [base for base in model.double_basepoints if base + 3 < len(samples) and
             bench.send_cycles[base + 3] - bench.send_cycles[base + 2] == SAMPLE_SPACING]
    assert tight, "no double underflow followed by a sample five cycles later"


@cocotb.test()
async def eight_samples_per_symbol_slow(dut):
    """8 samples per symbol at -100 ppm, so some symbols span more than eight samples."""
    rng = random.Random(102)
    step = round(ONE * 0.5 * 0.9999)
    fields = (step, reciprocal_of(step), 1)
    samples = tone_samples(rng, 13000, 8)
    _, model, _, _ = await run_case(dut, 2, samples, fields, gap_for=gaps([0, 2, 7]))
    spans = [later - earlier for earlier, later in zip(model.basepoints, model.basepoints[1:])]
    assert max(spans) > 8, "no symbol longer than eight samples"


@cocotb.test()
async def fractional_ratio(dut):
    """5.3 samples per symbol with random full-scale samples."""
    rng = random.Random(103)
    step = round(ONE * 4 / 5.3)
    fields = (step, reciprocal_of(step), 0)
    await run_case(dut, 3, random_samples(rng, 3000), fields, gap_for=gaps([0, 1, 5, 11]))


@cocotb.test()
async def loop_events(dut):
    """Integrator changes, kicks that hit both clamps, and reacquisition flushes at given basepoints."""
    rng = random.Random(104)
    step = round(ONE * 4 / 4.7)
    fields = (step, reciprocal_of(step), 0)
    samples = tone_samples(rng, 4000, 4.7)
    planned = {}
    for index in range(20, 3980, 37):
        planned[index] = {
            "correction_valid": 1,
            "timing": rng.randint(-ONE // 200, ONE // 200),
            "kick": rng.choice([rng.randint(-ONE // 50, ONE // 50), rng.randint(-ONE, -ONE // 2),
                                rng.randint(ONE // 2, ONE - 1), ONE - 1, -ONE]),
            "flush": int(rng.random() < 0.2),
        }

    def event_for(index):
        return planned.get(index, quiet_event(index))

    _, model, interpolants, _ = await run_case(dut, 4, samples, fields, event_for,
                                               gaps([0, 1, 4]))
    assert min(model.clamps) > 0, f"step clamps {model.clamps}"
    flushes = sum(1 for item in interpolants if item[3] and item[3]["flush"])
    assert flushes > 10, "too few flushed symbols"


@cocotb.test()
async def epoch_apply(dut):
    """A flushing epoch with a new rate and a non-flushing one that changes the parity offset, each
    taken at the next symbol strobe. The rate switches at the application index and the parity offset at
    the first symbol of the epoch."""
    rng = random.Random(105)
    step_a = round(ONE * 4 / 6.1)
    step_b = round(ONE * 4 / 4.3)
    fields = (step_a, reciprocal_of(step_a), 0)
    applies = [
        (700, True, (step_b, reciprocal_of(step_b), 0)),
        (1900, False, (step_b, reciprocal_of(step_b), 1)),
        (2600, True, (step_a, reciprocal_of(step_a), 1)),
    ]
    bench = Bench(dut, 5)
    await bench.start()
    await bench.reset()
    samples = tone_samples(rng, 3600, 5)
    events, switches, takes, _ = await bench.run(samples, quiet_event, gaps([0, 3, 9]), fields,
                                                 applies)
    assert len(takes) == 3 and len(switches) == 3, f"takes {takes}, switches {list(switches)}"
    model = InterpolatorModel(fields)
    interpolants, reports = model.run(samples, events, switches, takes, bench.take_fields)
    bench.check(interpolants, reports)


@cocotb.test()
async def parity_flip(dut):
    """ARTM parity flips carried by loop events with their flush, between plain flushes and an epoch
    that changes the parity offset. The index parity repeats exactly at the flushed symbol of a flip."""
    rng = random.Random(108)
    step = round(ONE * 4 / 4.4)
    fields = (step, reciprocal_of(step), 1)
    samples = tone_samples(rng, 4000, 4.4)
    planned = {}
    for index in range(25, 3950, 41):
        kind = rng.choice(["flip", "flip", "flush", "quiet"])
        planned[index] = {
            "correction_valid": 1,
            "timing": rng.randint(-ONE // 500, ONE // 500),
            "kick": rng.randint(-ONE // 50, ONE // 50),
            "flush": int(kind != "quiet"),
            "parity_flip": int(kind == "flip"),
        }

    def event_for(index):
        return planned.get(index, quiet_event(index))

    applies = [(1500, False, (step, reciprocal_of(step), 0)), (2700, False, (step, reciprocal_of(step), 1))]
    bench = Bench(dut, 9)
    await bench.start()
    await bench.reset()
    events, switches, takes, _ = await bench.run(samples, event_for, gaps([0, 1, 4]), fields, applies)
    assert len(takes) == 2, f"takes {takes}"
    model = InterpolatorModel(fields)
    interpolants, reports = model.run(samples, events, switches, takes, bench.take_fields)
    bench.check(interpolants, reports)

    # Independent of the model: a flip lands on the first symbol at or after its index, with the flush
    # flag, and the parity repeats there. Both epochs change the offset, so it repeats at their first
    # symbols as well, unless a flip lands on the same symbol.
    flips = sorted(index for index, event in planned.items() if event["parity_flip"])
    tags = [got for got in bench.interpolants if got["phase"] == 0]
    flip_symbols = set()
    for index in flips:
        first = next(tag for tag in tags if tag["sample_index"] >= index)
        assert first["flush"], f"flip at {index}: symbol {first['count']} has no flush flag"
        flip_symbols ^= {first["count"]}
    repeats = {later["count"] for earlier, later in zip(tags, tags[1:]) if later["parity"] == earlier["parity"]}
    expected = flip_symbols ^ set(takes)
    assert repeats == expected, f"parity repeats at {sorted(repeats)}, expected {sorted(expected)}"
    dut._log.info("%d flips, %d parity repeats", len(flips), len(repeats))
    assert len(flips) > 20


async def slip_case(dut, seed, samples_per_symbol, samples, spacing, close_chance):
    """Flushes, parity flips and slips of 1 to 3 interpolants on loop events, some events only a few
    samples apart, so that a slip can arrive while drops of the one before are left."""
    rng = random.Random(seed)
    step = round(ONE * 4 / samples_per_symbol)
    fields = (step, reciprocal_of(step), 1)
    data = tone_samples(rng, samples, samples_per_symbol)
    planned = {}
    index = 30
    while index < samples - 30:
        kind = rng.choice(["slip", "slip", "slip_flip", "flip", "flush", "quiet"])
        planned[index] = {
            "correction_valid": 1,
            "timing": rng.randint(-ONE // 500, ONE // 500),
            "kick": rng.randint(-ONE // 50, ONE // 50),
            "flush": int(kind != "quiet"),
            "parity_flip": int(kind in ("flip", "slip_flip")),
            "slip": rng.randint(1, 3) if kind.startswith("slip") else 0,
        }
        index += rng.randint(2, 4) if rng.random() < close_chance else rng.randint(spacing // 2, spacing)

    def event_for(index):
        return planned.get(index, quiet_event(index))

    applies = [(samples // 3, False, (step, reciprocal_of(step), 0))]
    bench = Bench(dut, seed + 1)
    await bench.start()
    await bench.reset()
    events, switches, takes, _ = await bench.run(data, event_for, gaps([0, 1, 4]), fields, applies)
    model = InterpolatorModel(fields)
    interpolants, reports = model.run(data, events, switches, takes, bench.take_fields)
    bench.check(interpolants, reports)
    pending = int(dut.interp_mf_pending.value)
    assert pending == sum(model.tail_counts), f"{pending} pending, model {model.tail_counts}"

    # Independent of the model: the first symbol at or after a slip's index carries the flush flag, and
    # the counts and phases run on without a gap
    tags = [got for got in bench.interpolants if got["phase"] == 0]
    slips = sorted(index for index, event in planned.items() if event["slip"])
    for index in slips:
        first = next((tag for tag in tags if tag["sample_index"] >= index), None)
        if first is not None:
            assert first["flush"], f"slip at {index}: symbol {first['count']} has no flush flag"
    assert [tag["count"] for tag in tags] == list(range(len(tags)))
    assert [got["phase"] for got in bench.interpolants] == [k % 4 for k in range(len(bench.interpolants))]
    sizes = {planned[index]["slip"] for index in slips}
    assert sizes == {1, 2, 3}, f"slip sizes {sizes}"
    dut._log.info("%d slips, %d interpolants dropped at %d basepoints, %d double underflows", len(slips),
                  model.dropped, len(model.drop_basepoints), model.doubles)
    return model


@cocotb.test()
async def slips_four_samples_per_symbol(dut):
    """Slips at about 4 samples per symbol, with double underflows, so a drop can take both interpolants of
    a basepoint or only its first."""
    model = await slip_case(dut, 111, 4 * 0.999, 5000, 60, 0.2)
    assert model.doubles > 3


@cocotb.test()
async def slips_eight_samples_per_symbol(dut):
    """Slips at 8 samples per symbol, where the drops of one slip spread over several basepoints. Some slips
    arrive while drops are left, which the channel never does (see "Slip" in doc/numerics.rst), so this case
    runs without SlipNeverOverlaps."""
    await slip_case(dut, 112, 8.0, 9000, 120, 0.3)


class SlipReference:
    """Interpolants, tags and symbol reports from the counter and the Farrow of cwmodel.fixed_front, with each
    loop event taken at its basepoint as the basepoint step of cwmodel.fixed_channel takes it: the integrator
    and kick go to the counter, a flush and a flip wait for the next symbol, and a slip discards the next
    interpolants decided, whichever basepoint they belong to. A slip that finds more drops left keeps those."""

    def __init__(self, step, reciprocal, parity_offset):
        self.config = SimpleNamespace(counter_step=step, counter_reciprocal=reciprocal)
        self.parity_offset = parity_offset

    def run(self, samples, events):
        """Returns the interpolants and reports of the basepoints that the samples complete, and per basepoint
        the count of interpolants decided and of those discarded."""
        counter = fixed_front.InterpolatorCounter()
        interpolants, reports, decided = [], [], []
        discards = 0
        flush_pending = True
        flip_pending = False
        flip = 0
        count = 0

        def window(index, component):
            return samples[index][component] if index >= 0 else 0

        for base in range(len(samples) - 2):
            event = events[base]
            kick = 0
            if event["correction_valid"]:
                counter.timing_integrator = signed(event["timing"] & 0xFFFFFFFF, 32)
                kick = signed(event["kick"] & 0xFFFFFFFF, 32)
                flush_pending |= bool(event["flush"])
                flip_pending |= bool(event.get("parity_flip", 0))
                discards = max(discards, event.get("slip", 0))
            _, mus = counter.step(self.config, kick)
            dropped = 0
            for mu in mus:
                value = [fixed_front.farrow(*(window(base + offset, component) for offset in (-1, 0, 1, 2)), mu)
                         for component in (0, 1)]
                if discards:
                    discards -= 1
                    dropped += 1
                    continue
                phase = len(interpolants) % 4
                tag = None
                if phase == 0:
                    if flip_pending:
                        flip ^= 1
                        flip_pending = False
                    tag = {"sample_index": base & 0xFFFF, "count": count & 0xFFFF,
                           "parity": (count + (self.parity_offset ^ flip)) & 1, "epoch": 0,
                           "flush": int(flush_pending)}
                    flush_pending = False
                    reports.append((count & 0xFFFF, base & 0xFFFF, 0))
                    count += 1
                interpolants.append((value[0], value[1], phase, tag))
            decided.append((len(mus), dropped))
        return interpolants, reports, decided


def slip_event(slip, flip=0, kick=0):
    return {"correction_valid": 1, "timing": 0, "kick": kick, "flush": 1, "parity_flip": flip, "slip": slip}


def counts_of(reference, samples, planned):
    """Interpolants decided per basepoint with the events planned so far."""
    events = [planned.get(index, quiet_event(index)) for index in range(len(samples))]
    return [decided for decided, _ in reference.run(samples, events)[2]]


@cocotb.test()
async def slip_drops_both_of_pair(dut):
    """Slips of 1 to 3 that start on a basepoint with two interpolants, or on the one before it, at 3.9
    samples per symbol, and slips of 2 and 3 on a basepoint whose kick gives it two interpolants at 8 samples
    per symbol, some on a basepoint without interpolants before it. Expected values come from cwmodel."""
    rng = random.Random(113)
    cases = []

    # name, slip, flip, and the start on the pair (0) or on the single basepoint before it (1)
    paired = (
        ("both of a pair", 2, 0, 0),
        ("both of a pair and the next", 3, 1, 0),
        ("first of a pair", 1, 0, 0),
        ("one before a pair and its first", 2, 1, 1),
        ("one before a pair and both", 3, 0, 1),
    )
    step = round(ONE * 4 / 3.9)
    reference = SlipReference(step, reciprocal_of(step), 1)
    samples = tone_samples(rng, 2400, 3.9)
    planned = {}
    counts = counts_of(reference, samples, planned)
    base = 40
    for name, slip, flip, before in paired * 3:
        pair = next(index for index in range(base, len(samples) - 40) if counts[index] == 2 and counts[index - 1] == 1)
        planned[pair - before] = slip_event(slip, flip)
        cases.append((name, pair - before, pair, slip))
        base = pair + 50
    cases_fast = list(cases)

    # At 8 samples per symbol the largest kick turns a basepoint with one interpolant into a pair
    step_slow = ONE // 2
    reference_slow = SlipReference(step_slow, reciprocal_of(step_slow), 0)
    samples_slow = tone_samples(rng, 2400, 8)
    planned_slow = {}
    cases_slow = []
    base = 40
    for name, slip, on_empty in (("kicked pair", 2, 0), ("kicked pair and the next", 3, 0),
                                 ("empty basepoint, then a kicked pair", 2, 1),
                                 ("empty basepoint, then a kicked pair and the next", 3, 1)) * 3:
        counts = counts_of(reference_slow, samples_slow, planned_slow)
        pair = next(index for index in range(base, len(samples_slow) - 40)
                    if counts[index] == 1 and counts[index - 1] == 0)
        if on_empty:
            planned_slow[pair - 1] = slip_event(slip)
            planned_slow[pair] = {"correction_valid": 1, "timing": 0, "kick": ONE - 1, "flush": 0}
        else:
            planned_slow[pair] = slip_event(slip, kick=ONE - 1)
        cases_slow.append((name, pair - on_empty, pair, slip))
        base = pair + 80

    for label, spacing, fields, data, plan, found, model_of in (
            ("3.9", 3.9, (step, reciprocal_of(step), 1), samples, planned, cases_fast, reference),
            ("8", 8, (step_slow, reciprocal_of(step_slow), 0), samples_slow, planned_slow, cases_slow,
             reference_slow)):
        # One clock for both runs, and a reset between them
        bench = Bench(dut, 114 + int(spacing))
        if label == "3.9":
            await bench.start()
        await bench.reset()
        events, _, takes, _ = await bench.run(data, lambda index: plan.get(index, quiet_event(index)),
                                              gaps([0, 1, 4]), fields)
        assert not takes
        interpolants, reports, decided = model_of.run(data, events)
        bench.check(interpolants, reports)

        # The bench's own model agrees with cwmodel, which also gives the interpolants left pending
        bench_model = InterpolatorModel(fields)
        assert bench_model.run(data, events, {}, {})[0] == interpolants
        pending = int(dut.interp_mf_pending.value)
        assert pending == sum(bench_model.tail_counts), f"{pending} pending, model {bench_model.tail_counts}"

        # Each slip reached the case it was placed for, and the symbol after its drops opened a trellis
        tags = [got for got in bench.interpolants if got["phase"] == 0]
        both = 0
        for name, start, pair, slip in found:
            assert decided[pair][0] == 2, f"{label}: {name} at {start}: basepoint {pair} has {decided[pair]}"
            wanted = min(2, slip - sum(decided[index][0] for index in range(start, pair)))
            assert decided[pair][1] == wanted, \
                f"{label}: {name} at {start}: basepoint {pair} dropped {decided[pair][1]}, expected {wanted}"
            both += decided[pair][1] == 2
            first = next(tag for tag in tags if tag["sample_index"] >= start)
            assert first["flush"], f"{label}: slip at {start}: symbol {first['count']} has no flush flag"
        assert [tag["count"] for tag in tags] == list(range(len(tags)))
        assert both >= 6, f"{label}: only {both} slips dropped both interpolants of a basepoint"
        dut._log.info("%s samples per symbol: %d slips, %d of them took both interpolants of a basepoint, %d "
                      "interpolants compared", label, len(found), both, len(interpolants))


@cocotb.test()
async def saturation_and_mu_clamp(dut):
    """Alternating full-scale samples overshoot the cubic, and a reciprocal 20 % too large makes
    mu clamp at 65535."""
    rng = random.Random(106)
    step = round(ONE * 4 / 4.2)
    fields = (step, min(round(reciprocal_of(step) * 1.2), 0xFFFF), 0)
    samples = [((2047, -2048) if index % 2 else (-2048, 2047)) for index in range(1500)]
    samples += random_samples(rng, 1500)
    _, model, _, _ = await run_case(dut, 6, samples, fields, gap_for=gaps([0, 2]))
    assert model.mu_clamps > 0 and model.saturations > 0, "no mu clamp or no saturation"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-stream, then a new stream whose first sample comes in the first cycle after
    the reset ends."""
    rng = random.Random(107)
    step = round(ONE * 4 / 4.4)
    fields = (step, reciprocal_of(step), 0)
    samples = tone_samples(rng, 1500, 4.4)
    bench = Bench(dut, 7)
    await bench.start()
    await bench.reset()
    events, switches, takes, sent = await bench.run(samples, quiet_event, gaps([0, 1]), fields,
                                                    reset_at=777)
    model = InterpolatorModel(fields)
    interpolants, reports = model.run(samples[:sent], events, switches, takes)
    bench.check(interpolants, reports, prefix=True)

    # Reset, released at a falling edge, and the first sample at the next rising edge
    dut.rst_n.value = 0
    dut.freq_interp_valid.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    second = Bench(dut, 8)
    samples = tone_samples(rng, 1500, 4.4)
    dut.rst_n.value = 1
    events, switches, takes, _ = await second.run(samples, quiet_event, gaps([0, 1]), fields,
                                                  start_now=True)
    model = InterpolatorModel(fields)
    interpolants, reports = model.run(samples, events, switches, takes)
    second.check(interpolants, reports)


# Pytest entry points

TESTCASES = [
    "four_samples_per_symbol_fast",
    "eight_samples_per_symbol_slow",
    "fractional_ratio",
    "loop_events",
    "epoch_apply",
    "parity_flip",
    "saturation_and_mu_clamp",
    "reset_in_traffic",
    "slips_four_samples_per_symbol",
    "slips_eight_samples_per_symbol",
    "slip_drops_both_of_pair",
]


# Cases that overlap slips, run with the checker's overlap assertion off
OVERLAPPING_SLIPS = ("slips_eight_samples_per_symbol",)


@pytest.fixture(scope="module")
def interp_build():
    build_dir = BUILD_ROOT / "test_interp"
    simulator = cw_runner.build("cw_interp_tb", build_dir, file_lists=["rtl/cw_interp.f"],
                                sources=[HARNESS])
    return simulator, build_dir


@pytest.mark.parametrize("testcase", TESTCASES)
def test_interp(interp_build, testcase):
    simulator, build_dir = interp_build
    cw_runner.run(simulator, "cw_interp_tb", Path(__file__).stem, testcase,
                  1000 + TESTCASES.index(testcase), build_dir,
                  results_xml=build_dir / f"results_{testcase}.xml",
                  plusargs=["+cw_slip_overlap"] if testcase in OVERLAPPING_SLIPS else [])
