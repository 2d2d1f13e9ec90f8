"""Symbol-rate units of the fixed-point channel: MF bank, SOQPSK trellis, loops, sequencer, survivor."""

from dataclasses import dataclass

from .fixed_common import (
    ARTM_SLOTS,
    ARTM_TAPS_MAX,
    BLOCK_LENGTH,
    CLASS_FLOOR,
    DWELL_MAX,
    FREQ_ERROR_SHIFT,
    FREQ_ERROR_WIDTH,
    FREQ_OPERAND_SHIFT,
    MARGIN_MAX,
    MAX_TAPS,
    MODE_ARTM,
    MODE_SLOTS,
    PHASE_SLOPE_LOG2,
    PHASE_WIDTH,
    PM_WIDTH,
    ARTM_CELLS,
    ARTM_EST_SUM_WIDTH,
    PSP_DWELL_EXTENSION,
    PSP_RATE_MAX,
    PSP_SLOPE_LOG2,
    PSP_SLOPE_SUM_WIDTH,
    SEQ_FREQ_ACQ,
    SEQ_LOCKED,
    SEQ_PHASE_ACQ,
    SEQ_TRACK,
    THETA_DELAY,
    THETA_WIDTH,
    artm_psp,
    loop_delay,
    nco_cos_sin,
    rsh,
    sat,
    unpack_slot,
    wrap,
    wrap_signed,
)

ARTM_EST_PHASES = 4
ARTM_EST_SUM_MAX = (1 << ARTM_EST_SUM_WIDTH) - 1
INV_SQRT2 = 23170
QUARTER_TURN = 1 << 14
LOCK_DISTANCE_MAX = (1 << 20) - 1
ARTM_LOCKED_SHIFT = 1


# Matched-filter bank


def pulse_taps(image, config, parity=0):
    """(window start, taps) of y[0], y[1], y[2] and y_el, each cut to its tap count."""
    if config.mode == MODE_ARTM:
        slots = ARTM_SLOTS[parity]
        limit = ARTM_TAPS_MAX
    else:
        slots = MODE_SLOTS[config.mode]
        limit = MAX_TAPS
    pulses = []
    for slot, count, start in zip(slots, config.tap_count, config.tap_start):
        taps = [] if slot is None or count == 0 else unpack_slot(image, slot)[:min(count, limit)]
        pulses.append((start, taps))
    return pulses


def window_end(pulses):
    """Interpolants after the on-time one that a record needs, at least one."""
    return max([1] + [start + len(taps) for start, taps in pulses if taps])


def correlate(xi, xq, base, taps, shift):
    si = 0
    sq = 0
    for i, c in enumerate(taps):
        si += xi[base + i] * c
        sq += xq[base + i] * c
    return (sat(rsh(si, shift), 16), sat(rsh(sq, shift), 16))


def mf_record(xi, xq, symbol, pulses, shift):
    return tuple(correlate(xi, xq, 4 * symbol + start, taps, shift) for start, taps in pulses)


# Symbol-domain carrier phase


def turn_record(record, turn):
    """Every pulse of a record times exp(-j R), R in 2^-32 turn. R = 0 is not exact, because the table has a
    half-step offset, and it is applied all the same."""
    cos, sin = nco_cos_sin(turn)
    return tuple((sat(rsh(yi * cos + yq * sin, 14), 16), sat(rsh(yq * cos - yi * sin, 14), 16))
                 for yi, yq in record)


class CarrierPhase:
    """Theta(n) after each finished symbol, and the turn R(m) = Theta(m - 3) of the next record. The gear of
    per-survivor phase travels with Theta."""

    def __init__(self):
        self.value = 0
        self.history = [0] * THETA_DELAY
        self.gears = [(0, 0)] * THETA_DELAY

    def turn(self):
        return self.history[0]

    def gear(self):
        return self.gears[0]

    def clear(self):
        self.value = 0

    def update(self, state, step, entered_freq_acq, gear=(0, 0)):
        """entered_freq_acq also stands for the entry of an ARTM-PSP cell, which clears Theta(n) as well."""
        if entered_freq_acq:
            self.value = 0
        elif state != SEQ_FREQ_ACQ:
            self.value = wrap(self.value + step, THETA_WIDTH)
        self.history = self.history[1:] + [self.value]
        self.gears = self.gears[1:] + [(int(gear[0]), int(gear[1]))]
        return self.value


# Branch metrics


def hypotheses(y0, y1):
    """H(alpha) for alpha = -1, 0, +1 as (H_i, H_q)."""
    ki = rsh(y1[0] * INV_SQRT2, 15)
    kq = rsh(y1[1] * INV_SQRT2, 15)
    return (
        (-y0[1] + ki - kq, y0[0] + ki + kq),
        (y0[0] + ki, y0[1] + kq),
        (y0[1] + ki + kq, -y0[0] + kq - ki),
    )


def derotate_quarter(theta, value):
    """exp(-j theta) * value for theta a multiple of a quarter turn."""
    quadrant = (theta >> 14) & 3
    re, im = value
    if quadrant == 0:
        return (re, im)
    if quadrant == 1:
        return (im, -re)
    if quadrant == 2:
        return (-re, -im)
    return (-im, re)


def beta0_conj_times(alpha, value):
    re, im = value
    if alpha < 0:
        return (-im, re)
    if alpha == 0:
        return (re, im)
    return (im, -re)


def beats(a, b):
    return wrap_signed(a - b, PM_WIDTH) > 0


@dataclass
class AcsResult:
    decisions: tuple
    margins: tuple
    best_state: int
    decision: int
    alpha: int
    theta: int
    correlation: tuple
    timing_error: int


class SoqpskTrellis:
    """Sign-state trellis with per-survivor phase, run once for each class. State 2k + S is sign state S of
    class k."""

    # (predecessor, alpha) of candidates 0 and 1 per ending sign state
    CANDIDATES = (((0, 1), (1, 0)), ((1, -1), (0, 0)))
    STATES = 4

    def __init__(self):
        self.metric = [0] * self.STATES
        self.theta = [0, QUARTER_TURN, QUARTER_TURN, 0]
        self.best_metric = 0

    def step(self, y0, y1, y_el, margin_shift):
        table = hypotheses(y0, y1)
        theta = self.theta

        # A class that falls behind is held at the floor, so it can take over after a quarter turn of the carrier
        floor = wrap(self.best_metric - CLASS_FLOOR, PM_WIDTH)
        metric = [m if wrap_signed(m - floor, PM_WIDTH) >= 0 else floor for m in self.metric]

        new_metric = [0] * self.STATES
        new_theta = [0] * self.STATES
        decisions = [0] * self.STATES
        margins = [0] * self.STATES
        for state in range(self.STATES):
            base = state & 2
            sums = []
            for start, alpha in self.CANDIDATES[state & 1]:
                z = derotate_quarter(theta[base + start], table[alpha + 1])[0]
                sums.append(wrap(metric[base + start] + z, PM_WIDTH))
            winner = 1 if beats(sums[1], sums[0]) else 0
            start, alpha = self.CANDIDATES[state & 1][winner]
            new_metric[state] = sums[winner]
            new_theta[state] = wrap(theta[base + start] + alpha * QUARTER_TURN, PHASE_WIDTH)
            decisions[state] = winner
            margins[state] = min(MARGIN_MAX, wrap(sums[winner] - sums[1 - winner], PM_WIDTH) >> margin_shift)

        best = 0
        for state in range(1, self.STATES):
            if beats(new_metric[state], new_metric[best]):
                best = state

        # zero-delay decision
        start, alpha = self.CANDIDATES[best & 1][decisions[best]]
        phase = theta[(best & 2) + start]
        correlation = derotate_quarter(phase, table[alpha + 1])
        timing_error = derotate_quarter(phase, beta0_conj_times(alpha, y_el))[0]

        self.metric = new_metric
        self.theta = new_theta
        self.best_metric = new_metric[best]
        return AcsResult(tuple(decisions), tuple(margins), best, decisions[best], alpha, phase, correlation,
                         timing_error)

    @classmethod
    def predecessor(cls, state, decision):
        return (state & 2) | cls.CANDIDATES[state & 1][decision][0]


# Loops and sequencer


def psp_gear(config, next_state, geared):
    """(psp_on, psp_rate) of record n + 3 from the state of symbol n + 1 and the gear after symbol n."""
    if not (artm_psp(config) and next_state == SEQ_PHASE_ACQ):
        return 0, 0
    return 1, min(PSP_RATE_MAX, config.psp_shift + (config.psp_gear_shift if geared else 0))


@dataclass
class CellPlan:
    """Slips and flips of the four window phases, best first, from the estimate at the end of FREQ_ACQ."""

    slips: tuple
    flips: tuple
    decision: object

    def entry(self, cell):
        """(slip, flip) of the event that enters a cell, relative to the cell before it."""
        s, f = self.slips, self.flips
        if cell == 0:
            return s[0], f[0]
        if cell == 3:
            return (s[0] - s[2]) % 4, f[0] ^ f[2] ^ 1 ^ int(s[0] < s[2])
        return (s[cell] - s[cell - 1]) % 4, f[cell] ^ f[cell - 1] ^ int(s[cell] < s[cell - 1])

    def status(self):
        """ARTM_EST_RESULT fields: slip, flip, runner-up slip and flip, third slip and flip."""
        return (self.slips[0], self.flips[0], self.slips[1], self.flips[1], self.slips[2], self.flips[2])


def decide_cells(sums):
    """The estimate's decision: the window phases in order of |D_p|, the lowest phase first on a tie."""
    # imported here because the estimate module also holds its study, which imports the channel
    from . import artm_timing_estimate

    decision = artm_timing_estimate.decide(sums)
    differences = decision.differences
    order = sorted(range(ARTM_EST_PHASES), key=lambda p: (-abs(differences[p]), p))
    slips = tuple((p + artm_timing_estimate.ARTM_EST_SLIP_OFFSET) % ARTM_EST_PHASES for p in order[:3])
    flips = tuple(artm_timing_estimate.flip_of(differences[p]) for p in order[:3])
    return CellPlan(slips, flips, decision)


def loop_gain(error, mantissa, shift):
    return sat(((error * mantissa) << 16) >> shift, 32)


@dataclass
class LoopCorrection:
    """Computed from symbol n, applied with the event of symbol n + L, or dropped where L shrinks."""

    symbol: int
    source: int
    phase_integrator: int
    timing_integrator: int
    timing_step: int
    fll_enable: bool
    agc_subsample: bool
    flush: bool
    parity_flip: bool = False
    fll_step: int = 0
    slip: int = 0


def frequency_error(correlation, previous):
    """Phase turn from the previous decided correlation to this one, folded into +-45 degrees."""
    ai, aq = (c >> FREQ_OPERAND_SHIFT for c in correlation)
    bi, bq = (c >> FREQ_OPERAND_SHIFT for c in previous)
    cross = aq * bi - ai * bq
    dot = ai * bi + aq * bq

    # A decision slip turns C by a quarter turn, which must not count as frequency
    if abs(cross) <= abs(dot):
        folded = cross if dot >= 0 else -cross
    else:
        folded = -dot if cross >= 0 else dot
    return sat(rsh(folded, FREQ_ERROR_SHIFT), FREQ_ERROR_WIDTH)


class SyncLoops:
    def __init__(self):
        self.phase_integrator = 0
        self.timing_integrator = 0
        self.previous_correlation = (0, 0)

    def update(self, state, time_in_state, correlation, timing_error, config, psp_step=0, passed=True,
               geared=False):
        """One symbol. In ARTM-PSP psp_step is the best state's fine-phase step, and passed and geared the cell
        flags as they stand before the symbol."""
        tracking = state in (SEQ_TRACK, SEQ_LOCKED)
        correlation_q = correlation[1]
        previous = self.previous_correlation
        self.previous_correlation = tuple(correlation)
        phase_step = 0
        psp = artm_psp(config)

        # frequency aid
        if state == SEQ_PHASE_ACQ and time_in_state < config.freq_aid_dwell and not psp:
            aid = loop_gain(frequency_error(correlation, previous), config.phase_kf_acq_mant,
                            config.phase_kf_acq_shift)
            self.phase_integrator = sat(self.phase_integrator + aid, 32)

        # In ARTM-PSP acquisition the best state's fine-phase step drives the integrator alone
        if psp and state == SEQ_PHASE_ACQ:
            shift = min(31, config.phase_kf_acq_shift + (config.psp_gear_shift if geared else 0))
            step = loop_gain(psp_step, config.phase_kf_acq_mant, shift)
            self.phase_integrator = sat(self.phase_integrator + step, 32)
        elif state != SEQ_FREQ_ACQ:
            if tracking:
                kp = (config.phase_kp_trk_mant, config.phase_kp_trk_shift)
                ki = (config.phase_ki_trk_mant, config.phase_ki_trk_shift)
            else:
                kp = (config.phase_kp_acq_mant, config.phase_kp_acq_shift)
                ki = (config.phase_ki_acq_mant, config.phase_ki_acq_shift)
            phase_step = loop_gain(correlation_q, *kp)
            self.phase_integrator = sat(self.phase_integrator + loop_gain(correlation_q, *ki), 32)

        # The ARTM-PSP timing loop waits for a cell that has passed
        if psp and (state == SEQ_FREQ_ACQ or (state == SEQ_PHASE_ACQ and not passed)):
            return phase_step, 0
        if tracking:
            kp = (config.timing_kp_trk_mant, config.timing_kp_trk_shift)
            ki = (config.timing_ki_trk_mant, config.timing_ki_trk_shift)
        else:
            kp = (config.timing_kp_acq_mant, config.timing_kp_acq_shift)
            ki = (config.timing_ki_acq_mant, config.timing_ki_acq_shift)
        timing_step = loop_gain(timing_error, *kp)
        self.timing_integrator = sat(self.timing_integrator + loop_gain(timing_error, *ki), 32)
        return phase_step, timing_step


class Sequencer:
    def __init__(self):
        self.state = SEQ_FREQ_ACQ
        self.time_in_state = 0
        self.lock_i = 0
        self.lock_q = 0
        self.reacquisitions = 0
        self.lock_losses = 0
        self.retried = False
        self.parity_flips = 0
        self.slope_sum = 0
        self.slope_count = 0
        self.slope_ok = False
        self.passed = False
        self.cell = 0
        self.geared = False
        self.estimate_sums = [[0, 0] for _ in range(ARTM_EST_PHASES)]
        self.estimate = None
        self.forced_plan = None
        self.cell_entries = 0
        self.ebn0_sum = 0
        self.ebn0_square_sum = 0
        self.ebn0_count = 0
        self.ebn0_log2 = 0

    def restart(self):
        self.state = SEQ_FREQ_ACQ
        self.time_in_state = 0
        self.lock_i = 0
        self.lock_q = 0
        self.retried = False
        self.slope_sum = 0
        self.slope_count = 0
        self.slope_ok = False
        self.passed = False
        self.cell = 0
        self.geared = False

    def restart_estimator(self):
        self.ebn0_sum = 0
        self.ebn0_square_sum = 0
        self.ebn0_count = 0

    def update(self, correlation, config, distance=0, timing_integrator=0, phase_step=0, psp_step=0, energies=None,
               parity=0):
        """One symbol. Returns 'reacquire', 'loss', 'parity_flip' or None. distance is the ACS margin of the
        best state, which replaces |C_i| in ARTM, timing_integrator is I_timing after this symbol's update, and
        phase_step is its proportional phase step P(n). In ARTM-PSP psp_step is the fine-phase step of the loop
        input, energies the estimate's e_p(n) (None when it has none) and parity the tag parity, and the outcome
        can also be 'cell' (the entry of the next cell, with self.entry holding its slip and flip)."""
        ci, cq = abs(correlation[0]), abs(correlation[1])
        if config.mode == MODE_ARTM:
            ci = min(distance, LOCK_DISTANCE_MAX)
        shift = config.lock_shift
        if config.mode == MODE_ARTM and self.state == SEQ_LOCKED:
            shift += ARTM_LOCKED_SHIFT
        self.lock_i = self.lock_i + ((ci - self.lock_i) >> shift)
        self.lock_q = self.lock_q + ((cq - self.lock_q) >> shift)
        margin = self.lock_i - self.lock_q
        self._estimate(correlation[0], config)
        if artm_psp(config):
            return self._update_psp(config, margin, timing_integrator, psp_step, energies, parity), margin

        state = self.state
        dwell = self.time_in_state + 1
        timing_off = config.timing_limit != 0 and abs(timing_integrator) > config.timing_limit

        # slope window of PHASE_ACQ, none until the aid's integrator steps have reached the NCO
        if state == SEQ_PHASE_ACQ:
            if self.time_in_state < config.freq_aid_dwell + loop_delay(config.mode):
                self.slope_sum = 0
                self.slope_count = 0
                self.slope_ok = False
            elif self.slope_count == (1 << PHASE_SLOPE_LOG2) - 1:
                self.slope_ok = abs(self.slope_sum + phase_step) <= config.phase_slope_limit
                self.slope_sum = 0
                self.slope_count = 0
            else:
                self.slope_sum += phase_step
                self.slope_count += 1
        slope_held = config.phase_slope_limit == 0 or self.slope_ok
        locking = margin > config.lock_on_threshold
        # a lock held back by the slope rule gets two more windows
        phase_dwell = config.phase_dwell + (2 << PHASE_SLOPE_LOG2 if locking else 0)

        next_state = state
        outcome = None
        if state == SEQ_FREQ_ACQ:
            if dwell >= config.freq_dwell:
                next_state = SEQ_PHASE_ACQ
        elif state == SEQ_PHASE_ACQ:
            if locking and dwell > config.freq_aid_dwell and slope_held:
                next_state = SEQ_TRACK
            elif dwell >= phase_dwell and config.mode == MODE_ARTM and not self.retried:
                outcome = "parity_flip"
            elif dwell >= phase_dwell:
                next_state = SEQ_FREQ_ACQ
                outcome = "reacquire"
        elif state == SEQ_TRACK:
            if margin < config.lock_off_threshold or timing_off:
                next_state = SEQ_FREQ_ACQ
                outcome = "loss"
            elif dwell >= config.track_dwell:
                next_state = SEQ_LOCKED
        elif state == SEQ_LOCKED:
            if margin < config.lock_off_threshold or timing_off:
                next_state = SEQ_FREQ_ACQ
                outcome = "loss"

        if next_state == SEQ_PHASE_ACQ and (state != SEQ_PHASE_ACQ or outcome == "parity_flip"):
            self.slope_sum = 0
            self.slope_count = 0
            self.slope_ok = False
        if next_state != state:
            self.state = next_state
            self.time_in_state = 0
            self.retried = False
        elif outcome == "parity_flip":
            self.time_in_state = 0
            self.retried = True
            self.parity_flips += 1
        else:
            self.time_in_state = min(dwell, DWELL_MAX)

        if outcome == "loss":
            self.lock_losses += 1
        elif outcome == "reacquire":
            self.reacquisitions += 1
        if outcome:
            self.lock_i = 0
            self.lock_q = 0
        return outcome, margin

    # ARTM-PSP: timing and parity estimate in FREQ_ACQ, cells in PHASE_ACQ

    def _update_psp(self, config, margin, timing_integrator, psp_step, energies, parity):
        state = self.state
        t = self.time_in_state
        dwell = t + 1
        timing_off = config.timing_limit != 0 and abs(timing_integrator) > config.timing_limit
        locking = margin > config.lock_on_threshold
        self.entry = None
        outcome = None
        next_state = state

        if state == SEQ_FREQ_ACQ:
            self._accumulate(config, t, energies, parity)
            if dwell >= config.freq_dwell:
                self.estimate = self.forced_plan or decide_cells(self.estimate_sums)
                self._enter_cell(0)
                return "cell"
        elif state == SEQ_PHASE_ACQ:
            self._slope_psp(config, psp_step, margin > config.lock_on_threshold)
            if not self.passed and (margin > config.cell_threshold or dwell >= config.cell_dwell):
                if margin > config.cell_threshold:
                    self.passed = True
                elif self.cell < ARTM_CELLS - 1:
                    self._enter_cell(self.cell + 1)
                    return "cell"
                else:
                    next_state = SEQ_FREQ_ACQ
                    outcome = "reacquire"
            elif self.passed and locking and self.slope_ok:
                next_state = SEQ_TRACK
            elif self.passed and dwell >= config.phase_dwell + (PSP_DWELL_EXTENSION if locking else 0):
                next_state = SEQ_FREQ_ACQ
                outcome = "reacquire"
        elif state in (SEQ_TRACK, SEQ_LOCKED):
            if margin < config.lock_off_threshold or timing_off:
                next_state = SEQ_FREQ_ACQ
                outcome = "loss"
            elif state == SEQ_TRACK and dwell >= config.track_dwell:
                next_state = SEQ_LOCKED

        if next_state != state:
            self.state = next_state
            self.time_in_state = 0
            self.passed = False
            self.cell = 0
            self._clear_slope()
        else:
            self.time_in_state = min(dwell, DWELL_MAX)
        if outcome == "loss":
            self.lock_losses += 1
        elif outcome == "reacquire":
            self.reacquisitions += 1
        if outcome:
            self.lock_i = 0
            self.lock_q = 0
        return outcome

    def _accumulate(self, config, t, energies, parity):
        length = 1 << config.artm_est_length_log2
        first = max(0, config.freq_dwell - length)
        if t == 0 or t == first:
            self.estimate_sums = [[0, 0] for _ in range(ARTM_EST_PHASES)]
        if t >= first and energies is not None:
            for p, value in enumerate(energies):
                self.estimate_sums[p][parity] = min(self.estimate_sums[p][parity] + value, ARTM_EST_SUM_MAX)

    def _enter_cell(self, cell):
        slip, flip = self.estimate.entry(cell)
        self.entry = (slip, flip)
        self.state = SEQ_PHASE_ACQ
        self.cell = cell
        self.time_in_state = 0
        self.passed = False
        self.lock_i = 0
        self.lock_q = 0
        self.cell_entries += 1
        self._clear_slope()

    def _clear_slope(self):
        self.slope_sum = 0
        self.slope_count = 0
        self.slope_ok = False
        self.geared = False

    def _slope_psp(self, config, psp_step, locking):
        """Fast-gear window, then slow-gear windows, each passing only while M is above lock_on_threshold.
        psp_step is the loop input's fine-phase step."""
        if not self.passed or self.time_in_state < config.psp_gear_time:
            self._clear_slope()
            return
        if self.slope_count < (1 << PSP_SLOPE_LOG2) - 1:
            self.slope_sum = wrap_signed(self.slope_sum + psp_step, PSP_SLOPE_SUM_WIDTH)
            self.slope_count += 1
            return
        held = abs(self.slope_sum + psp_step) <= config.phase_slope_limit and locking
        if self.geared:
            self.slope_ok = held
        else:
            self.geared = held
        self.slope_sum = 0
        self.slope_count = 0

    def cell_index(self, config):
        return self.cell if artm_psp(config) and self.state == SEQ_PHASE_ACQ else 0

    def _estimate(self, correlation_i, config):
        self.ebn0_sum += abs(correlation_i)
        self.ebn0_square_sum += correlation_i * correlation_i
        self.ebn0_count += 1
        k = config.ebn0_window_log2
        if self.ebn0_count < (1 << k):
            return
        mean = self.ebn0_sum >> k
        variance = max(0, (self.ebn0_square_sum >> k) - mean * mean)
        self.ebn0_log2 = octave_eighths(mean * mean) - octave_eighths(variance)
        self.ebn0_sum = 0
        self.ebn0_square_sum = 0
        self.ebn0_count = 0


def octave_eighths(x):
    if x <= 0:
        return 0
    top = x.bit_length() - 1
    below = (x << 3 >> top) & 7 if top < 3 else (x >> (top - 3)) & 7
    return 8 * top + below


# Survivor memory


@dataclass
class OutputBit:
    bit: int
    reliability: int
    locked: int
    discontinuity: int
    symbol: int
    state: int
    trigger: int


class Survivor:
    """Decisions of one trellis, block traceback and the final traceback at a flush."""

    def __init__(self, first_symbol, depth, predecessor=None):
        self.first_symbol = first_symbol
        self.depth = depth
        self.predecessor = predecessor or (lambda state, decision, parity=0: SoqpskTrellis.predecessor(state, decision))
        self.decisions = []
        self.margins = []
        self.locked = []
        self.best = []
        self.parities = []
        self.handed_out = 0

    def store(self, decisions, margins, locked, best, parity=0):
        self.decisions.append(decisions)
        self.margins.append(margins)
        self.locked.append(locked)
        self.best.append(best)
        self.parities.append(parity)

    def block_end(self):
        """Traced symbols handed out after the newest stored symbol, oldest first."""
        r = len(self.decisions) - 1
        if r % BLOCK_LENGTH != BLOCK_LENGTH - 1 or r < self.depth + BLOCK_LENGTH - 1:
            return []
        return self._trace(r, r - self.depth)

    def final(self):
        r = len(self.decisions) - 1
        if r < self.handed_out:
            return []
        return self._trace(r, r)

    def _trace(self, r, last):
        state = self.best[r]
        path = {}
        for index in range(r, self.handed_out - 1, -1):
            if index <= last:
                path[index] = state
            state = self.predecessor(state, self.decisions[index][state], self.parities[index])
        out = []
        for index in range(self.handed_out, last + 1):
            state = path[index]
            decision = self.decisions[index][state]
            out.append((self.first_symbol + index, state, decision, self.margins[index][state], self.locked[index],
                        index == 0))
        self.handed_out = last + 1
        return out
