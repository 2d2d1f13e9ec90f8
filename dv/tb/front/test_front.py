"""Front-end testbench: cw_ingress, cw_agc and cw_freq_acq in a chain against front_model."""

import bisect
import math
import os
import random
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import cw_runner
from cw_runner import BUILD_ROOT, REPO_ROOT

# The bench model takes the AGC clamp from the channel model. The runner hands sys.path to the simulator as
# PYTHONPATH.
MODEL_DIR = REPO_ROOT / "dv" / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from front_model import (  # noqa: E402
    FEEDBACK_GAP,
    LOOP_DELAY,
    LOOP_DELAYS,
    MODE_ARTM,
    FrontConfig,
    LoopEvent,
    SampleEvent,
    run_front,
    saturate,
    to_signed,
    wrap,
)

FILE_LISTS = ["rtl/cw_ingress.f", "rtl/cw_agc.f", "rtl/cw_freq_acq.f"]
WRAPPER = "dv/tb/front/cw_front_tb.sv"
TOP = "cw_front_tb"

# Cycles from the meter release to ingress_agc_valid
INGRESS_LATENCY = 3
SAMPLE_SPACING = 5
INFLIGHT_MAX = 3
WATCHDOG_CYCLES = 4000

# Nonzero slips by what the meter must do with them
SLIP_CASES = (
    "kept",
    "kept across an ARTM epoch",
    "cleared outside ARTM",
    "cleared entering ARTM",
    "cleared across a short epoch",
)

CONFIG_PORTS = {
    "dc_shift": "cfg_dc_shift",
    "agc_enable": "cfg_agc_enable",
    "agc_gain_init": "cfg_agc_gain_init",
    "agc_gain_min": "cfg_agc_gain_min",
    "agc_gain_max": "cfg_agc_gain_max",
    "agc_reference": "cfg_agc_reference",
    "agc_window_log2": "cfg_agc_window_log2",
    "agc_attack_shift": "cfg_agc_attack_shift",
    "agc_decay_shift": "cfg_agc_decay_shift",
    "agc_track_subsample_log2": "cfg_agc_track_subsample_log2",
    "nco_frequency_init": "cfg_nco_frequency_init",
    "fll_shift": "cfg_fll_shift",
    "mode": "cfg_mode",
    "freq_disc_enable": "cfg_freq_disc_enable",
}


# Stimulus plan

@dataclass
class Timing:
    source_gap: tuple = (0, 6)
    taken_extra: tuple = (0, 2)
    report_early_probability: float = 0.5
    event_delay: tuple = (1, 40)
    late_event_probability: float = 0.0
    late_event_delay: tuple = (150, 700)
    room_low_probability: float = 0.0
    room_low_length: tuple = (1, 30)
    enable_low_probability: float = 0.0
    enable_low_length: tuple = (1, 40)


@dataclass
class Plan:
    samples: list
    basepoints: list
    loop_events: list
    epochs: dict
    initial_config: FrontConfig
    timing: Timing = field(default_factory=Timing)

    def expected_inputs(self):
        """Event and configuration in effect at every sample index, as the meter must attach them. Symbol m
        carries the event of m - L with L of its own epoch, each event once and in order, so a longer L leaves
        some symbols without one and a shorter L skips some. The slip of the event of m stays only when every
        symbol from m - L + 1 to m is ARTM."""
        count = len(self.samples)
        events = [SampleEvent() for _ in range(count)]
        symbol_at = {}
        self.sources = {}
        self.skipped = 0
        self.slip_cases = dict.fromkeys(SLIP_CASES, 0)
        mode = self.initial_config.mode
        modes = []
        next_source = 0
        for m, basepoint in enumerate(self.basepoints):
            if m in self.epochs:
                mode = self.epochs[m].mode
            modes.append(mode)
            application = basepoint + FEEDBACK_GAP
            if application >= count:
                continue
            source = m - LOOP_DELAYS[mode]
            correction = None
            if source >= next_source:
                correction = self.metered_event(source, m, modes)
                self.skipped += source - next_source
                self.sources[m] = source
                next_source = source + 1
            events[application] = SampleEvent(correction, m in self.epochs)
            symbol_at[application] = m
        configs = []
        config = self.initial_config
        for index in range(count):
            if events[index].epoch_switch:
                config = self.epochs[symbol_at[index]]
            configs.append(config)
        return events, configs, symbol_at

    def metered_event(self, source, m, modes):
        """Loop event of source as the meter attaches it to symbol m, with the slip cleared unless every
        symbol after the source up to m is ARTM, and the case counted."""
        loop_event = self.loop_events[source]
        between = range(source + 1, m + 1)
        kept = all(modes[k] == MODE_ARTM for k in between)
        if loop_event.slip:
            if kept:
                across = any(k in self.epochs for k in range(source + 2, m + 1))
                case = "kept across an ARTM epoch" if across else "kept"
            elif modes[m] != MODE_ARTM:
                case = "cleared outside ARTM"
            elif modes[source] == MODE_ARTM:
                case = "cleared across a short epoch"
            else:
                case = "cleared entering ARTM"
            self.slip_cases[case] += 1
        return loop_event if kept else replace(loop_event, slip=0)


def make_basepoints(rng, count, spacing=(2, 9)):
    basepoints = [rng.randint(0, 4)]
    while basepoints[-1] < count + 16:
        basepoints.append(basepoints[-1] + rng.randint(*spacing))
    return basepoints


def make_loop_events(rng, symbols, frequency_range=1 << 22, fll=None, subsample=None,
                     extreme_probability=0.0, disc_step=None, slips=False):
    events = []
    for n in range(symbols):
        frequency = rng.randint(-frequency_range, frequency_range)
        if rng.random() < extreme_probability:
            frequency = rng.choice([-(1 << 31), (1 << 31) - 1])
        fll_step = disc_step(n) if disc_step else 0
        slip = rng.randint(0, 3) if slips else 0
        events.append(
            LoopEvent(
                count=wrap(n, 16),
                nco_frequency=frequency,
                counter_step=rng.getrandbits(32),
                counter_kick=rng.getrandbits(32),
                fll_step=fll_step,
                fll_enable=fll(n) if fll else rng.random() < 0.5,
                agc_subsample=subsample(n) if subsample else rng.random() < 0.5,
                flush=rng.random() < 0.1,
                parity_flip=rng.random() < 0.05,
                slip=slip,
            )
        )
    return events


def quantize(value):
    return saturate(int(round(value)), 12)


def make_samples(rng, count, amplitude=600.0, frequency=0.0, noise=30.0, dc=(0.0, 0.0),
                 full_scale_probability=0.0):
    """Complex tone plus noise and offset, with an amplitude that may change over time."""
    samples = []
    phase = rng.random()
    for index in range(count):
        level = amplitude(index) if callable(amplitude) else amplitude
        angle = 2 * math.pi * (phase + frequency * index)
        i = dc[0] + level * math.cos(angle) + rng.gauss(0, noise)
        q = dc[1] + level * math.sin(angle) + rng.gauss(0, noise)
        sample = (quantize(i), quantize(q))
        if rng.random() < full_scale_probability:
            sample = (rng.choice([-2048, 2047, sample[0]]), rng.choice([-2048, 2047, sample[1]]))
        samples.append(sample)
    return samples


def random_config(rng, **overrides):
    window_log2 = rng.choice([0, 1, 2, 3, 4, 5, 6, 8, 11])
    gain_min = rng.randint(0, 3000)
    # Now and then a maximum below the minimum, where the maximum wins
    gain_max = rng.randint(0, gain_min) if rng.random() < 0.1 else rng.randint(gain_min, 65535)
    config = FrontConfig(
        dc_shift=rng.choice([0, 0, 1, 3, 6, 10, 15]),
        agc_enable=rng.random() < 0.7,
        agc_gain_init=rng.randint(1000, 9000),
        agc_gain_min=gain_min,
        agc_gain_max=gain_max,
        agc_reference=rng.choice([rng.randint(1 << 16, 1 << 20), (1 << 24) - 1, 0]),
        agc_window_log2=window_log2,
        agc_attack_shift=rng.randint(0, 31),
        agc_decay_shift=rng.randint(0, 31),
        agc_track_subsample_log2=rng.randint(0, 7),
        nco_frequency_init=rng.randint(-(1 << 26), 1 << 26),
        fll_shift=rng.choice([0, 4, 10, 12, 14, 16, 18, 20, 31]),
    )
    return replace(config, **overrides)


def make_epochs(rng, basepoints, count, every, config_factory, length=None):
    """New configurations at symbols at least four apart, so the pending set is stable until every unit
    has switched. Each epoch lasts every to 2 * every symbols, or length(config) if given."""
    assert every >= 4
    epochs = {}
    m = rng.randint(every // 2, every)
    while m < len(basepoints) and basepoints[m] + FEEDBACK_GAP < count:
        config = config_factory(m)
        epochs[m] = config
        symbols = length(config) if length else rng.randint(every, 2 * every)
        assert symbols >= 4
        m += symbols
    return epochs


# Packed cw_sample_event_t, first member in the top bits

def pack_feedback(event):
    value = 1 if event.correction is not None else 0
    correction = event.correction or LoopEvent(count=0, fll_enable=False)
    for field_value, width in (
        (correction.count, 16),
        (correction.nco_frequency, 32),
        (correction.counter_step, 32),
        (correction.counter_kick, 32),
        (correction.fll_step, 32),
        (int(correction.fll_enable), 1),
        (int(correction.agc_subsample), 1),
        (int(correction.flush), 1),
        (int(correction.parity_flip), 1),
        (correction.slip, 2),
    ):
        value = (value << width) | wrap(field_value, width)
    return (value << 1) | int(event.epoch_switch)


# Testbench

def read(signal):
    return int(signal.value)


def read_signed(signal, bits):
    return to_signed(int(signal.value), bits)


@dataclass
class SessionStats:
    samples: int = 0
    cycles: int = 0
    stall_pulses: int = 0
    release_cycles: list = field(default_factory=list)
    gains: list = field(default_factory=list)
    fll_frequencies: list = field(default_factory=list)
    outputs: list = field(default_factory=list)
    event_hold_cycles: int = 0
    credit_hold_cycles: int = 0
    room_hold_cycles: int = 0
    refused_cycles: int = 0
    pending_beat: tuple = None


class FrontBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.written = {}
        self.errors = []

    def drive(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def drive_config(self, config):
        for name, port in CONFIG_PORTS.items():
            self.drive(port, wrap(int(getattr(config, name)), 32))

    def fail(self, message):
        self.errors.append(message)
        raise AssertionError(message)

    def idle_inputs(self):
        for name in ("s_axis_tvalid", "interp_ingress_taken", "symbol_valid", "event_valid"):
            self.drive(name, 0)
        self.drive("mf_ingress_room", 1)
        self.drive("ctrl_ingress_enable", 1)

    async def reset(self, config, cycles=3, hold_source=False):
        """Reset the chain. A source that holds its beat keeps TVALID high throughout."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.drive("rst_n", 0)
        self.idle_inputs()
        if hold_source:
            self.drive("s_axis_tvalid", 1)
        self.drive_config(config)
        for _ in range(cycles):
            await ReadOnly()
            if read(dut.s_axis_tready):
                self.fail("s_axis_tready is high during reset")
            await FallingEdge(dut.clk)
        self.drive("rst_n", 1)

    async def run_session(self, plan, probe_holds=False, stop_after_cycles=None, pending_beat=None):
        """Reset, stream the plan through the chain and check every output. With stop_after_cycles the
        session ends in mid-traffic, and a beat still waiting is handed back so that the next session
        can present it through the reset as its own first sample."""
        dut = self.dut
        rng = self.rng
        timing = plan.timing
        count = len(plan.samples)
        events, configs, symbol_at = plan.expected_inputs()
        expected = run_front(plan.samples, events, configs)
        feedback_words = [pack_feedback(event) for event in events]
        trigger_symbol = {basepoint + 2: m for m, basepoint in enumerate(plan.basepoints)}
        stats = SessionStats()

        # Source state
        next_beat = 0
        beat_valid = False
        gap = 0
        beat_word = 0
        if pending_beat is not None:
            beat_word, sample = pending_beat
            assert plan.samples[0] == sample
            beat_valid = True

        await self.reset(plan.initial_config, hold_source=beat_valid)

        # Fake interpolator and loops
        taken_at = {}
        report_at = {}
        event_at = {}
        last_taken_time = 0
        last_event_time = 0
        taken_cycles = []
        report_cycle = {}
        event_cycle = {}

        # Room and enable
        room_low_left = 0
        enable_low_left = 0
        room_low_cycles = set()
        refused = {}

        ingress_count = agc_count = freq_count = 0
        ingress_feedback = {}
        last_release = None
        last_progress = 0
        cycle = 0
        ready = 0

        while freq_count < count:
            await FallingEdge(dut.clk)
            cycle += 1

            # Source with random gaps, holding the beat until it is taken
            if not beat_valid and next_beat < count:
                if gap > 0:
                    gap -= 1
                else:
                    i, q = plan.samples[next_beat]
                    junk = rng.getrandbits(4)
                    beat_word = (junk << 28) | (wrap(q, 12) << 16) | (rng.getrandbits(4) << 12) | wrap(i, 12)
                    beat_valid = True
            self.drive("s_axis_tvalid", int(beat_valid))
            if beat_valid:
                self.drive("s_axis_tdata", beat_word)

            # Taken pulses and symbol reports
            if cycle in taken_at:
                self.drive("interp_ingress_taken", 1)
                taken_cycles.append(cycle)
            else:
                self.drive("interp_ingress_taken", 0)
            if cycle in report_at:
                m = report_at.pop(cycle)
                self.drive("symbol_valid", 1)
                self.drive("symbol_count", wrap(m, 16))
                self.drive("symbol_basepoint", wrap(plan.basepoints[m], 16))
                self.drive("symbol_epoch_start", int(m in plan.epochs))
                report_cycle[m] = cycle
                if m in plan.epochs:
                    self.drive_config(plan.epochs[m])
                if rng.random() < timing.late_event_probability:
                    delay = rng.randint(*timing.late_event_delay)
                else:
                    delay = rng.randint(*timing.event_delay)
                if m < len(plan.loop_events):
                    when = max(cycle + delay, last_event_time + 1)
                    event_at[when] = m
                    last_event_time = when
            else:
                self.drive("symbol_valid", 0)

            # Loop events, in symbol order
            if cycle in event_at:
                n = event_at.pop(cycle)
                loop_event = plan.loop_events[n]
                self.drive("event_valid", 1)
                self.drive("event_count", loop_event.count)
                self.drive("event_nco_frequency", wrap(loop_event.nco_frequency, 32))
                self.drive("event_counter_step", loop_event.counter_step)
                self.drive("event_counter_kick", loop_event.counter_kick)
                self.drive("event_fll_step", wrap(loop_event.fll_step, 32))
                self.drive("event_fll_enable", int(loop_event.fll_enable))
                self.drive("event_agc_subsample", int(loop_event.agc_subsample))
                self.drive("event_flush", int(loop_event.flush))
                self.drive("event_parity_flip", int(loop_event.parity_flip))
                self.drive("event_slip", loop_event.slip)
                event_cycle[n] = cycle
            else:
                self.drive("event_valid", 0)

            # Symbol-stage room and the power-state enable
            if room_low_left == 0 and rng.random() < timing.room_low_probability:
                room_low_left = rng.randint(*timing.room_low_length)
            if room_low_left:
                room_low_left -= 1
                room_low_cycles.add(cycle)
            self.drive("mf_ingress_room", 0 if cycle in room_low_cycles else 1)
            if enable_low_left == 0 and rng.random() < timing.enable_low_probability:
                enable_low_left = rng.randint(*timing.enable_low_length)
            enable = 1
            if enable_low_left:
                enable_low_left -= 1
                enable = 0
            self.drive("ctrl_ingress_enable", enable)

            await ReadOnly()

            # Input handshake
            ready = read(dut.s_axis_tready)
            if not enable and ready:
                self.fail(f"cycle {cycle}: s_axis_tready high while ctrl_ingress_enable is low")
            if beat_valid and not ready and enable:
                refused[cycle] = True
                stats.refused_cycles += 1
            if beat_valid and ready:
                next_beat += 1
                beat_valid = False
                gap = rng.randint(*timing.source_gap)

            if read(dut.input_stall):
                stats.stall_pulses += 1
                if not refused.get(cycle - 1):
                    self.fail(f"cycle {cycle}: stall pulse without a refused beat in the cycle before")

            if probe_holds:
                ingress = dut.u_ingress
                if read(ingress.fifo_count_q):
                    if read(ingress.meter_event_missing):
                        stats.event_hold_cycles += 1
                    if not read(ingress.meter_credit):
                        stats.credit_hold_cycles += 1
                    if not read(ingress.mf_ingress_room):
                        stats.room_hold_cycles += 1

            # Ingress output and the meter rules at its release cycle
            if read(dut.ingress_valid):
                j = ingress_count
                ingress_count += 1
                release = cycle - INGRESS_LATENCY
                stats.release_cycles.append(release)
                self.check_equal(f"ingress index {j}", read(dut.ingress_index), wrap(j, 16))
                sample = (read_signed(dut.ingress_sample_i, 12), read_signed(dut.ingress_sample_q, 12))
                self.check_equal(f"ingress sample {j}", sample, expected[j].dc)
                self.check_equal(f"input saturation {j}", read(dut.input_saturation),
                                 int(expected[j].input_saturated))
                feedback = read(dut.ingress_feedback)
                expected_slip = events[j].correction.slip if events[j].correction else 0
                self.check_equal(f"ingress slip {j}", (feedback >> 1) & 3, expected_slip)
                self.check_equal(f"ingress feedback {j}", feedback, feedback_words[j])
                ingress_feedback[j] = feedback
                if last_release is not None and release - last_release < SAMPLE_SPACING:
                    self.fail(f"sample {j} released {release - last_release} cycles after the previous one")
                last_release = release
                if release in room_low_cycles:
                    self.fail(f"sample {j} released while mf_ingress_room was low")
                taken_by_release = bisect.bisect_right(taken_cycles, release)
                if taken_by_release < j - (INFLIGHT_MAX - 1):
                    self.fail(f"sample {j} released with {j - taken_by_release} samples in flight")
                if j in symbol_at:
                    m = symbol_at[j]
                    if report_cycle.get(m, release) >= release:
                        self.fail(f"sample {j} released before the report of symbol {m}")
                    source = plan.sources.get(m)
                    if source is not None and event_cycle.get(source, release) >= release:
                        self.fail(f"sample {j} released before the loop event of symbol {source}")

            if read(dut.agc_valid):
                j = agc_count
                agc_count += 1
                self.check_equal(f"agc index {j}", read(dut.agc_index), wrap(j, 16))
                sample = (read_signed(dut.agc_sample_i, 12), read_signed(dut.agc_sample_q, 12))
                self.check_equal(f"agc sample {j}", sample, expected[j].agc)
                self.check_equal(f"agc saturation {j}", read(dut.agc_output_saturation),
                                 int(expected[j].agc_saturated))
                self.check_equal(f"agc feedback {j}", read(dut.agc_feedback), ingress_feedback[j])
                gain = read(dut.agc_gain)
                self.check_equal(f"agc gain {j}", gain, expected[j].gain)
                stats.gains.append(gain)

            if read(dut.freq_valid):
                j = freq_count
                freq_count += 1
                last_progress = cycle
                self.check_equal(f"freq index {j}", read(dut.freq_index), wrap(j, 16))
                sample = (read_signed(dut.freq_sample_i, 12), read_signed(dut.freq_sample_q, 12))
                self.check_equal(f"derotated sample {j}", sample, expected[j].freq)
                self.check_equal(f"freq feedback {j}", read(dut.freq_feedback), ingress_feedback[j])
                self.check_event_fields(j, events[j])
                fll_frequency = read_signed(dut.fll_frequency, 32)
                self.check_equal(f"FLL frequency at {j}", fll_frequency, expected[j].fll_frequency)
                stats.fll_frequencies.append(fll_frequency)
                stats.outputs.append(sample)

                # The fake interpolator takes the sample and reports a basepoint two samples back
                extra = rng.randint(*timing.taken_extra)
                taken_time = max(cycle + 1 + extra, last_taken_time + 1)
                taken_at[taken_time] = j
                if j in trigger_symbol:
                    earliest = max(cycle + 1, last_taken_time + 1)
                    if rng.random() < timing.report_early_probability:
                        report_at[rng.randint(earliest, taken_time)] = trigger_symbol[j]
                    else:
                        report_at[taken_time] = trigger_symbol[j]
                last_taken_time = taken_time

            if cycle - last_progress > WATCHDOG_CYCLES:
                self.fail(f"no derotated sample for {WATCHDOG_CYCLES} cycles after sample {freq_count}")
            if stop_after_cycles is not None and cycle >= stop_after_cycles:
                break

        stats.samples = freq_count
        stats.cycles = cycle
        if beat_valid:
            stats.pending_beat = (beat_word, plan.samples[next_beat])
        return stats

    def check_equal(self, what, actual, expected):
        if actual != expected:
            self.fail(f"{what}: got {actual}, expected {expected}")

    def check_event_fields(self, j, event):
        dut = self.dut
        valid = event.correction is not None
        self.check_equal(f"correction_valid {j}", read(dut.freq_correction_valid), int(valid))
        self.check_equal(f"epoch_switch {j}", read(dut.freq_epoch_switch), int(event.epoch_switch))
        if valid:
            correction = event.correction
            self.check_equal(f"event count {j}", read(dut.freq_event_count), correction.count)
            self.check_equal(f"event frequency {j}", read_signed(dut.freq_event_nco_frequency, 32),
                             correction.nco_frequency)
            self.check_equal(f"event counter step {j}", read(dut.freq_event_counter_step),
                             correction.counter_step)
            self.check_equal(f"event counter kick {j}", read(dut.freq_event_counter_kick),
                             correction.counter_kick)
            self.check_equal(f"event flags {j}",
                             (read(dut.freq_event_fll_enable), read(dut.freq_event_agc_subsample),
                              read(dut.freq_event_flush), read(dut.freq_event_parity_flip)),
                             (int(correction.fll_enable), int(correction.agc_subsample), int(correction.flush),
                              int(correction.parity_flip)))
            self.check_equal(f"event slip {j}", read(dut.freq_event_slip), correction.slip)


async def start_bench(dut, seed):
    Clock(dut.clk, 2, unit="ns").start()
    bench = FrontBench(dut, seed + int(os.environ.get("CW_FRONT_SEED_OFFSET", "0")))
    bench.idle_inputs()
    bench.drive("rst_n", 0)
    bench.drive_config(FrontConfig())
    await FallingEdge(dut.clk)
    return bench


def report(dut, name, stats):
    dut._log.info(
        f"{name}: {stats.samples} samples in {stats.cycles} cycles, {stats.stall_pulses} stall pulses, "
        f"holds (event {stats.event_hold_cycles}, credit {stats.credit_hold_cycles}, "
        f"room {stats.room_hold_cycles} cycles)"
    )


# Tests

@cocotb.test()
async def front_dc_removal(dut):
    """DC remover on and off across epochs, on an input with a large offset."""
    bench = await start_bench(dut, 101)
    rng = bench.rng
    count = 3000
    samples = make_samples(rng, count, amplitude=400.0, frequency=0.01, dc=(700.0, -900.0),
                           full_scale_probability=0.01)
    basepoints = make_basepoints(rng, count)
    shifts = iter([4, 0, 7, 2, 0, 5, 11, 1] * 10)

    def dc_config(m):
        return FrontConfig(dc_shift=next(shifts), fll_shift=18)

    epochs = make_epochs(rng, basepoints, count, 60, dc_config)
    plan = Plan(samples, basepoints, make_loop_events(rng, len(basepoints), fll=lambda n: False),
                epochs, FrontConfig(dc_shift=3, fll_shift=18))
    stats = await bench.run_session(plan)
    report(dut, "dc removal", stats)

    # With the remover on, the offset is gone by the end of each epoch
    events, configs, _ = plan.expected_inputs()
    expected = run_front(plan.samples, events, configs)
    settled = [index for index in range(count) if configs[index].dc_shift in (2, 3, 4)
               and all(configs[index - back] == configs[index] for back in range(1, 200) if index >= back)
               and index >= 200]
    assert settled, "no settled epoch with the remover on"
    mean_i = sum(expected[index].dc[0] for index in settled) / len(settled)
    assert abs(mean_i) < 150, f"DC left after removal: {mean_i}"
    assert any(config.dc_shift == 0 for config in configs), "bypass never exercised"


@cocotb.test()
async def front_agc(dut):
    """AGC attack, decay, both clamps, subsampling, window sizes and enable changes across epochs."""
    bench = await start_bench(dut, 202)
    rng = bench.rng
    count = 4000

    def amplitude(index):
        return [60.0, 900.0, 200.0, 1800.0, 30.0][(index // 500) % 5]

    samples = make_samples(rng, count, amplitude=amplitude, frequency=0.003, noise=5.0,
                           full_scale_probability=0.002)
    basepoints = make_basepoints(rng, count)
    windows = [0, 1, 2, 3, 4, 6, 2, 5]
    epoch_numbers = iter(range(1, 1000))

    def agc_config(m):
        epoch = next(epoch_numbers)
        window_log2 = windows[epoch % len(windows)]
        return FrontConfig(
            agc_enable=epoch % 4 != 2,
            agc_gain_init=rng.randint(2000, 6000),
            agc_gain_min=1500,
            agc_gain_max=30000,
            agc_reference=250000,
            agc_window_log2=window_log2,
            agc_attack_shift=rng.randint(2, 6),
            agc_decay_shift=rng.randint(3, 8),
            agc_track_subsample_log2=rng.randint(0, 7),
            fll_shift=20,
        )

    epochs = make_epochs(rng, basepoints, count, 12, agc_config)
    loop_events = make_loop_events(rng, len(basepoints), fll=lambda n: False,
                                   subsample=lambda n: (n // 40) % 2 == 1)
    initial = FrontConfig(agc_enable=True, agc_gain_init=4096, agc_gain_min=1500, agc_gain_max=30000,
                          agc_reference=250000, agc_window_log2=3, agc_attack_shift=3, agc_decay_shift=5,
                          agc_track_subsample_log2=2, fll_shift=20)
    plan = Plan(samples, basepoints, loop_events, epochs, initial)
    stats = await bench.run_session(plan)
    report(dut, "agc", stats)

    events, configs, _ = plan.expected_inputs()
    gains = stats.gains
    assert any(g == 30000 for g in gains), "upper gain clamp never reached"
    assert any(g == 1500 for g in gains), "lower gain clamp never reached"
    rises = sum(1 for a, b in zip(gains, gains[1:]) if b > a)
    falls = sum(1 for a, b in zip(gains, gains[1:]) if b < a)
    assert rises > 20 and falls > 20, f"gain rose {rises} and fell {falls} times"
    assert any(not config.agc_enable for config in configs), "disabled AGC never exercised"
    assert any(event.correction and event.correction.agc_subsample for event in events)


@cocotb.test()
async def front_agc_crossed_limits(dut):
    """With agc_gain_min above agc_gain_max the maximum wins, also for a gain sum below both."""
    bench = await start_bench(dut, 252)
    rng = bench.rng
    count = 400
    samples = [(1000, 0)] * count
    basepoints = make_basepoints(rng, count)
    config = FrontConfig(agc_enable=True, agc_gain_init=4096, agc_gain_min=5000, agc_gain_max=3000,
                         agc_reference=0, agc_window_log2=0, agc_attack_shift=0, agc_decay_shift=0,
                         fll_shift=20)
    plan = Plan(samples, basepoints, make_loop_events(rng, len(basepoints), fll=lambda n: False), {}, config)
    stats = await bench.run_session(plan)
    report(dut, "agc crossed limits", stats)

    # Every window ends on its own sample, and its error of -10^6 drives the sum far below both limits
    settled = stats.gains[10:]
    assert settled and all(gain == 3000 for gain in settled), f"gains after the first windows {set(settled)}"


@cocotb.test()
async def front_fll_tone(dut):
    """The FLL pulls a tone with a carrier offset to zero, then holds its value once frozen."""
    bench = await start_bench(dut, 303)
    rng = bench.rng
    count = 3000
    offset = 0.004
    samples = make_samples(rng, count, amplitude=900.0, frequency=offset, noise=20.0)
    basepoints = make_basepoints(rng, count, spacing=(4, 8))
    freeze_symbol = len([b for b in basepoints if b < 2200])
    loop_events = [
        LoopEvent(count=wrap(n, 16), fll_enable=n < freeze_symbol - LOOP_DELAY)
        for n in range(len(basepoints))
    ]
    initial = FrontConfig(fll_shift=13, nco_frequency_init=0)
    plan = Plan(samples, basepoints, loop_events, {}, initial)
    stats = await bench.run_session(plan)
    report(dut, "fll tone", stats)

    target = offset * (1 << 32)
    settled = stats.fll_frequencies[2000]
    assert abs(settled - target) < 0.03 * target, f"FLL at {settled}, tone at {target:.0f}"
    assert stats.fll_frequencies[-1] == stats.fll_frequencies[2300], "FLL moved while frozen"
    tail = stats.outputs[1500:2000]
    rotation = sum(
        math.atan2(b[1], b[0]) - math.atan2(a[1], a[0]) for a, b in zip(tail, tail[1:])
        if abs(math.atan2(b[1], b[0]) - math.atan2(a[1], a[0])) < 1.0
    ) / len(tail)
    assert abs(rotation) < 0.01, f"derotated tone still turns by {rotation} rad per sample"


@cocotb.test()
async def front_phase_integrators(dut):
    """Phase-loop integrators from events, including saturating frequency words."""
    bench = await start_bench(dut, 404)
    rng = bench.rng
    count = 2500
    samples = make_samples(rng, count, amplitude=1000.0, frequency=0.0, noise=3.0)
    basepoints = make_basepoints(rng, count)
    loop_events = make_loop_events(rng, len(basepoints), frequency_range=1 << 30, extreme_probability=0.05)
    initial = FrontConfig(fll_shift=14, nco_frequency_init=(1 << 31) - 5)
    epochs = make_epochs(rng, basepoints, count, 50,
                         lambda m: FrontConfig(fll_shift=rng.randint(8, 24),
                                               nco_frequency_init=rng.getrandbits(31)))
    plan = Plan(samples, basepoints, loop_events, epochs, initial)
    stats = await bench.run_session(plan)
    report(dut, "phase integrators", stats)


@cocotb.test()
async def front_disc_steps(dut):
    """Discriminator steps from events beside the cross-product FLL, which is off in the epochs that run the
    discriminator, with steps that drive F_fll into saturation, and slips in every event."""
    bench = await start_bench(dut, 454)
    rng = bench.rng
    count = 3000
    samples = make_samples(rng, count, amplitude=800.0, frequency=0.003, noise=30.0)
    basepoints = make_basepoints(rng, count, spacing=(2, 8))

    def disc_step(n):
        if rng.random() < 0.03:
            return rng.choice([-(1 << 31), (1 << 31) - 1])
        return rng.choice([0, rng.randint(-(1 << 24), 1 << 24)])

    loop_events = make_loop_events(rng, len(basepoints), frequency_range=1 << 20, disc_step=disc_step,
                                   slips=True)

    def epoch_config(m):
        return random_config(rng, mode=rng.randint(0, 3), freq_disc_enable=rng.random() < 0.6,
                             fll_shift=rng.choice([4, 10, 14, 16]))

    epochs = make_epochs(rng, basepoints, count, 20, epoch_config)
    initial = random_config(rng, mode=0, freq_disc_enable=True, fll_shift=10,
                            nco_frequency_init=(1 << 31) - 1000)
    plan = Plan(samples, basepoints, loop_events, epochs, initial)
    stats = await bench.run_session(plan)
    report(dut, "discriminator steps", stats)
    extremes = sum(1 for value in stats.fll_frequencies if value in (-(1 << 31), (1 << 31) - 1))
    dut._log.info(f"{extremes} samples with F_fll at a limit")
    assert extremes > 0, "F_fll never saturated"


@cocotb.test()
async def front_meter_holds(dut):
    """Late loop events, slow taken pulses, no room and bursty input make the meter hold."""
    bench = await start_bench(dut, 505)
    rng = bench.rng
    count = 2500
    samples = make_samples(rng, count, amplitude=700.0, frequency=-0.002)
    basepoints = make_basepoints(rng, count, spacing=(2, 6))
    timing = Timing(
        source_gap=(0, 3),
        taken_extra=(0, 12),
        event_delay=(1, 60),
        late_event_probability=0.05,
        room_low_probability=0.01,
        room_low_length=(1, 60),
    )
    plan = Plan(samples, basepoints, make_loop_events(rng, len(basepoints)), {},
                random_config(rng), timing)
    stats = await bench.run_session(plan, probe_holds=True)
    report(dut, "meter holds", stats)
    assert stats.event_hold_cycles > 0, "the meter never waited for a loop event"
    assert stats.credit_hold_cycles > 0, "the in-flight bound never held a sample"
    assert stats.room_hold_cycles > 0, "mf_ingress_room never held a sample"
    assert stats.stall_pulses > 0, "no input stall was reported"


@cocotb.test()
async def front_throughput(dut):
    """Back-to-back input is released exactly every five cycles, without a stall, even with the taken
    pulse as late as it can be."""
    bench = await start_bench(dut, 606)
    rng = bench.rng
    count = 1500
    samples = make_samples(rng, count)
    basepoints = make_basepoints(rng, count, spacing=(2, 4))
    # Release j at R, derotated sample at R + 11, taken at R + 15, which is the release cycle of j + 3
    timing = Timing(source_gap=(0, 0), taken_extra=(3, 3), event_delay=(1, 4))
    plan = Plan(samples, basepoints, make_loop_events(rng, len(basepoints)), {},
                random_config(rng), timing)
    stats = await bench.run_session(plan)
    report(dut, "throughput", stats)
    steps = [b - a for a, b in zip(stats.release_cycles[20:], stats.release_cycles[21:])]
    assert set(steps) == {SAMPLE_SPACING}, f"release steps {sorted(set(steps))}"
    assert stats.refused_cycles > 0, "the source was never refused"
    assert stats.stall_pulses == 0, "stall reported without a credit hold"


@cocotb.test()
async def front_reset_and_enable(dut):
    """Ready drops with the enable, and a reset in mid-traffic restarts the chain from index 0."""
    bench = await start_bench(dut, 707)
    rng = bench.rng
    count = 1200
    pending_beat = None
    for session in range(3):
        samples = make_samples(rng, count, dc=(rng.uniform(-300, 300), 0.0))
        if pending_beat is not None:
            samples[0] = pending_beat[1]
        basepoints = make_basepoints(rng, count)
        timing = Timing(source_gap=(0, 4), enable_low_probability=0.02, enable_low_length=(1, 50))
        plan = Plan(samples, basepoints, make_loop_events(rng, len(basepoints)),
                    make_epochs(rng, basepoints, count, 30, lambda m: random_config(rng)),
                    random_config(rng), timing)
        # The first two sessions are cut in mid-traffic, the source keeping its beat through the reset
        stop = rng.randint(2000, 4000) if session < 2 else None
        stats = await bench.run_session(plan, stop_after_cycles=stop, pending_beat=pending_beat)
        report(dut, f"reset session {session}", stats)
        assert stats.samples > 100
        pending_beat = stats.pending_beat


@cocotb.test()
async def front_random(dut):
    """Everything random: configurations, modes and so loop delays, epochs, events with slips, gaps, holds and
    full-scale input. ARTM epochs often follow each other, and epochs of other modes are often shorter than
    the ARTM loop delay, so slips are kept across an ARTM epoch and cleared across a short one."""
    bench = await start_bench(dut, 808)
    rng = bench.rng
    skipped = 0
    slip_cases = dict.fromkeys(SLIP_CASES, 0)
    for session in range(2):
        count = 3000
        samples = make_samples(rng, count, amplitude=lambda index: 100 + 900 * (index // 700 % 3),
                               frequency=rng.uniform(-0.01, 0.01), noise=40.0,
                               dc=(rng.uniform(-200, 200), rng.uniform(-200, 200)),
                               full_scale_probability=0.01)
        basepoints = make_basepoints(rng, count, spacing=(2, 9))
        timing = Timing(
            source_gap=(0, 8),
            taken_extra=(0, 6),
            event_delay=(1, 80),
            late_event_probability=0.02,
            room_low_probability=0.005,
            enable_low_probability=0.002,
        )
        initial = random_config(rng, mode=rng.randint(0, 3))
        modes = [initial.mode]

        def epoch_config(m):
            artm = rng.random() < (0.4 if modes[-1] == MODE_ARTM else 0.6)
            modes.append(MODE_ARTM if artm else rng.randint(0, 2))
            return random_config(rng, mode=modes[-1])

        def epoch_length(config):
            if config.mode != MODE_ARTM and rng.random() < 0.5:
                return rng.randint(4, LOOP_DELAYS[MODE_ARTM] - 1)
            return rng.randint(8, 16)

        plan = Plan(samples, basepoints,
                    make_loop_events(rng, len(basepoints), frequency_range=1 << 26,
                                     extreme_probability=0.01, slips=True),
                    make_epochs(rng, basepoints, count, 8, epoch_config, epoch_length),
                    initial, timing)
        stats = await bench.run_session(plan)
        report(dut, f"random session {session}", stats)
        skipped += plan.skipped
        for case, number in plan.slip_cases.items():
            slip_cases[case] += number
    dut._log.info(f"{skipped} loop events skipped where an epoch shortened the loop delay")
    dut._log.info("nonzero slips " + ", ".join(f"{case} {number}" for case, number in slip_cases.items()))
    assert skipped > 0, "no epoch shortened the loop delay"
    missed = [case for case, number in slip_cases.items() if number == 0]
    assert not missed, f"no nonzero slip {', '.join(missed)}"


@cocotb.test()
async def front_index_wrap(dut):
    """The 16-bit sample index wraps, with AGC windows, FLL tags and application indices across it."""
    bench = await start_bench(dut, 909)
    rng = bench.rng
    count = 66500
    samples = make_samples(rng, count, amplitude=lambda index: 300 + 600 * (index // 4000 % 2),
                           frequency=0.002, noise=20.0)
    basepoints = make_basepoints(rng, count, spacing=(4, 8))
    timing = Timing(source_gap=(0, 1), taken_extra=(0, 1), event_delay=(1, 10))
    windows = iter([15, 2, 7, 0, 12] * 100)
    epochs = make_epochs(rng, basepoints, count, 2500,
                         lambda m: replace(random_config(rng, agc_enable=True, agc_gain_min=500,
                                                         agc_gain_max=30000, agc_reference=300000,
                                                         fll_shift=15),
                                           agc_window_log2=next(windows)))
    initial = random_config(rng, agc_enable=True, agc_window_log2=4, agc_gain_min=500, agc_gain_max=30000,
                            agc_reference=300000, fll_shift=15)
    plan = Plan(samples, basepoints, make_loop_events(rng, len(basepoints)), epochs, initial, timing)
    stats = await bench.run_session(plan)
    report(dut, "index wrap", stats)
    assert stats.samples == count


# Pytest entry point

def file_list_sources():
    sources = []
    for file_list in FILE_LISTS:
        for line in (REPO_ROOT / file_list).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("//") and line not in sources:
                sources.append(line)
    return [REPO_ROOT / source for source in sources] + [REPO_ROOT / WRAPPER]


def test_front():
    build_dir = BUILD_ROOT / "front" / "sim"
    cw_runner.build_and_run(TOP, build_dir, Path(__file__).stem, None, 4242,
                            sources=file_list_sources(), expected_count=11)
