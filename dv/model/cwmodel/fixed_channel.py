"""Bit-exact model of one channel, from released input samples to output bits."""

from dataclasses import dataclass, field

import numpy as np

from .fixed_common import (
    FEEDBACK_GAP,
    MODE_PCMFM,
    MODE_ARTM,
    PM_WIDTH,
    MAX_TAPS,
    TAP_WINDOW_MAX,
    SEQ_FREQ_ACQ,
    SEQ_LOCKED,
    SEQ_TRACK,
    SYMBOL_WIDTH,
    INDEX_WIDTH,
    artm_psp,
    as_config,
    as_sample_pairs,
    is_flushing_change,
    loop_delay,
    is_restart_change,
    wrap,
    wrap_signed,
)
from .fixed_detector import (
    CarrierPhase,
    LoopCorrection,
    OutputBit,
    Sequencer,
    SoqpskTrellis,
    Survivor,
    SyncLoops,
    mf_record,
    psp_gear,
    pulse_taps,
    turn_record,
    window_end,
)
from .fixed_artm import PREDECESSORS as ARTM_PREDECESSORS, ArtmTrellis
from .fixed_front import Agc, DcRemover, FrequencyAcquisition, InterpolatorCounter, farrow
from .fixed_pcmfm import PcmfmRegisters, PcmfmTrellis, pcmfm_predecessor
from .freq_disc import FrequencyDiscriminator, frequency_step, stage_runs, symbol_runs


# Trellis units, one per mode. step() takes the MF record of a symbol and its carrier turn R(m) and returns the
# decisions, margins, best state, C and e_t. bits() maps a traced state and its decision to the output bits of
# that symbol.


@dataclass
class TrellisStep:
    decisions: tuple
    margins: tuple
    best_state: int
    decision: int
    correlation: tuple
    timing_error: int
    metric_spread: int = None
    best_distance: int = 0
    psp_step: int = 0


class SoqpskUnit:
    def __init__(self):
        self.trellis = SoqpskTrellis()

    def flush(self):
        self.trellis = SoqpskTrellis()

    def step(self, record, config, tag, turn=0, gear=(0, 0)):
        y0, y1, _, y_el = turn_record(record, turn)
        return self.trellis.step(y0, y1, y_el, config.margin_shift)

    @staticmethod
    def predecessor(state, decision, parity=0):
        return SoqpskTrellis.predecessor(state, decision)

    @staticmethod
    def bits(state, decision):
        return (1 - decision,)


class PcmfmUnit:
    """Keeps its record delay lines from the channel start on, because a flush only restarts the trellis."""

    def __init__(self):
        self.trellis = PcmfmTrellis(None)
        self.fields = None

    def flush(self):
        self.trellis.flush()

    def step(self, record, config, tag, turn=0, gear=(0, 0)):
        fields = (tuple(config.pcmfm_feed_forward), tuple(tuple(z) for z in config.pcmfm_expected),
                  tuple(config.pcmfm_energy), config.pcmfm_phase_step)
        if fields != self.fields:
            self.fields = fields
            self.trellis.registers = PcmfmRegisters(np.array(fields[0], dtype=np.int64),
                                                    np.array(fields[1], dtype=np.int64),
                                                    np.array(fields[2], dtype=np.int64), fields[3])
        y, _, _, y_el = record
        # The records stay as they are and the turn goes to the state phases
        out = self.trellis.step(np.array([y], dtype=np.int64), np.array([y_el], dtype=np.int64),
                                config.margin_shift, turn >> 16)
        return TrellisStep(tuple(int(d) for d in out.decisions[0]), tuple(int(m) for m in out.margins[0]),
                           int(out.best_state[0]), int(out.decision[0]),
                           (int(out.correlation[0, 0]), int(out.correlation[0, 1])), int(out.timing_error[0]))

    @staticmethod
    def predecessor(state, decision, parity=0):
        return pcmfm_predecessor(state, decision)

    @staticmethod
    def bits(state, decision):
        return (state >> 1,)


class ArtmUnit:
    def __init__(self):
        self.trellis = ArtmTrellis(0)

    def flush(self):
        self.trellis.flush()

    def step(self, record, config, tag, turn=0, gear=(0, 0)):
        self.trellis.energy_gain = int(config.artm_energy_gain)
        enable = bool(config.artm_acq_enable)
        out = self.trellis.step(np.array([turn_record(record, turn)], dtype=np.int64), tag.parity,
                                config.margin_shift, enable, gear[0] if enable else 0, gear[1])
        metric = self.trellis.metric[0]
        relative = [wrap_signed(int(value) - int(metric[0]), PM_WIDTH) for value in metric]
        return TrellisStep(tuple(int(d) for d in out.decisions[0]), tuple(int(m) for m in out.margins[0]),
                           int(out.best_state[0]), int(out.decision[0]),
                           (int(out.correlation[0, 0]), int(out.correlation[0, 1])), int(out.timing_error[0]),
                           max(relative) - min(relative), int(out.best_distance[0]), int(out.psp_step[0]))

    @staticmethod
    def predecessor(state, decision, parity=0):
        return int(ARTM_PREDECESSORS[parity][state, decision])

    @staticmethod
    def bits(state, decision):
        # Gray mapping, u[1] first
        first = (state >> 1) & 1
        return (first, first ^ (state & 1))


@dataclass
class Epoch:
    """A configuration that starts at symbol `symbol`. coefficients is the RAM image when the epoch starts, which
    its pulses use, or None when the RAM has not changed."""

    symbol: int
    config: object
    coefficients: list = None


@dataclass
class SymbolTag:
    count: int
    sample_index: int
    parity: int
    epoch: int
    flush: int


@dataclass
class SampleEvent:
    symbol: int
    source: int = None
    correction: LoopCorrection = None
    epoch_config: object = None
    waiting: bool = False
    slip_kept: bool = False


class EventTooLate(RuntimeError):
    """A loop event is needed at its application index before its symbol record exists."""


@dataclass
class Trace:
    dc: list = field(default_factory=list)
    agc: list = field(default_factory=list)
    derotated: list = field(default_factory=list)
    nco_phase: list = field(default_factory=list)
    nco_frequency: list = field(default_factory=list)
    counter_step: list = field(default_factory=list)
    interpolants: list = field(default_factory=list)
    interpolant_basepoint: list = field(default_factory=list)
    interpolant_mu: list = field(default_factory=list)
    tags: list = field(default_factory=list)
    basepoints: list = field(default_factory=list)
    mf_records: list = field(default_factory=list)
    record_turn: list = field(default_factory=list)
    theta: list = field(default_factory=list)
    slope_ok: list = field(default_factory=list)
    cells: list = field(default_factory=list)
    estimate: list = field(default_factory=list)
    gears: list = field(default_factory=list)
    discarded: list = field(default_factory=list)
    decisions: list = field(default_factory=list)
    metric_spread: list = field(default_factory=list)
    states: list = field(default_factory=list)
    lock_metric: list = field(default_factory=list)
    discriminator: dict = field(default_factory=dict)
    events: list = field(default_factory=list)
    ebn0_reports: list = field(default_factory=list)
    application_index: dict = field(default_factory=dict)
    correction_index: dict = field(default_factory=dict)

    def array(self, name):
        return np.asarray(getattr(self, name))

    def derotated_complex(self):
        values = np.asarray(self.derotated, dtype=np.int64)
        return values[:, 0] + 1j * values[:, 1]

    def interpolants_complex(self):
        values = np.asarray(self.interpolants, dtype=np.int64)
        return values[:, 0] + 1j * values[:, 1]


@dataclass
class ChannelResult:
    bits: list
    trace: Trace
    samples: int
    symbols: int
    interpolants: int
    reacquisitions: int
    lock_losses: int
    input_saturations: int
    agc_saturations: int
    agc_gain: int
    agc_gain_in_use: int
    fll_frequency: int
    ebn0_log2: int
    state: int
    epoch_starts: list
    parity_flips: int = 0
    parity_offset: int = 0
    cell_entries: int = 0
    estimate: tuple = None

    @property
    def bit_values(self):
        return np.array([b.bit for b in self.bits], dtype=np.int8)

    @property
    def reliabilities(self):
        return np.array([b.reliability for b in self.bits], dtype=np.int8)

    @property
    def locked_flags(self):
        return np.array([b.locked for b in self.bits], dtype=np.int8)

    @property
    def discontinuities(self):
        return np.array([b.discontinuity for b in self.bits], dtype=np.int8)

    def first_locked_symbol(self):
        for symbol, state in enumerate(self.trace.states):
            if state == SEQ_LOCKED:
                return symbol
        return None

    def certain_bits(self):
        """Bits that every implementation must have handed out by the end of the input: the symbol whose
        record triggered them has an event that some released sample already carries."""
        count = 0
        applied = self.trace.correction_index
        for bit in self.bits:
            index = applied.get(bit.trigger)
            if index is None or index >= self.samples:
                break
            count += 1
        return count


class FixedChannel:
    """Runs sample by sample in release order. Loop events, sequencer changes and epoch switches ride on the
    sample at their application index, as in the meter."""

    def __init__(self, config, coefficients, epochs=(), trace=True, forced_plan=None):
        """forced_plan, a fixed_detector.CellPlan, takes the place of every decision of the ARTM-PSP estimate, so
        a run can start on a chosen cell."""
        config = as_config(config)
        self.epochs = sorted((Epoch(e.symbol, as_config(e.config), e.coefficients) for e in epochs),
                             key=lambda e: e.symbol)
        self.symbol_configs = [(0, config, list(coefficients), 0)]
        self.sample_config = config
        self.interp_config = config
        self.keep_trace = trace
        self.trace = Trace()

        self.dc = DcRemover()
        self.agc = Agc(config)
        self.freq = FrequencyAcquisition(config)
        self.counter = InterpolatorCounter()
        self.agc_subsample = False
        self.input_saturations = 0

        self.sample_count = 0
        self.window = [(0, 0)] * 4
        self.events = {}
        self.interp_events = {}
        self.pending_flush = False
        self.pending_flip = False
        self.flip = 0
        self.pending_epoch_config = None
        self.epoch_bit = 0
        self.xi = []
        self.xq = []
        self.basepoints = []
        self.tags = []
        self.symbol_epoch = []

        self.corrections = {}
        self.late_events = {}
        self.next_correction = 0
        self.next_record = 0
        self.trellis = None
        self.survivor = None
        self.pcmfm = PcmfmUnit()
        self.pulse_cache = {}
        self.loops = SyncLoops()
        self.carrier_phase = CarrierPhase()
        self.sequencer = Sequencer()
        self.sequencer.forced_plan = forced_plan
        self.discriminator = FrequencyDiscriminator()
        self.discriminator_run = False
        self.fll_run_recent = [True] * 4
        self.discriminator_values = {}
        self.estimate_stage = None
        self.estimate_run = False
        self.estimate_values = {}
        self.estimate_window = []
        self.pending_discards = 0
        self.bits = []
        self.epoch_starts = []

    # sample path

    def feed(self, samples):
        for x in as_sample_pairs(samples):
            self._sample(x)

    def _sample(self, x):
        j = self.sample_count
        trace = self.trace if self.keep_trace else None

        event = self.events.pop(j, None)
        fll_step = 0
        if event is not None:
            self._check_ready(event, j)
            self.interp_events[j] = event
            if event.epoch_config is not None:
                self.sample_config = event.epoch_config
            correction = event.correction
            if correction is not None:
                self.freq.phase_integrator = correction.phase_integrator
                self.freq.fll_enable = correction.fll_enable
                self.agc_subsample = correction.agc_subsample
                fll_step = correction.fll_step
        config = self.sample_config
        self.fll_run_recent[j % 4] = self.freq.fll_enable

        if -2048 in x or 2047 in x:
            self.input_saturations += 1
        dc = self.dc.process(x, config.dc_shift)
        switch = event is not None and event.epoch_config is not None
        gained = self.agc.process(j, dc, config, self.agc_subsample, switch)
        derotated, phase, frequency = self.freq.process(gained, config, fll_step)
        if trace is not None:
            trace.dc.append(dc)
            trace.agc.append(gained)
            trace.derotated.append(derotated)
            trace.nco_phase.append(phase)
            trace.nco_frequency.append(frequency)

        self.window.append(derotated)
        del self.window[0]
        self.sample_count = j + 1
        if j >= 2:
            self._basepoint(j - 2)

    def _basepoint(self, b):
        event = self.interp_events.pop(b, None)
        kick = 0
        if event is not None:
            self._check_ready(event, b)
            if event.epoch_config is not None:
                self.interp_config = event.epoch_config
            correction = event.correction
            if correction is not None:
                self.counter.timing_integrator = correction.timing_integrator
                kick = correction.timing_step
                if correction.flush:
                    self.pending_flush = True
                if correction.parity_flip:
                    self.pending_flip = True
                if correction.slip and event.slip_kept:
                    self.pending_discards = max(self.pending_discards, correction.slip)

        step, mus = self.counter.step(self.interp_config, kick)
        if self.keep_trace:
            self.trace.counter_step.append(step)
        if not mus:
            return
        a, c0, c1, c2 = self.window
        for mu in mus:
            value = (farrow(a[0], c0[0], c1[0], c2[0], mu), farrow(a[1], c0[1], c1[1], c2[1], mu))
            if self.pending_discards:
                self.pending_discards -= 1
                if self.keep_trace:
                    self.trace.discarded.append((b, mu))
                continue
            self._interpolant(b, mu, value)

    def _interpolant(self, b, mu, value):
        k = len(self.xi)
        self.xi.append(value[0])
        self.xq.append(value[1])
        if self.keep_trace:
            self.trace.interpolants.append(value)
            self.trace.interpolant_basepoint.append(b)
            self.trace.interpolant_mu.append(mu)

        if k % 4 == 0:
            self._symbol_strobe(k // 4, b)
            self._discriminator_symbol(k // 4, b)
        if self.estimate_run:
            self._estimate_interpolant(k, value)
        if self.discriminator_run:
            out = self.discriminator.interpolant(k, value)
            if out is not None:
                self.discriminator_values[out.symbol] = out
                if self.keep_trace:
                    self.trace.discriminator[out.symbol] = out
        self._records_ready(k)
        if k % 4 == 0:
            self._schedule(k // 4, b)

    def _discriminator_symbol(self, m, b):
        # basepoint b is decided at sample b + 2, so its flag is still in the ring
        epoch = self.symbol_epoch[m]
        start, config = self.symbol_configs[epoch][:2]
        runs = symbol_runs(config, self.fll_run_recent[b % 4])
        restart = m == start and m > 0 and is_restart_change(self.symbol_configs[epoch - 1][1], config)
        if runs and (not self.discriminator_run or restart):
            self.discriminator.clear()
        self.discriminator_run = runs

        # the ARTM-PSP timing and parity estimate runs under the same rule
        runs = artm_psp(config) and bool(self.fll_run_recent[b % 4])
        if runs and (not self.estimate_run or restart):
            if self.estimate_stage is None:
                from .artm_timing_estimate import ArtmTimingEstimate

                self.estimate_stage = ArtmTimingEstimate()
            self.estimate_stage.clear()
        self.estimate_run = runs
        self.estimate_window = []

    def _estimate_interpolant(self, k, value):
        self.estimate_window.append(tuple(value))
        if k % 4 != 3:
            return
        m = k // 4
        out = self.estimate_stage.interpolants(self.estimate_window, self.tags[m].parity)
        if out is not None:
            self.estimate_values[m - 1] = out[1]

    def _symbol_strobe(self, m, b):
        flush = m == 0
        if self.pending_flush:
            flush = True
            self.pending_flush = False
        if self.pending_flip:
            self.flip ^= 1
            self.pending_flip = False

        epoch_config = None
        index = len(self.symbol_configs) - 1
        if self.epochs and self.epochs[0].symbol <= m:
            epoch = self.epochs.pop(0)
            previous = self.symbol_configs[-1]
            coefficients = previous[2] if epoch.coefficients is None else list(epoch.coefficients)
            self.symbol_configs.append((m, epoch.config, coefficients, m))
            self.epoch_bit ^= 1
            self.epoch_starts.append(m)
            index += 1
            epoch_config = epoch.config
            if is_flushing_change(previous[1], epoch.config):
                flush = True
        self.pending_epoch_config = epoch_config

        config = self.symbol_configs[index][1]
        offset = config.parity_offset ^ self.flip
        tag = SymbolTag(wrap(m, SYMBOL_WIDTH), wrap(b, INDEX_WIDTH), (m + offset) & 1, self.epoch_bit, int(flush))
        self.tags.append(tag)
        self.basepoints.append(b)
        self.symbol_epoch.append(index)
        if self.keep_trace:
            self.trace.tags.append(tag)
            self.trace.basepoints.append(b)

    def _schedule(self, m, b):
        application = b + FEEDBACK_GAP
        self.trace.application_index[m] = application
        epoch_config = self.pending_epoch_config
        self.pending_epoch_config = None

        # The delay of the epoch of m picks the correction. Ones already applied are not repeated, and ones
        # passed over where the delay shrinks are dropped.
        source = m - loop_delay(self.symbol_configs[self.symbol_epoch[m]][1].mode)
        if source < self.next_correction:
            if epoch_config is not None:
                self.events[application] = SampleEvent(m, None, None, epoch_config)
            return
        for dropped in range(self.next_correction, source):
            self.corrections.pop(dropped, None)
            self.trace.correction_index[dropped] = application
        self.next_correction = source + 1
        self.trace.correction_index[source] = application

        correction = self.corrections.pop(source, None)
        if correction is not None:
            correction.symbol = m
        event = SampleEvent(m, source, correction, epoch_config, waiting=correction is None)
        # A slip is kept only when every symbol after its source up to m is ARTM (numerics, "Interpolator")
        event.slip_kept = all(self.symbol_configs[self.symbol_epoch[k]][1].mode == MODE_ARTM
                              for k in range(source + 1, m + 1))
        if event.waiting:
            self.late_events[source] = event
        self.events[application] = event

    def _check_ready(self, event, index):
        if event.waiting:
            raise EventTooLate(f"the loop event of symbol {event.symbol} applies at index {index}, before the "
                               f"record of symbol {event.source} is complete")

    # symbol path

    def _pulses(self, m):
        key = (self.symbol_epoch[m], self.tags[m].parity)
        taps = self.pulse_cache.get(key)
        if taps is None:
            _, config, coefficients, _ = self.symbol_configs[key[0]]
            taps = pulse_taps(coefficients, config, key[1])
            self.pulse_cache[key] = taps
        return taps

    def _record_length(self, m):
        length = window_end(self._pulses(m))
        config = self.symbol_configs[self.symbol_epoch[m]][1]
        if stage_runs(config):
            return max(length, 4)
        if artm_psp(config):
            return max(length, 8)
        return length

    def _records_ready(self, k):
        while self.next_record < len(self.tags):
            n = self.next_record
            if 4 * n + self._record_length(n) - 1 > k:
                break
            self._symbol(n)
            self.next_record += 1

    def _symbol(self, n):
        start, config, coefficients, _ = self.symbol_configs[self.symbol_epoch[n]]
        tag = self.tags[n]
        if n == start and n > 0:
            self.sequencer.restart_estimator()
            if is_restart_change(self.symbol_configs[self.symbol_epoch[n] - 1][1], config):
                self._enter_freq_acq(keep_timing=True)
                self.sequencer.restart()

        taps = self._pulses(n)
        if max(len(t) for _, t in taps) > MAX_TAPS or window_end(taps) > TAP_WINDOW_MAX:
            raise ValueError(f"tap count above {MAX_TAPS} or a window past interpolant {TAP_WINDOW_MAX}")
        record = mf_record(self.xi, self.xq, n, taps, config.mf_shift)

        # new trellis
        if tag.flush:
            if self.survivor is not None:
                self._hand_out(self.survivor.final(), n)
            self.trellis = self._trellis_unit(config.mode)
            self.trellis.flush()
            self.survivor = Survivor(n, config.traceback_depth, self.trellis.predecessor)

        turn = self.carrier_phase.turn()
        acs = self.trellis.step(record, config, tag, turn, self.carrier_phase.gear())
        state = self.sequencer.state
        locked = int(state == SEQ_LOCKED)
        self.survivor.store(acs.decisions, acs.margins, locked, acs.best_state, tag.parity)
        self._hand_out(self.survivor.block_end(), n)

        fll_step = 0
        disc = self.discriminator_values.pop(n, None)
        if state == SEQ_FREQ_ACQ and stage_runs(config) and disc is not None:
            fll_step = frequency_step(disc.value, config)
        energies = self.estimate_values.pop(n, None)

        # loops, then the sequencer
        psp_step = getattr(acs, "psp_step", 0)
        cell = self.sequencer.cell_index(config)
        phase_step, timing_step = self.loops.update(state, self.sequencer.time_in_state, acs.correlation,
                                                    acs.timing_error, config, psp_step, self.sequencer.passed,
                                                    self.sequencer.geared)
        outcome, lock_metric = self.sequencer.update(acs.correlation, config, getattr(acs, "best_distance", 0),
                                                     self.loops.timing_integrator, phase_step, psp_step, energies,
                                                     tag.parity)
        entered_freq_acq = self.sequencer.state == SEQ_FREQ_ACQ and state != SEQ_FREQ_ACQ
        entered_cell = outcome == "cell"
        if entered_freq_acq:
            self._enter_freq_acq()
        if entered_cell:
            self.loops.phase_integrator = 0
        gear = psp_gear(config, self.sequencer.state, self.sequencer.geared)
        theta = self.carrier_phase.update(state, phase_step, entered_freq_acq or entered_cell, gear)
        slip, flip = self.sequencer.entry if entered_cell else (0, 0)

        next_state = self.sequencer.state
        correction = LoopCorrection(
            symbol=None,
            source=n,
            phase_integrator=self.loops.phase_integrator,
            timing_integrator=self.loops.timing_integrator,
            timing_step=timing_step,
            fll_enable=next_state == SEQ_FREQ_ACQ,
            agc_subsample=next_state in (SEQ_TRACK, SEQ_LOCKED),
            flush=outcome is not None,
            parity_flip=outcome == "parity_flip" or bool(flip),
            fll_step=fll_step,
            slip=slip,
        )
        late = self.late_events.pop(n, None)
        if late is not None:
            correction.symbol = late.symbol
            late.correction = correction
            late.waiting = False
        elif n >= self.next_correction:
            self.corrections[n] = correction

        if self.keep_trace:
            trace = self.trace
            trace.mf_records.append(record)
            trace.record_turn.append(turn)
            trace.theta.append(theta)
            trace.slope_ok.append(self.sequencer.slope_ok)
            trace.cells.append(cell)
            trace.estimate.append(self.sequencer.estimate.status() if self.sequencer.estimate else None)
            trace.gears.append(gear)
            trace.decisions.append(acs)
            trace.metric_spread.append(getattr(acs, "metric_spread", None))
            trace.states.append(state)
            trace.lock_metric.append(lock_metric)
            trace.events.append(correction)

            # A window has just ended when the estimator's count is back at 0
            if self.sequencer.ebn0_count == 0:
                trace.ebn0_reports.append((n, self.sequencer.ebn0_log2))

    def _trellis_unit(self, mode):
        if mode == MODE_ARTM:
            return ArtmUnit()
        if mode == MODE_PCMFM:
            return self.pcmfm
        return SoqpskUnit()

    def _enter_freq_acq(self, keep_timing=False):
        self.loops.phase_integrator = 0
        self.carrier_phase.clear()
        if not keep_timing:
            self.loops.timing_integrator = 0

    def _hand_out(self, traced, trigger):
        for symbol, state, decision, margin, locked, first in traced:
            for index, bit in enumerate(self.trellis.bits(state, decision)):
                self.bits.append(OutputBit(bit=bit, reliability=margin, locked=locked,
                                           discontinuity=int(first and index == 0), symbol=symbol, state=state,
                                           trigger=trigger))

    def result(self):
        return ChannelResult(
            bits=list(self.bits),
            trace=self.trace,
            samples=self.sample_count,
            symbols=len(self.tags),
            interpolants=len(self.xi),
            reacquisitions=self.sequencer.reacquisitions,
            lock_losses=self.sequencer.lock_losses,
            input_saturations=self.input_saturations,
            agc_saturations=self.agc.saturations,
            agc_gain=self.agc.gain,
            agc_gain_in_use=self.agc.gain_in_use,
            fll_frequency=self.freq.fll_in_use,
            ebn0_log2=self.sequencer.ebn0_log2,
            state=self.sequencer.state,
            epoch_starts=list(self.epoch_starts),
            parity_flips=self.sequencer.parity_flips,
            cell_entries=self.sequencer.cell_entries,
            estimate=self.sequencer.estimate.status() if self.sequencer.estimate else None,
            parity_offset=(self.tags[-1].parity - len(self.tags) + 1) & 1 if self.tags else 0,
        )


def run_channel(samples, config, coefficients, epochs=(), trace=True, forced_plan=None):
    """Model one channel over the released samples."""
    channel = FixedChannel(config, coefficients, epochs, trace, forced_plan)
    channel.feed(samples)
    return channel.result()
