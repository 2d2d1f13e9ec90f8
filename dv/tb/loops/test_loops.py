# Synchronization loops and acquisition sequencer against a Python model of the numerics

import os
import random
import re
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import cw_runner
from cw_runner import BUILD_ROOT, REPO_ROOT

# The model package, also for the simulator process, which gets sys.path as PYTHONPATH
MODEL_DIR = REPO_ROOT / "dv" / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from cwmodel import fixed_common, fixed_detector  # noqa: E402

CLOCK_PERIOD_NS = 10
WATCHDOG_CYCLES = 400

FREQ_ACQ, PHASE_ACQ, TRACK, LOCKED = 1, 2, 3, 4
MODE_ARTM = 3
RESTART_FIELDS = ("mode", "counter_step", "counter_reciprocal")
RESTART_KEY = RESTART_FIELDS + ("artm_acq_enable",)
CORR_MIN, CORR_MAX = -(1 << 19), (1 << 19) - 1
DISTANCE_MAX = (1 << 20) - 1
SLOPE_WINDOW = 64
DWELL_EXTENSION = 2 * SLOPE_WINDOW
# Symbols between two epochs of the harness: a burst leaves at most three symbols in the loops
EPOCH_SPACING = 4
LOOP_DELAY = {0: 8, 1: 10, 2: 12, 3: 8}
THETA_MASK = (1 << 32) - 1

# ARTM acquisition: estimate sums, cells, fine-phase slope window and gear
EST_SUM_MAX = (1 << 32) - 1
CELLS = 4
PSP_WINDOW = 256
PSP_DWELL_EXTENSION = 512
PSP_RATE_MAX = 31
PSP_STEP_MIN, PSP_STEP_MAX = -(1 << 11), (1 << 11) - 1


def package_constant(name):
    """A constant of rtl/cw_pkg.sv that the numerics leave to the design (mapping of the estimate)."""
    text = (Path(__file__).resolve().parents[3] / "rtl" / "cw_pkg.sv").read_text()
    match = re.search(rf"\b{name}\s*=\s*(?:\d*'[bdh])?([0-9a-fA-F]+|'0)\s*;", text)
    assert match, f"{name} not found in cw_pkg.sv"
    return 0 if match.group(1) == "'0" else int(match.group(1), 16 if "'h" in match.group(0) else 10)


EST_SLIP_OFFSET = package_constant("CW_ARTM_EST_SLIP_OFFSET")
EST_FLIP_SENSE = package_constant("CW_ARTM_EST_FLIP_SENSE")


def run_simulation(test_name, testcase, seed, parameters, settings):
    cw_runner.build_and_run("cw_loops_tb", BUILD_ROOT / test_name, Path(__file__).stem, testcase,
                            seed, file_lists=["rtl/cw_loops.f"],
                            sources=["dv/tb/loops/cw_loops_tb.sv"], parameters=parameters,
                            settings=settings)


# Pytest entry points

@pytest.mark.parametrize("seed", [31, 32, 33])
def test_loops(seed):
    run_simulation(
        test_name=f"test_loops_{seed}",
        testcase="loops_random",
        seed=seed,
        parameters={},
        settings={"CW_ARTM_ONLY": 0, "CW_FREQ_AID": 0, "CW_PHASE_SLOPE": 0},
    )


# Every epoch is ARTM, so the parity retry runs often
def test_loops_parity_retry():
    run_simulation(
        test_name="test_loops_parity_retry",
        testcase="loops_random",
        seed=34,
        parameters={},
        settings={"CW_ARTM_ONLY": 1, "CW_FREQ_AID": 0, "CW_PHASE_SLOPE": 0},
    )


# Every epoch has the frequency aid on, with strong aid gains in some
@pytest.mark.parametrize("seed", [41, 42])
def test_loops_freq_aid(seed):
    run_simulation(
        test_name=f"test_loops_freq_aid_{seed}",
        testcase="loops_random",
        seed=seed,
        parameters={},
        settings={"CW_ARTM_ONLY": 0, "CW_FREQ_AID": 1, "CW_PHASE_SLOPE": 0},
    )


# Phase slope limits on most epochs, with long PHASE_ACQ dwells so that slope windows end, and limits set
# right at the window sum now and then
@pytest.mark.parametrize("seed", [51, 52])
def test_loops_phase_slope(seed):
    run_simulation(
        test_name=f"test_loops_phase_slope_{seed}",
        testcase="loops_random",
        seed=seed,
        parameters={},
        settings={"CW_ARTM_ONLY": 0, "CW_FREQ_AID": 0, "CW_PHASE_SLOPE": 1},
    )


# Slope limits with the frequency aid on, so windows wait for the aid's integrator events and held locks
# stretch the phase dwell
@pytest.mark.parametrize("seed", [53, 55])
def test_loops_slope_after_aid(seed):
    run_simulation(
        test_name=f"test_loops_slope_after_aid_{seed}",
        testcase="loops_random",
        seed=seed,
        parameters={},
        settings={"CW_ARTM_ONLY": 0, "CW_FREQ_AID": 1, "CW_PHASE_SLOPE": 1},
    )


# Every epoch is ARTM with the timing and parity estimate, cells and per-survivor phase on, now and then off
@pytest.mark.parametrize("seed", [72, 73, 75])
def test_loops_artm_acq(seed):
    run_simulation(
        test_name=f"test_loops_artm_acq_{seed}",
        testcase="loops_random",
        seed=seed,
        parameters={},
        settings={"CW_ARTM_ONLY": 1, "CW_FREQ_AID": 0, "CW_PHASE_SLOPE": 0, "CW_ARTM_ACQ": 1},
    )


# Long estimate windows whose sums pass 2^26, with ties between the window phases
def test_loops_artm_estimate():
    run_simulation(
        test_name="test_loops_artm_estimate",
        testcase="artm_estimate",
        seed=74,
        parameters={},
        settings={},
    )


# ARTM and SOQPSK-MIL with lock_shift 15, so that the ARTM filters run at a shift of 16 in LOCKED
def test_loops_slow_lock_filters():
    run_simulation(
        test_name="test_loops_slow_lock_filters",
        testcase="slow_lock_filters",
        seed=61,
        parameters={},
        settings={},
    )


# A cell judged on the last symbol of its dwell, in each cell, with the lock metric just above and at the
# cell threshold
def test_loops_cell_judge():
    run_simulation(
        test_name="test_loops_cell_judge",
        testcase="cell_judge_on_last_symbol",
        seed=76,
        parameters={},
        settings={},
    )


# Model of the loops and the sequencer

def sat(value, width):
    top = 1 << (width - 1)
    return max(-top, min(top - 1, value))


def gain(error, mant, shift):
    return sat(((error * mant) << 16) >> shift, 32)


def rounding_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def frequency_error(current, previous):
    """Folded turn from C(n - 1) to C(n), written from the numerics table."""
    a_i, a_q = current[0] >> 4, current[1] >> 4
    b_i, b_q = previous[0] >> 4, previous[1] >> 4
    x = a_q * b_i - a_i * b_q
    d = a_i * b_i + a_q * b_q
    if abs(x) <= abs(d):
        f = x if d >= 0 else -x
    elif x >= 0:
        f = -d
    else:
        f = d
    return sat(rounding_shift(f, 6), 20)


def disc_stand_in(count):
    """Step that the harness hands out for a symbol in place of the frequency discriminator."""
    value = ((~count & 0xFFFF) << 16) | count
    return value - (1 << 32) if value >> 31 else value


def lg(value):
    if value == 0:
        return 0
    exponent = value.bit_length() - 1
    return 8 * exponent + (((value << 3) >> exponent) & 7)


class LoopModel:
    """Per-symbol model of the loops and the sequencer, written from the numerics."""

    def __init__(self):
        self.restarts_in_lock = 0
        self.retry_fallbacks = 0
        self.retry_locks = 0
        self.aid_terms = 0
        self.aid_blocked_locks = 0
        self.limit_losses = 0
        self.limit_losses_locked = 0
        self.timing_clears = 0
        self.slope_window_ends = 0
        self.slope_blocked_locks = 0
        self.slope_tracks = 0
        self.slope_exact = 0
        self.slope_aid_steps = 0
        self.dwell_extended = 0
        self.dwell_extension_spent = 0
        self.theta_clears = 0
        self.cell_passes = [0] * CELLS
        self.cell_entries = [0] * CELLS
        self.cell_tracks = [0] * CELLS
        self.cell_reacquisitions = 0
        self.pass_reacquisitions = 0
        self.extended_reacquisitions = 0
        self.psp_window_ends = 0
        self.psp_exact = 0
        self.psp_blocked_locks = 0
        self.psp_slope_tracks = 0
        self.nonzero_slips = 0
        self.decisions = 0
        self.geared = 0
        self.reset()

    def reset(self):
        self.config = None
        self.epoch = None
        self.state = FREQ_ACQ
        self.dwell = 0
        self.retry = False
        self.lock_i = 0
        self.lock_q = 0
        self.phase_integral = 0
        self.timing_integral = 0
        self.theta = 0
        self.slope_sum = 0
        self.slope_count = 0
        self.slope_ok = False
        self.previous_correlation = (0, 0)
        self.mean_sum = 0
        self.power_sum = 0
        self.window_count = 0
        self.cell = 0
        self.passed = False
        self.psp_sum = 0
        self.psp_count = 0
        self.psp_ok = False
        self.est_sums = [[0, 0] for _ in range(4)]
        self.psp_geared = False
        self.est_result = (0, 0, 0, 0, 0, 0)
        self.entries = [(0, 0)] * CELLS
        self.cell_status = 0

    def psp(self, cfg):
        return cfg["mode"] == MODE_ARTM and cfg.get("artm_acq_enable", 0) == 1

    def psp_window_closes(self, cfg):
        return (self.state == PHASE_ACQ and self.psp(cfg) and self.passed and
                self.dwell >= cfg["psp_gear_time"] and self.psp_count == PSP_WINDOW - 1)

    def decide_estimate(self):
        """Slips and flips of the best, the runner-up and the third window phase, and the entries of the four
        cells: the three phases with their own parities, then the timing of the best with the other parity."""
        difference = [self.est_sums[p][0] - self.est_sums[p][1] for p in range(4)]
        order = sorted(range(4), key=lambda p: (-abs(difference[p]), p))
        picks = [((p + EST_SLIP_OFFSET) % 4, int(difference[p] > 0) ^ EST_FLIP_SENSE) for p in order[:3]]

        def step(before, after, other_parity):
            return (after[0] - before[0]) % 4, after[1] ^ before[1] ^ other_parity ^ int(after[0] < before[0])

        self.est_result = (*picks[0], *picks[1], *picks[2])
        self.entries = [picks[0], step(picks[0], picks[1], 0), step(picks[1], picks[2], 0), step(picks[2], picks[0], 1)]
        self.decisions += 1

    def slope_hold(self, cfg):
        """No slope window runs before t = freq_aid_dwell + L, while the aid's integrator events are in flight."""
        return self.dwell < cfg["freq_aid_dwell"] + LOOP_DELAY[cfg["mode"]]

    def window_ends(self, cfg):
        return self.state == PHASE_ACQ and not self.slope_hold(cfg) and self.slope_count == SLOPE_WINDOW - 1

    def symbol(self, symbol, config):
        # Epoch switch, with a restart on a change of mode or rate
        restart = False
        if self.config is None or symbol["epoch"] != self.epoch:
            if self.config is not None:
                restart = any(config.get(name, 0) != self.config.get(name, 0) for name in RESTART_KEY)
            self.config = dict(config)
            self.epoch = symbol["epoch"]
            self.mean_sum = self.power_sum = self.window_count = 0
        cfg = self.config
        if restart:
            self.restarts_in_lock += int(self.state != FREQ_ACQ and self.phase_integral != 0)
            self.state = FREQ_ACQ
            self.dwell = 0
            self.retry = False
            self.lock_i = self.lock_q = 0
            self.cell = 0
            self.passed = False
            self.psp_sum = self.psp_count = 0
            self.psp_ok = False
            self.psp_geared = False

        state = self.state
        tracking = state in (TRACK, LOCKED)
        gains = cfg["gains"]
        psp = self.psp(cfg)
        psp_phase = psp and state == PHASE_ACQ
        self.cell_status = self.cell if psp_phase else 0

        # Frequency aid, not in the ARTM acquisition
        correlation = (symbol["corr_i"], symbol["corr_q"])
        previous = self.previous_correlation
        self.previous_correlation = correlation
        aid = state == PHASE_ACQ and self.dwell < cfg["freq_aid_dwell"] and not psp
        if aid:
            term = gain(frequency_error(correlation, previous), *gains[8])
            self.phase_integral = sat(self.phase_integral + term, 32)
            self.aid_terms += int(term != 0)

        # Phase loop. The ARTM acquisition moves only the integrator in PHASE_ACQ, by the fine-phase step, and
        # gears it down with the fine phases.
        phase_step = 0
        if psp_phase:
            kf_mant, kf_shift = gains[8]
            if self.psp_geared:
                kf_shift = min(PSP_RATE_MAX, kf_shift + cfg["psp_gear_shift"])
            self.phase_integral = sat(self.phase_integral + gain(symbol["psp_step"], kf_mant, kf_shift), 32)
        elif state != FREQ_ACQ:
            kp = gains[2] if tracking else gains[0]
            ki = gains[3] if tracking else gains[1]
            phase_step = gain(symbol["corr_q"], *kp)
            self.phase_integral = sat(self.phase_integral + gain(symbol["corr_q"], *ki), 32)

        # Timing loop, held in the ARTM acquisition until a cell has passed
        timing_step = 0
        if not (psp and (state == FREQ_ACQ or (state == PHASE_ACQ and not self.passed))):
            kp = gains[6] if tracking else gains[4]
            ki = gains[7] if tracking else gains[5]
            timing_step = gain(symbol["timing_error"], *kp)
            self.timing_integral = sat(self.timing_integral + gain(symbol["timing_error"], *ki), 32)

        # Timing and parity estimate over the last 2^k symbols of FREQ_ACQ
        if psp and state == FREQ_ACQ:
            start = max(0, cfg["freq_dwell"] - (1 << cfg["artm_est_length_log2"]))
            if self.dwell in (0, start):
                self.est_sums = [[0, 0] for _ in range(4)]
            if self.dwell >= start:
                for phase in range(4):
                    parity = symbol["parity"]
                    self.est_sums[phase][parity] = min(self.est_sums[phase][parity] + symbol["est"][phase],
                                                       EST_SUM_MAX)

        # Discriminator step, in FREQ_ACQ of a SOQPSK epoch that runs the stage
        fll_step = 0
        if state == FREQ_ACQ and cfg["mode"] in (0, 1) and cfg["freq_disc_enable"]:
            fll_step = disc_stand_in(symbol["count"])

        # Lock filters, ARTM on the lock distance of the best state and one step slower in LOCKED
        shift = cfg["lock_shift"] + int(cfg["mode"] == MODE_ARTM and state == LOCKED)
        lock_input = symbol["distance"] if cfg["mode"] == MODE_ARTM else abs(symbol["corr_i"])
        self.lock_i += (lock_input - self.lock_i) >> shift
        self.lock_q += (abs(symbol["corr_q"]) - self.lock_q) >> shift
        metric = self.lock_i - self.lock_q

        # Transition. A lock held back in PHASE_ACQ gets two more slope windows before the dwell rows act.
        lock_on = metric > cfg["lock_on"]
        phase_dwell = cfg["phase_dwell"] + (DWELL_EXTENSION if lock_on else 0)
        dwell_done = self.dwell + 1 >= {PHASE_ACQ: phase_dwell, TRACK: cfg["track_dwell"]}.get(
            state, cfg["freq_dwell"])
        next_state = state
        pulse = None
        cell_event = None
        passed_set = False
        if state == FREQ_ACQ:
            if dwell_done:
                next_state = PHASE_ACQ
                if psp:
                    self.decide_estimate()
                    cell_event = (0, *self.entries[0])
        elif psp_phase:
            # Fine-phase slope windows, which pass only with the lock metric above lock-on: a pass in the fast
            # gear gears down, and each window in the slow gear sets slope_ok to its outcome. Then the judge of
            # the cell, TRACK and the dwell.
            if not self.passed or self.dwell < cfg["psp_gear_time"]:
                self.psp_sum = self.psp_count = 0
                self.psp_ok = self.psp_geared = False
            elif self.psp_count == PSP_WINDOW - 1:
                total = abs(self.psp_sum + symbol["psp_step"])
                self.psp_exact += int(total == cfg["phase_slope_limit"])
                window_pass = total <= cfg["phase_slope_limit"] and lock_on
                if self.psp_geared:
                    self.psp_ok = window_pass
                else:
                    self.psp_geared = window_pass
                self.psp_sum = self.psp_count = 0
                self.psp_window_ends += 1
            else:
                self.psp_sum += symbol["psp_step"]
                self.psp_count += 1
            slope_holds = self.psp_ok
            if not self.passed:
                if metric > cfg["cell_threshold"]:
                    passed_set = True
                    self.cell_passes[self.cell] += 1
                elif self.dwell + 1 >= cfg["cell_dwell"]:
                    if self.cell < CELLS - 1:
                        cell_event = (self.cell + 1, *self.entries[self.cell + 1])
                    else:
                        next_state = FREQ_ACQ
                        pulse = "reacquire"
                        self.cell_reacquisitions += 1
            elif lock_on and slope_holds:
                next_state = TRACK
                self.cell_tracks[self.cell] += 1
                self.psp_slope_tracks += 1
            else:
                self.psp_blocked_locks += int(lock_on)
                if self.dwell + 1 >= cfg["phase_dwell"] + (PSP_DWELL_EXTENSION if lock_on else 0):
                    next_state = FREQ_ACQ
                    pulse = "reacquire"
                    self.pass_reacquisitions += 1
                    self.extended_reacquisitions += int(lock_on)
        elif state == PHASE_ACQ:
            aid_done = self.dwell + 1 > cfg["freq_aid_dwell"]
            self.aid_blocked_locks += int(metric > cfg["lock_on"] and not aid_done)
            # Slope window over the phase steps of PHASE_ACQ
            if self.slope_hold(cfg):
                self.slope_aid_steps += int(self.dwell >= cfg["freq_aid_dwell"] and phase_step != 0 and
                                            cfg["phase_slope_limit"] != 0)
                self.slope_sum = 0
                self.slope_count = 0
                self.slope_ok = False
            elif self.slope_count == SLOPE_WINDOW - 1:
                self.slope_exact += int(abs(self.slope_sum + phase_step) == cfg["phase_slope_limit"])
                self.slope_ok = abs(self.slope_sum + phase_step) <= cfg["phase_slope_limit"]
                self.slope_sum = 0
                self.slope_count = 0
                self.slope_window_ends += 1
            else:
                self.slope_sum += phase_step
                self.slope_count += 1
            slope_holds = cfg["phase_slope_limit"] == 0 or self.slope_ok
            self.slope_blocked_locks += int(metric > cfg["lock_on"] and aid_done and not slope_holds)
            self.slope_tracks += int(metric > cfg["lock_on"] and aid_done and slope_holds and
                                     cfg["phase_slope_limit"] != 0)
            extended = lock_on and self.dwell + 1 > cfg["phase_dwell"]
            if lock_on and aid_done and slope_holds:
                next_state = TRACK
                self.dwell_extended += int(extended)
            elif dwell_done:
                self.dwell_extension_spent += int(lock_on)
                if cfg["mode"] == MODE_ARTM and not self.retry:
                    pulse = "parity_flip"
                else:
                    next_state = FREQ_ACQ
                    pulse = "reacquire"
        else:
            over_limit = cfg["timing_limit"] != 0 and abs(self.timing_integral) > cfg["timing_limit"]
            if metric < cfg["lock_off"] or over_limit:
                next_state = FREQ_ACQ
                pulse = "lock_loss"
                self.limit_losses += int(metric >= cfg["lock_off"])
                self.limit_losses_locked += int(metric >= cfg["lock_off"] and state == LOCKED)
            elif state == TRACK and dwell_done:
                next_state = LOCKED

        if cell_event is not None:
            pulse = "cell"
            self.cell_entries[cell_event[0]] += 1
            self.nonzero_slips += int(cell_event[1] != 0)
        if next_state != state or pulse is not None:
            self.dwell = 0
        else:
            self.dwell = min(self.dwell + 1, 0xFFFF)
        self.passed = next_state == state and pulse is None and (self.passed or passed_set)
        if cell_event is not None:
            self.cell = cell_event[0]
        elif next_state != PHASE_ACQ:
            self.cell = 0
        if cell_event is not None or next_state != PHASE_ACQ:
            self.psp_sum = self.psp_count = 0
            self.psp_ok = self.psp_geared = False
        self.retry_fallbacks += int(self.retry and pulse == "reacquire")
        self.retry_locks += int(self.retry and next_state == TRACK)
        self.retry = pulse == "parity_flip" or (self.retry and next_state == PHASE_ACQ)
        if pulse is not None:
            self.lock_i = self.lock_q = 0
        if pulse == "parity_flip" or (next_state == PHASE_ACQ and state != PHASE_ACQ):
            self.slope_sum = 0
            self.slope_count = 0
            self.slope_ok = False

        # Carrier phase, cleared where the phase integrator is
        if restart or pulse in ("reacquire", "lock_loss", "cell"):
            self.theta_clears += int(self.theta != 0)
            self.theta = 0
        else:
            self.theta = (self.theta + phase_step) & THETA_MASK
        if restart or pulse in ("reacquire", "lock_loss", "cell"):
            self.phase_integral = 0
        if pulse in ("reacquire", "lock_loss"):
            self.timing_clears += int(self.timing_integral != 0)
            self.timing_integral = 0
        self.state = next_state

        # Gear of record n + 3, from the state and the time in state of symbol n + 1
        psp_on = int(psp and next_state == PHASE_ACQ)
        psp_rate = 0
        if psp_on:
            psp_rate = min(PSP_RATE_MAX, cfg["psp_shift"] + (cfg["psp_gear_shift"] if self.psp_geared else 0))
            self.geared += int(self.psp_geared and cfg["psp_gear_shift"] != 0)
        flip = pulse == "parity_flip" or (cell_event is not None and cell_event[2] == 1)

        event = (
            symbol["count"],
            self.phase_integral,
            self.timing_integral,
            timing_step,
            fll_step,
            int(next_state == FREQ_ACQ),
            int(next_state in (TRACK, LOCKED)),
            int(pulse is not None),
            int(flip),
            cell_event[1] if cell_event is not None else 0,
            symbol["count"],
            self.theta,
            psp_on,
            psp_rate,
        )

        # Eb/N0 window
        ebn0 = None
        magnitude = abs(symbol["corr_i"])
        self.mean_sum += magnitude
        self.power_sum += magnitude * magnitude
        self.window_count += 1
        k = cfg["ebn0_window_log2"]
        if self.window_count == 1 << k:
            mean = self.mean_sum >> k
            variance = max((self.power_sum >> k) - mean * mean, 0)
            ebn0 = lg(mean * mean) - lg(variance)
            self.mean_sum = self.power_sum = self.window_count = 0

        return {
            "event": event,
            "locked": int(state == LOCKED),
            "parity": symbol["parity"] ^ (symbol["count"] & 1),
            "state_after": next_state,
            "pulse": pulse,
            "flip": flip,
            "ebn0": ebn0,
            "est_result": (self.est_result[0] | self.est_result[1] << 2 | self.est_result[2] << 3 |
                           self.est_result[3] << 5 | self.cell_status << 6 | self.est_result[4] << 8 |
                           self.est_result[5] << 10),
        }


class ModelLoops:
    """The loops and the sequencer of cwmodel (fixed_detector.SyncLoops, Sequencer and CarrierPhase), glued per
    symbol as fixed_channel does, with the harness's stand-ins for the discriminator and the estimate."""

    GAIN_NAMES = ("phase_kp_acq", "phase_ki_acq", "phase_kp_trk", "phase_ki_trk", "timing_kp_acq", "timing_ki_acq",
                  "timing_kp_trk", "timing_ki_trk", "phase_kf_acq")
    FIELDS = ("mode", "counter_step", "counter_reciprocal", "freq_dwell", "phase_dwell", "freq_aid_dwell",
              "track_dwell", "lock_shift", "ebn0_window_log2", "timing_limit", "freq_disc_enable", "phase_slope_limit",
              "artm_acq_enable", "artm_est_length_log2", "psp_shift", "psp_gear_shift", "cell_dwell", "psp_gear_time",
              "cell_threshold")

    def __init__(self):
        self.reset()

    def reset(self):
        self.loops = fixed_detector.SyncLoops()
        self.sequencer = fixed_detector.Sequencer()
        self.carrier = fixed_detector.CarrierPhase()
        self.config = None
        self.epoch = None

    @classmethod
    def channel_config(cls, config):
        values = {name: config.get(name, 0) for name in cls.FIELDS}
        values["lock_on_threshold"] = config["lock_on"]
        values["lock_off_threshold"] = config["lock_off"]
        for name, (mant, shift) in zip(cls.GAIN_NAMES, config["gains"]):
            values[f"{name}_mant"] = mant
            values[f"{name}_shift"] = shift
        return fixed_common.ChannelConfig.from_dict(values)

    def symbol(self, symbol, config):
        if self.config is None or symbol["epoch"] != self.epoch:
            new = self.channel_config(config)
            if self.config is not None:
                self.sequencer.restart_estimator()
                if fixed_common.is_restart_change(self.config, new):
                    self.loops.phase_integrator = 0
                    self.carrier.clear()
                    self.sequencer.restart()
            self.config = new
            self.epoch = symbol["epoch"]
        cfg = self.config
        sequencer = self.sequencer
        state = sequencer.state
        correlation = (symbol["corr_i"], symbol["corr_q"])
        psp_step = symbol.get("psp_step", 0)
        fll_step = 0
        if state == FREQ_ACQ and cfg.mode in (0, 1) and cfg.freq_disc_enable:
            fll_step = disc_stand_in(symbol["count"])
        cell = sequencer.cell_index(cfg)

        phase_step, timing_step = self.loops.update(state, sequencer.time_in_state, correlation,
                                                    symbol["timing_error"], cfg, psp_step, sequencer.passed,
                                                    sequencer.geared)
        outcome, _ = sequencer.update(correlation, cfg, symbol["distance"], self.loops.timing_integrator,
                                      phase_step, psp_step, symbol.get("est", [0, 0, 0, 0]), symbol["parity"])
        entered_freq_acq = sequencer.state == FREQ_ACQ and state != FREQ_ACQ
        entered_cell = outcome == "cell"
        if entered_freq_acq:
            self.loops.phase_integrator = 0
            self.carrier.clear()
            self.loops.timing_integrator = 0
        if entered_cell:
            self.loops.phase_integrator = 0
        gear = fixed_detector.psp_gear(cfg, sequencer.state, sequencer.geared)
        theta = self.carrier.update(state, phase_step, entered_freq_acq or entered_cell, gear)
        slip, flip = sequencer.entry if entered_cell else (0, 0)
        next_state = sequencer.state
        status = sequencer.estimate.status() if sequencer.estimate else (0, 0, 0, 0, 0, 0)
        event = (
            symbol["count"],
            self.loops.phase_integrator,
            self.loops.timing_integrator,
            timing_step,
            fll_step,
            int(next_state == FREQ_ACQ),
            int(next_state in (TRACK, LOCKED)),
            int(outcome is not None),
            int(outcome == "parity_flip" or bool(flip)),
            slip,
            symbol["count"],
            theta,
            int(gear[0]),
            int(gear[1]),
        )
        est_result = (status[0] | status[1] << 2 | status[2] << 3 | status[3] << 5 | cell << 6 | status[4] << 8
                      | status[5] << 10)
        return event, next_state, est_result


def check_against_model(reference, result, symbol, config, index):
    """The per-symbol results of the bench's own model and of cwmodel must agree, so the RTL, which is compared
    with the first, is also held to the second."""
    event, state_after, est_result = reference.symbol(symbol, config)
    assert (event, state_after, est_result) == (result["event"], result["state_after"], result["est_result"]), (
        f"symbol {index}: cwmodel gives {event}, state {state_after}, estimate {est_result:#05x}; the bench's model "
        f"{result['event']}, state {result['state_after']}, estimate {result['est_result']:#05x}")


# Stimulus

def random_config(rng, previous=None, freq_aid=False):
    config = {
        "mode": rng.choice([0, 1, 3]) if previous is None else previous["mode"],
        "counter_step": rng.getrandbits(32) if previous is None else previous["counter_step"],
        "counter_reciprocal": rng.getrandbits(16) if previous is None else previous["counter_reciprocal"],
        "gains": [],
        "freq_dwell": rng.choice([0, 1, 2, rng.randint(3, 12)]),
        "phase_dwell": rng.choice([1, rng.randint(2, 25)]),
        "freq_aid_dwell": (rng.choice([1, rng.randint(2, 20), rng.randint(20, 30)]) if freq_aid
                           else rng.choice([0, 0, 0, rng.randint(1, 20)])),
        "track_dwell": rng.choice([0, rng.randint(2, 30)]),
        "lock_shift": rng.choice([0, 0, rng.randint(1, 4)]),
        "lock_on": rng.choice([rng.randint(1 << 15, 1 << 17), rng.getrandbits(20)]),
        "lock_off": rng.choice([rng.randint(1 << 13, 1 << 16), 0]),
        "ebn0_window_log2": rng.choice([0, 1, 2, 3, 4, rng.randint(5, 8)]),
        "timing_limit": rng.choice([0, (1 << 31) - 1, rng.getrandbits(rng.randint(10, 31))]),
    }
    for index in range(9):
        if index == 8 and freq_aid and rng.random() < 0.3:
            config["gains"].append((rng.getrandbits(8), rng.randint(0, 12)))
        elif rng.random() < 0.15:
            config["gains"].append((rng.getrandbits(8), rng.randint(0, 6)))
        else:
            config["gains"].append((rng.getrandbits(8), rng.randint(8, 31)))
    if previous is not None and rng.random() < 0.5:
        changed = rng.choice(RESTART_FIELDS)
        config[changed] = {
            "mode": rng.choice([0, 1, 3]),
            "counter_step": rng.getrandbits(32),
            "counter_reciprocal": rng.getrandbits(16),
        }[changed]
    return config


def add_slope_config(rng, config, slope_on):
    """Phase slope limit of an epoch, with a PHASE_ACQ dwell long enough for its windows where it is on."""
    config["phase_slope_limit"] = 0
    if slope_on and rng.random() < 0.6:
        config["phase_slope_limit"] = rng.choice(
            [THETA_MASK, 1, rng.getrandbits(rng.randint(12, 32)), rng.getrandbits(rng.randint(24, 32))])
        config["phase_dwell"] = rng.choice([rng.randint(64, 200), rng.randint(128, 400)])


def add_psp_config(rng, config, on, previous=None):
    """ARTM acquisition fields of an epoch. With the acquisition off the other fields still change, and the
    channel must not read them."""
    config["artm_acq_enable"] = int(on and rng.random() < 0.9)
    config["artm_est_length_log2"] = rng.choice([0, 1, 2, 3, rng.randint(4, 15)])
    config["psp_shift"] = rng.randint(0, 31)
    config["psp_gear_shift"] = rng.choice([0, rng.randint(1, 15)])
    config["cell_dwell"] = rng.choice([0, 1, rng.randint(2, 20), rng.randint(20, 60)])
    config["psp_gear_time"] = rng.choice([0, rng.randint(1, 30), rng.randint(30, 200)])
    config["cell_threshold"] = rng.choice([rng.randint(1 << 14, 1 << 17), rng.getrandbits(20), 0])
    if on:
        # Thresholds that the locked stretches of the source pass, and dwells that outlast the cells
        config["lock_shift"] = rng.randint(1, 3)
        config["lock_on"] = rng.randint(1 << 14, 3 << 15)
        config["cell_dwell"] = rng.choice([0, 1, rng.randint(20, 60), rng.randint(20, 60), rng.randint(20, 60)])
        config["cell_threshold"] = rng.choice([rng.randint(1 << 13, 1 << 16), rng.randint(1 << 13, 1 << 16), 0,
                                               rng.getrandbits(20)])
        config["freq_dwell"] = rng.choice([config["freq_dwell"], rng.randint(12, 80)])
        # Mostly room for two slope windows after the settling time, as software must leave
        config["psp_gear_time"] = rng.choice([0, rng.randint(1, 30), rng.randint(1, 30), rng.randint(30, 200)])
        config["phase_dwell"] = rng.choice([rng.randint(60, 120), rng.randint(100, 400),
                                            config["psp_gear_time"] + 2 * PSP_WINDOW + rng.randint(0, 100)])
        # The rule is always on, and 0 passes only a window that sums to exactly 0
        config["phase_slope_limit"] = rng.choice(
            [0, rng.randint(1, 300), rng.randint(300, 1 << 12), rng.randint(1 << 12, 1 << 16), rng.getrandbits(20),
             THETA_MASK, THETA_MASK])
        if previous is not None and rng.random() < 0.6:
            # Mostly an epoch that does not restart, so cells and slope windows run across it
            config.update({name: previous[name] for name in RESTART_KEY})


def psp_draws(rng, locked):
    """Fine-phase step and squared steps of the estimate of one symbol."""
    if locked and rng.random() < 0.97:
        psp_step = rng.randint(-20, 20)
    else:
        psp_step = rng.choice([rng.randint(PSP_STEP_MIN, PSP_STEP_MAX), PSP_STEP_MIN, PSP_STEP_MAX])
    kind = rng.random()
    if kind < 0.4:
        est = [rng.getrandbits(16) for _ in range(4)]
    elif kind < 0.7:
        est = [rng.choice([0, 1, 0xFFFF]) for _ in range(4)]
    else:
        # One window phase stands out
        est = [rng.getrandbits(10) for _ in range(4)]
        est[rng.randrange(4)] = rng.randint(0xC000, 0xFFFF)
    return psp_step, est


def drive_config(dut, config):
    dut.cfg_mode.value = config["mode"]
    dut.cfg_counter_step.value = config["counter_step"]
    dut.cfg_counter_reciprocal.value = config["counter_reciprocal"]
    mants = 0
    shifts = 0
    for index, (mant, shift) in enumerate(config["gains"]):
        mants |= mant << (8 * index)
        shifts |= shift << (5 * index)
    dut.cfg_gain_mant.value = mants
    dut.cfg_gain_shift.value = shifts
    dut.cfg_freq_dwell.value = config["freq_dwell"]
    dut.cfg_phase_dwell.value = config["phase_dwell"]
    dut.cfg_freq_aid_dwell.value = config["freq_aid_dwell"]
    dut.cfg_track_dwell.value = config["track_dwell"]
    dut.cfg_lock_shift.value = config["lock_shift"]
    dut.cfg_lock_on_threshold.value = config["lock_on"]
    dut.cfg_lock_off_threshold.value = config["lock_off"]
    dut.cfg_ebn0_window_log2.value = config["ebn0_window_log2"]
    dut.cfg_freq_disc_enable.value = config["freq_disc_enable"]
    dut.cfg_timing_limit.value = config["timing_limit"]
    dut.cfg_phase_slope_limit.value = config["phase_slope_limit"]
    dut.cfg_artm_acq_enable.value = config.get("artm_acq_enable", 0)
    dut.cfg_artm_est_length_log2.value = config.get("artm_est_length_log2", 0)
    dut.cfg_psp_shift.value = config.get("psp_shift", 0)
    dut.cfg_psp_gear_shift.value = config.get("psp_gear_shift", 0)
    dut.cfg_cell_dwell.value = config.get("cell_dwell", 0)
    dut.cfg_psp_gear_time.value = config.get("psp_gear_time", 0)
    dut.cfg_cell_threshold.value = config.get("cell_threshold", 0)


class SymbolSource:
    """Correlations that drift between a locked-looking and a noisy regime."""

    def __init__(self, rng):
        self.rng = rng
        self.locked = False
        self.left = 0
        self.timing_bias = 0
        self.hold_lock = False
        self.hold_noise = False

    def errors(self, config):
        rng = self.rng
        if self.hold_lock:
            self.locked = True
            self.left = max(self.left, 1)
        elif self.hold_noise:
            self.locked = False
            self.left = max(self.left, 1)
        if self.left == 0:
            self.locked = rng.random() < 0.6
            self.left = rng.randint(10, 90)
            self.timing_bias = rng.choice([0, rng.randint(-(1 << 15), 1 << 15)])
        self.left -= 1
        if rng.random() < 0.03 and not self.hold_lock and not self.hold_noise:
            return [rng.choice([CORR_MIN, CORR_MAX, 0, -1]) for _ in range(3)] + [
                rng.choice([0, 1, DISTANCE_MAX])]

        # Without filtering the lock metric is |C_i| - |C_q| (the distance less |C_q| in ARTM), so it can sit
        # right on a threshold
        if config["lock_shift"] == 0 and rng.random() < 0.3 and not self.hold_lock:
            threshold = rng.choice([config["lock_on"], config["lock_off"]]) + rng.choice([-1, 0, 0, 1])
            corr_q = rng.randint(0, max(0, CORR_MAX - threshold))
            corr_i = threshold + corr_q
            if 0 <= corr_i <= CORR_MAX:
                return [rng.choice([-1, 1]) * corr_i, rng.choice([-1, 1]) * corr_q, rng.randint(-99, 99), corr_i]
        if self.locked:
            amplitude = rng.randint(1 << 16, 1 << 18)
            corr_i = rng.choice([-1, 1]) * (amplitude + rng.randint(-4000, 4000))
            corr_q = rng.randint(-6000, 6000)
            distance = amplitude + rng.randint(-20000, 20000)
        else:
            corr_i = rng.randint(-(1 << 17), 1 << 17)
            corr_q = rng.randint(-(1 << 17), 1 << 17)
            distance = rng.randint(0, 1 << 17)
        # A biased timing error winds the integrator up while the lock holds, so the timing limit also ends
        # locks in LOCKED
        timing_error = (self.timing_bias + rng.randint(-(1 << 16), 1 << 16) if rng.random() < 0.9
                        else rng.randint(CORR_MIN, CORR_MAX))
        if rng.random() < 0.01 and not self.hold_noise:
            distance = rng.randint(1 << 19, DISTANCE_MAX)
        return [corr_i, corr_q, timing_error, distance]


def drive_symbol(dut, rng, valid, symbol=None):
    dut.in_valid.value = int(valid)
    dut.est_write.value = int(valid)
    if symbol is None:
        symbol = {
            "count": rng.getrandbits(16), "epoch": rng.getrandbits(1),
            "corr_i": rng.randint(CORR_MIN, CORR_MAX), "corr_q": rng.randint(CORR_MIN, CORR_MAX),
            "timing_error": rng.randint(CORR_MIN, CORR_MAX), "distance": rng.getrandbits(20),
        }
    dut.in_count.value = symbol["count"]
    dut.in_epoch.value = symbol["epoch"]
    dut.in_correlation_i.value = symbol["corr_i"]
    dut.in_correlation_q.value = symbol["corr_q"]
    dut.in_timing_error.value = symbol["timing_error"]
    dut.in_best_distance.value = symbol["distance"]
    psp_step = symbol.get("psp_step", 0)
    dut.in_psp_step.value = psp_step
    est = symbol.get("est", [0, 0, 0, 0])
    dut.est_write_count.value = symbol["count"]
    dut.est_write_steps.value = est[0] | est[1] << 16 | est[2] << 32 | est[3] << 48
    dut.in_sample_index.value = rng.getrandbits(16)
    dut.in_parity.value = symbol.get("parity", rng.getrandbits(1))
    dut.in_flush.value = rng.getrandbits(1)
    dut.in_best_state.value = rng.getrandbits(5)
    dut.in_decision.value = rng.getrandbits(2)


# Observation and comparison

class Scoreboard:
    """Model outputs per symbol and what the harness showed, compared as prefixes."""

    def __init__(self):
        self.clear()
        self.totals = {"events": 0, "pulses": 0, "ebn0": 0, "parity_flips": 0}

    def clear(self):
        self.expected = deque()
        self.events_seen = 0
        self.locked_seen = []
        self.locked_expected = []
        self.est_results = []
        self.parity_expected = []
        self.pulses_seen = []
        self.pulses_expected = []
        self.ebn0_seen = []
        self.ebn0_expected = []

    def add(self, result):
        index = len(self.locked_expected)
        self.expected.append(result)
        self.locked_expected.append(result["locked"])
        self.est_results.append(result["est_result"])
        self.parity_expected.append(result["parity"])
        if result["pulse"] in ("reacquire", "lock_loss"):
            self.pulses_expected.append((index, result["pulse"]))
        if result["flip"]:
            self.pulses_expected.append((index, "parity_flip"))
        if result["ebn0"] is not None:
            self.ebn0_expected.append((index, result["ebn0"]))

    def event(self, observed, state):
        assert self.expected, f"event {observed} without a symbol"
        result = self.expected.popleft()
        assert observed == result["event"], (
            f"symbol {self.events_seen}: event {observed}, expected {result['event']}"
        )
        assert state == result["state_after"], (
            f"symbol {self.events_seen}: state {state} after the event, expected {result['state_after']}"
        )
        self.events_seen += 1
        self.totals["events"] += 1

    def close_segment(self, complete):
        """Check the streams of one reset segment: what came out is a prefix of the model's output and
        covers every symbol whose event came out."""
        done = self.events_seen
        streams = (
            ("locked flag", self.locked_seen, self.locked_expected, done),
            ("pulse", self.pulses_seen, self.pulses_expected,
             sum(1 for index, _ in self.pulses_expected if index < done)),
            ("Eb/N0", self.ebn0_seen, [value for _, value in self.ebn0_expected],
             sum(1 for index, _ in self.ebn0_expected if index < done)),
        )
        for name, seen, expected, needed in streams:
            assert seen == expected[: len(seen)], f"{name} stream {seen} differs from {expected[:len(seen)]}"
            needed = len(expected) if complete else needed
            assert len(seen) >= needed, f"{name}: {len(seen)} seen, {needed} expected"
        self.totals["pulses"] += len(self.pulses_seen)
        self.totals["ebn0"] += len(self.ebn0_seen)
        self.totals["parity_flips"] += sum(1 for _, kind in self.pulses_seen if kind == "parity_flip")


def signed(handle):
    return handle.value.to_signed()


def observed_event(dut):
    return (
        int(dut.event_count.value),
        signed(dut.event_nco_frequency),
        signed(dut.event_counter_step),
        signed(dut.event_counter_kick),
        signed(dut.event_fll_step),
        int(dut.event_fll_enable.value),
        int(dut.event_agc_subsample.value),
        int(dut.event_flush.value),
        int(dut.event_parity_flip.value),
        int(dut.event_slip.value),
        int(dut.theta_count.value),
        int(dut.theta_value.value),
        int(dut.theta_psp_on.value),
        int(dut.theta_psp_rate.value),
    )


def sample_streams(dut, board):
    """Locked flags, pulses and Eb/N0 reports of the cycle."""
    if int(dut.surv_valid.value):
        board.locked_seen.append(int(dut.surv_locked.value))
    for name in ("lock_loss", "reacquire"):
        if int(getattr(dut, f"ctrl_{name}").value):
            board.pulses_seen.append((board.events_seen, name))
    if int(dut.parity_flip.value):
        board.pulses_seen.append((board.events_seen, "parity_flip"))
    if int(dut.ctrl_ebn0_valid.value):
        board.ebn0_seen.append(signed(dut.ctrl_ebn0))
    assert int(dut.theta_valid.value) == int(dut.event_valid.value), "carrier phase apart from its event"


def check_event_status(dut, board):
    assert int(dut.ctrl_locked.value) == board.locked_expected[board.events_seen - 1]
    assert int(dut.ctrl_parity.value) == board.parity_expected[board.events_seen - 1], (
        f"symbol {board.events_seen - 1}: active parity offset {int(dut.ctrl_parity.value)}")
    seen = int(dut.ctrl_artm_est_result.value)
    expected = board.est_results[board.events_seen - 1]
    assert seen == expected, f"symbol {board.events_seen - 1}: estimate result {seen:#04x}, expected {expected:#04x}"


def send_symbol(dut, rng, model, reference, board, symbol, config):
    """Runs the symbol through the model, checks the model against the reference, expects its events and drives
    it into the unit. Returns the model's result."""
    result = model.symbol(symbol, config)
    check_against_model(reference, result, symbol, config, len(board.locked_expected))
    board.add(result)
    drive_symbol(dut, rng, True, symbol)
    return result


def event_cycle(dut, board):
    """A cycle that samples the streams, checks an event against the board and moves to the next cycle."""
    async def cycle():
        sample_streams(dut, board)
        if int(dut.event_valid.value):
            board.event(observed_event(dut), int(dut.ctrl_state.value))
            check_event_status(dut, board)
        await FallingEdge(dut.clk)

    return cycle


async def drain(dut, rng, board, cycle):
    """Stops the symbols and runs until every expected event came, with a watchdog on the last one."""
    drive_symbol(dut, rng, False)
    idle = 0
    while board.expected or idle < 40:
        before = board.events_seen
        await cycle()
        idle = 0 if board.events_seen != before else idle + 1
        assert idle < WATCHDOG_CYCLES, f"no event for {WATCHDOG_CYCLES} cycles, {len(board.expected)} missing"
    board.close_segment(complete=True)


async def start_clock(dut, rng):
    """Reset settles before the first clock edge, because every flop starts random."""
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    for _ in range(rng.randint(2, 5)):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def loops_random(dut):
    artm_only = bool(int(os.environ["CW_ARTM_ONLY"]))
    artm_acq = bool(int(os.environ.get("CW_ARTM_ACQ", "0")))
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    rng = random.Random(seed)
    # The ARTM acquisition fields, fine-phase steps and estimate steps have a generator of their own
    psp_rng = random.Random(seed + 4)
    epoch_span = (200, 1000) if artm_acq else (30, 200)
    # The discriminator enables have a generator of their own, so the other draws stay as they were
    disc_rng = random.Random(seed + 1)
    model = LoopModel()
    reference = ModelLoops()
    board = Scoreboard()
    source = SymbolSource(rng)
    num_symbols = 24000 if artm_acq else 2500
    resets = sorted(rng.sample(range(300, num_symbols - 300), 2))

    freq_aid = bool(int(os.environ["CW_FREQ_AID"]))
    # The slope draws have a generator of their own too
    slope_on = bool(int(os.environ["CW_PHASE_SLOPE"]))
    slope_rng = random.Random(seed + 2)
    config = random_config(rng, freq_aid=freq_aid)
    config["freq_disc_enable"] = disc_rng.getrandbits(1)
    add_slope_config(slope_rng, config, slope_on)
    if artm_only:
        config["mode"] = MODE_ARTM
    add_psp_config(psp_rng, config, artm_acq)
    drive_config(dut, config)
    dut.cfg_filler.value = rng.getrandbits(32)
    drive_symbol(dut, rng, False)
    await start_clock(dut, rng)

    timing = {"cycle": 0, "sent": deque(), "latency": [], "last_event": None, "spacing": []}
    state_counts = {name: 0 for name in (FREQ_ACQ, PHASE_ACQ, TRACK, LOCKED)}
    transitions = set()
    previous_state = FREQ_ACQ

    async def cycle():
        """Sample the outputs of the cycle, then move to the next one."""
        nonlocal previous_state
        sample_streams(dut, board)
        if int(dut.event_valid.value):
            state = int(dut.ctrl_state.value)
            board.event(observed_event(dut), state)
            if timing["sent"]:
                timing["latency"].append(timing["cycle"] - timing["sent"].popleft())
            if timing["last_event"] is not None:
                timing["spacing"].append(timing["cycle"] - timing["last_event"])
            timing["last_event"] = timing["cycle"]
            check_event_status(dut, board)
            state_counts[state] += 1
            transitions.add((previous_state, state))
            previous_state = state
        timing["cycle"] += 1
        await FallingEdge(dut.clk)

    count = rng.getrandbits(16)
    epoch = rng.getrandbits(1)
    until_epoch = rng.randint(*epoch_span)
    errors = None
    psp_step = None
    psp_edges = 0
    psp_hold = False
    psp_spend = False
    psp_passed_before = False
    cell_plan = "free"
    cell_target = "free"
    psp_targets = [0, 1, 2, 3, None]
    psp_turn = 0
    last_epoch_at = -EPOCH_SPACING - 1
    slope_edges = 0
    # Some PHASE_ACQ stays of the aid and slope runs keep the lock from the end of the dwell on, so that
    # locks held back by the slope rule run into the extended dwell. Own generator, the other draws stay.
    stretch_rng = random.Random(seed + 3)
    stretch_stay = None
    burst_left = 0
    sent = 0
    while sent < num_symbols:
        # Reset in mid-traffic, with a symbol in the first cycle after it
        if resets and sent == resets[0]:
            resets.pop(0)
            for _ in range(rng.randint(0, 12)):
                drive_symbol(dut, rng, False)
                await cycle()
            dut.rst_n.value = 0
            await cycle()
            board.close_segment(complete=False)
            board.clear()
            model.reset()
            reference.reset()
            timing["sent"].clear()
            timing["last_event"] = None
            previous_state = FREQ_ACQ
            for _ in range(rng.randint(1, 4)):
                await cycle()
            config = random_config(rng, freq_aid=freq_aid)
            config["freq_disc_enable"] = disc_rng.getrandbits(1)
            add_slope_config(slope_rng, config, slope_on)
            if artm_only:
                config["mode"] = MODE_ARTM
            add_psp_config(psp_rng, config, artm_acq)
            drive_config(dut, config)
            count = 0
            epoch = rng.getrandbits(1)
            dut.rst_n.value = 1
            gap = 0
        elif burst_left > 0:
            burst_left -= 1
            gap = rng.randint(0, 5)
        elif rng.random() < 0.04:
            burst_left = 2
            gap = rng.randint(40, 60)
        else:
            gap = rng.randint(12, 40)

        for _ in range(gap):
            drive_symbol(dut, rng, False)
            await cycle()

        # Epoch change on this symbol. Now and then a held lock gets an epoch that keeps the mode and rate and
        # puts the timing limit below its integrator, so the limit also ends locks in LOCKED.
        epoch_before = epoch
        until_epoch -= 1
        limit_in_lock = model.state == LOCKED and abs(model.timing_integral) > 1 and rng.random() < 0.03
        # The harness changes its configuration ports with the symbol, so in the ARTM acquisition runs, which
        # change epochs on nearby symbols, a new epoch waits until the symbols of the last one have surely
        # been taken
        epoch_free = not artm_acq or sent - last_epoch_at > EPOCH_SPACING
        if (until_epoch <= 0 or limit_in_lock) and epoch_free:
            until_epoch = rng.randint(*epoch_span)
            previous = config
            config = random_config(rng, config, freq_aid)
            config["freq_disc_enable"] = disc_rng.getrandbits(1)
            add_slope_config(slope_rng, config, slope_on)
            if artm_only:
                config["mode"] = MODE_ARTM
            add_psp_config(psp_rng, config, artm_acq, previous)
            if limit_in_lock:
                config.update({name: previous[name] for name in RESTART_KEY})
                config["timing_limit"] = abs(model.timing_integral) // 2
            drive_config(dut, config)
            epoch ^= 1
            dut.cfg_filler.value = rng.getrandbits(32)
        elif (slope_on and model.window_ends(config) and config["phase_slope_limit"] != 0
              and not (source.hold_lock and (stretch_stay == "spend" or model.dwell + 1 <= config["phase_dwell"]))
              and slope_rng.random() < 0.6):
            # The symbol ends a slope window: an epoch that changes only the limit puts it at |Sw + P(n)|
            # or one away
            errors = source.errors(config)
            total = abs(model.slope_sum + gain(errors[1], *config["gains"][0]))
            limit = total + slope_rng.choice([-1, 0, 0, 1])
            if 1 <= limit <= THETA_MASK:
                config = dict(config, phase_slope_limit=limit)
                drive_config(dut, config)
                epoch ^= 1
            slope_edges += 1
        elif (artm_acq and epoch_free and model.state != FREQ_ACQ and model.phase_integral != 0
              and psp_rng.random() < 0.001):
            # A restart of the rate while the ARTM acquisition has the integrator in use
            config = dict(config, counter_step=psp_rng.getrandbits(32))
            drive_config(dut, config)
            epoch ^= 1
        elif (artm_acq and model.psp_window_closes(config) and config["phase_slope_limit"] != 0
              and not (psp_hold and psp_spend) and epoch_free and psp_rng.random() < 0.8):
            # The symbol ends a fine-phase slope window: the limit goes to |Sp + step| or one away
            psp_step = psp_draws(psp_rng, source.locked)[0]
            limit = abs(model.psp_sum + psp_step) + psp_rng.choice([-1, 0, 0, 0, 1])
            if 1 <= limit:
                config = dict(config, phase_slope_limit=limit)
                drive_config(dut, config)
                epoch ^= 1
            psp_edges += 1

        # A held lock with a limit that no window meets either spends the whole extension or enters TRACK in
        # it (a window end in the extension gets the limit at its sum)
        if model.state == PHASE_ACQ and model.dwell == 0:
            stretch_stay = None
            if slope_on and freq_aid and errors is None and stretch_rng.random() < 0.3:
                stretch_stay = stretch_rng.choice(["spend", "edge"])
                until_epoch = max(until_epoch, config["phase_dwell"] + 4 * SLOPE_WINDOW)
                config = dict(config, phase_slope_limit=1, lock_on=min(config["lock_on"], 1 << 15))
                drive_config(dut, config)
                if epoch == epoch_before:
                    epoch ^= 1
        # Cells of the ARTM acquisition. Most acquisitions are steered: the cells before a target cell fail on
        # noise, the target passes on a held lock, and its lock is kept, so that slope windows end. The targets
        # take turns through cell 0, 1, 2, 3 and none. A passed cell then goes on to TRACK or gets a limit that no
        # window meets, so that the dwell extension runs out.
        steer_lock = False
        if artm_acq:
            in_cell = model.state == PHASE_ACQ and model.psp(config) and not model.passed
            steer = {}
            if in_cell and model.dwell == 0:
                if model.cell == 0:
                    cell_target = psp_targets[psp_turn % len(psp_targets)] if psp_rng.random() < 0.9 else "free"
                    psp_turn += 1
                if cell_target == "free":
                    cell_plan = "free"
                elif cell_target == model.cell:
                    cell_plan = "pass"
                    # A lock-on threshold that the held lock never dips under, and mostly room for two windows
                    steer = {"cell_dwell": psp_rng.randint(20, 60),
                             "cell_threshold": psp_rng.randint(1 << 13, 1 << 16),
                             "lock_on": psp_rng.randint(1 << 13, 1 << 15)}
                    if psp_rng.random() < 0.7:
                        steer["phase_dwell"] = (max(config["psp_gear_time"], steer["cell_dwell"]) + 2 * PSP_WINDOW
                                                + psp_rng.randint(0, 100))
                    steer["phase_slope_limit"] = (THETA_MASK if psp_rng.random() < 0.75
                                                  else psp_rng.randint(1 << 10, 1 << 16))
                else:
                    cell_plan = "fail"
                    # long enough for the next cell's own epoch
                    steer = {"cell_dwell": psp_rng.randint(EPOCH_SPACING + 2, 20),
                             "cell_threshold": psp_rng.randint(1 << 17, 1 << 18)}
            if model.passed and not psp_passed_before:
                psp_hold = cell_plan == "pass" or psp_rng.random() < 0.5
                psp_spend = (psp_hold and epoch_free and errors is None and psp_step is None
                             and psp_rng.random() < 0.25)
                if psp_spend:
                    until_epoch = max(until_epoch, config["phase_dwell"] + PSP_DWELL_EXTENSION + 100)
                    steer = {"phase_slope_limit": 1}
                elif psp_hold:
                    # no epoch until the two windows have had their chance
                    until_epoch = max(until_epoch, config["psp_gear_time"] + 2 * PSP_WINDOW + 50)
            if steer and epoch_free:
                config = dict(config, **steer)
                drive_config(dut, config)
                if epoch == epoch_before:
                    epoch ^= 1
            psp_passed_before = model.passed
            psp_hold = psp_hold and model.state == PHASE_ACQ and model.passed
            steer_lock = in_cell and cell_plan == "pass"
            source.hold_noise = in_cell and cell_plan == "fail"
        source.hold_lock = (stretch_stay is not None or psp_hold or steer_lock) and model.state == PHASE_ACQ
        corr_i, corr_q, timing_error, distance = errors if errors is not None else source.errors(config)
        errors = None
        symbol = {"count": count, "epoch": epoch, "parity": rng.getrandbits(1), "corr_i": corr_i,
                  "corr_q": corr_q, "timing_error": timing_error, "distance": distance}
        drawn_step, symbol["est"] = psp_draws(psp_rng, source.locked)
        symbol["psp_step"] = drawn_step if psp_step is None else psp_step
        psp_step = None
        result = send_symbol(dut, rng, model, reference, board, symbol, config)
        if epoch != epoch_before:
            last_epoch_at = sent
        timing["sent"].append(timing["cycle"])
        await cycle()
        count = (count + 1) & 0xFFFF
        sent += 1

    await drain(dut, rng, board, cycle)

    dut._log.info(
        "%d events, %d pulses, %d Eb/N0 reports, %d restarts in lock, states seen %s, transitions %s",
        board.totals["events"], board.totals["pulses"], board.totals["ebn0"], model.restarts_in_lock,
        state_counts, sorted(transitions),
    )
    dut._log.info(
        "latency %d to %d cycles, closest events %d cycles apart",
        min(timing["latency"]), max(timing["latency"]), min(timing["spacing"]),
    )
    for state in (FREQ_ACQ, PHASE_ACQ, TRACK, LOCKED):
        assert state_counts[state] > 0, f"state {state} never reached"
    assert (LOCKED, FREQ_ACQ) in transitions and (PHASE_ACQ, FREQ_ACQ) in transitions
    assert board.totals["pulses"] > 0
    assert model.restarts_in_lock > 0, "no restart while the phase integrator was in use"
    dut._log.info("%d parity flips, %d reacquisitions after a retry, %d locks after a retry",
                  board.totals["parity_flips"], model.retry_fallbacks, model.retry_locks)
    if artm_only and not artm_acq:
        assert board.totals["parity_flips"] > 0 and model.retry_fallbacks > 0 and model.retry_locks > 0
    dut._log.info("ARTM acquisition: %d decisions, %d nonzero slips, cells entered %s, passed %s, TRACK from %s, "
                  "%d reacquisitions after cell 2, %d after a pass (%d in the extension)", model.decisions,
                  model.nonzero_slips, model.cell_entries, model.cell_passes, model.cell_tracks,
                  model.cell_reacquisitions, model.pass_reacquisitions, model.extended_reacquisitions)
    dut._log.info("fine-phase slope: %d windows, %d at the limit, %d limits set at the sum, %d lock-ons held back, "
                  "%d TRACK entries with the rule on; %d geared symbols", model.psp_window_ends, model.psp_exact,
                  psp_edges, model.psp_blocked_locks, model.psp_slope_tracks, model.geared)
    if artm_acq:
        assert model.decisions > 0 and model.nonzero_slips > 0 and model.geared > 0
        assert min(model.cell_entries) > 0 and model.cell_passes[0] > 0 and min(model.cell_tracks) > 0
        assert model.cell_reacquisitions > 0 and model.pass_reacquisitions > 0 and model.extended_reacquisitions > 0
        assert model.psp_window_ends > 0 and model.psp_exact > 0 and model.psp_slope_tracks > 0
    dut._log.info("%d aid terms, %d lock-ons held back by the aid", model.aid_terms, model.aid_blocked_locks)
    dut._log.info("%d losses on the timing limit alone (%d in LOCKED), %d timing integrators cleared",
                  model.limit_losses, model.limit_losses_locked, model.timing_clears)
    assert model.limit_losses_locked > 0 and model.timing_clears > 0
    if freq_aid:
        assert model.aid_terms > 0 and model.aid_blocked_locks > 0
    dut._log.info("carrier phase cleared %d times; %d slope windows, %d at the limit, %d lock-ons held back by "
                  "the slope, %d TRACK entries with the rule on, %d window ends with the limit set to the sum",
                  model.theta_clears, model.slope_window_ends, model.slope_exact, model.slope_blocked_locks,
                  model.slope_tracks, slope_edges)
    assert model.theta_clears > 0
    dut._log.info("%d steps kept out of the slope windows after the aid, %d TRACK entries in the extended "
                  "phase dwell, %d dwell ends after the extension", model.slope_aid_steps, model.dwell_extended,
                  model.dwell_extension_spent)
    if slope_on:
        assert model.slope_window_ends > 0 and model.slope_exact > 0
        assert model.slope_blocked_locks > 0 and model.slope_tracks > 0
        assert model.dwell_extended > 0
    if slope_on and freq_aid:
        assert model.slope_aid_steps > 0 and model.dwell_extension_spent > 0


# Lock filters at lock_shift 15

SLOW_LOCK_SHIFT = 15
SLOW_HOLD_SYMBOLS = 300
SLOW_LOCK_ON = 1500
SLOW_LOCK_OFF = 1000


def slow_filter_config(rng, mode):
    config = random_config(rng)
    config.update(mode=mode, freq_dwell=3, phase_dwell=400, freq_aid_dwell=0, track_dwell=20,
                  lock_shift=SLOW_LOCK_SHIFT, lock_on=SLOW_LOCK_ON, lock_off=SLOW_LOCK_OFF, timing_limit=0,
                  freq_disc_enable=0, phase_slope_limit=0)
    return config


def slow_filter_errors(rng, stage, mode):
    """Lock filter inputs of a stage. A clean signal takes the metric past lock-on, a noisy hold has a mean
    well above lock-off but single symbols far below it, and a fade takes the metric down to lock-off."""
    top = DISTANCE_MAX if mode == MODE_ARTM else CORR_MAX
    if stage == "acquire":
        level, corr_q = top, rng.randint(-50, 50)
    elif stage == "hold":
        level, corr_q = rng.randint(0, top), rng.randint(-(CORR_MAX // 2), CORR_MAX // 2)
    else:
        level, corr_q = 0, rng.choice([CORR_MIN, CORR_MAX])
    if mode == MODE_ARTM:
        corr_i, distance = rng.randint(CORR_MIN, CORR_MAX), level
    else:
        corr_i, distance = rng.choice([-1, 1]) * level, rng.getrandbits(20)
    return corr_i, corr_q, rng.randint(-(1 << 12), 1 << 12), distance


@cocotb.test()
async def slow_lock_filters(dut):
    """Each round locks with lock_shift 15, holds LOCKED through noise that a filter of shift 0 would not ride
    out, and fades until the lock is lost. The symbol of the loss depends on every bit of the shift."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    model = LoopModel()
    reference = ModelLoops()
    board = Scoreboard()
    modes = (MODE_ARTM, 0)
    config = slow_filter_config(rng, modes[0])
    drive_config(dut, config)
    dut.cfg_filler.value = rng.getrandbits(32)
    drive_symbol(dut, rng, False)
    await start_clock(dut, rng)

    cycle = event_cycle(dut, board)

    count = rng.getrandbits(16)
    epoch = rng.getrandbits(1)
    fades = []
    for round_index, mode in enumerate(modes):
        if round_index:
            config = slow_filter_config(rng, mode)
            drive_config(dut, config)
            epoch ^= 1
        stage = "acquire"
        held = 0
        faded = 0
        while stage != "done":
            for _ in range(rng.randint(8, 20)):
                drive_symbol(dut, rng, False)
                await cycle()
            corr_i, corr_q, timing_error, distance = slow_filter_errors(rng, stage, mode)
            symbol = {"count": count, "epoch": epoch, "parity": rng.getrandbits(1), "corr_i": corr_i,
                      "corr_q": corr_q, "timing_error": timing_error, "distance": distance}
            state_before = model.state
            result = send_symbol(dut, rng, model, reference, board, symbol, config)
            await cycle()
            count = (count + 1) & 0xFFFF

            if stage == "acquire":
                assert result["pulse"] is None, f"round {round_index}: {result['pulse']} before the lock"
                if result["state_after"] == LOCKED:
                    stage = "hold"
            elif stage == "hold":
                assert result["state_after"] == LOCKED, f"round {round_index}: the model lost the lock in the hold"
                held += 1
                if held == SLOW_HOLD_SYMBOLS:
                    stage = "fade"
            else:
                faded += 1
                if result["pulse"] is not None:
                    assert state_before == LOCKED and result["pulse"] == "lock_loss"
                    fades.append(faded)
                    stage = "done"
                assert faded < 2000, f"round {round_index}: no lock loss in the fade"

    await drain(dut, rng, board, cycle)
    dut._log.info("%d events; lock lost after fades of %s symbols (ARTM at shift %d in LOCKED, SOQPSK-MIL at %d)",
                  board.totals["events"], fades, SLOW_LOCK_SHIFT + 1, SLOW_LOCK_SHIFT)


# Estimate sums beyond 2^26, and ties between window phases

ESTIMATE_ROUNDS = [
    # freq_dwell, k, steps per phase for tag parity 0 and 1. Phases 2 and 3 tie at 1300 * 65535 apart.
    (2600, 12, [(0xFFFF, 0xFFFF), (0xFFFF, 40000), (0, 0xFFFF), (0xFFFF, 0)]),
    # Every |D| ties at 0
    (2200, 15, [(0xFFFF, 0xFFFF)] * 4),
    # The sums restart at t = freq_dwell - 2^k
    (700, 9, [(3, 1), (1, 3), (2, 2), (0, 1)]),
    (5, 0, [(0, 0), (0, 0), (0, 0), (0, 0)]),
]


def estimate_config(rng, freq_dwell, length_log2):
    config = random_config(rng)
    config.update(mode=MODE_ARTM, freq_dwell=freq_dwell, phase_dwell=50, freq_aid_dwell=0, track_dwell=10,
                  lock_shift=0, lock_on=(1 << 20) - 1, lock_off=0, timing_limit=0, freq_disc_enable=0,
                  phase_slope_limit=0, artm_acq_enable=1, artm_est_length_log2=length_log2, psp_shift=3,
                  psp_gear_shift=2, cell_dwell=0, psp_gear_time=1, cell_threshold=(1 << 20) - 1)
    return config


@cocotb.test()
async def artm_estimate(dut):
    """Each round runs one FREQ_ACQ with the given steps, then fails the four cells at once and reacquires.
    Random rounds follow, with values from a small set so that window phases tie."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    model = LoopModel()
    reference = ModelLoops()
    board = Scoreboard()
    rounds = list(ESTIMATE_ROUNDS)
    for _ in range(6):
        steps = [(rng.choice([0, 1, 0x8000, 0xFFFF]), rng.choice([0, 1, 0x8000, 0xFFFF])) for _ in range(4)]
        rounds.append((rng.randint(1, 300), rng.randint(0, 9), steps))
    config = estimate_config(rng, rounds[0][0], rounds[0][1])
    drive_config(dut, config)
    dut.cfg_filler.value = rng.getrandbits(32)
    drive_symbol(dut, rng, False)
    await start_clock(dut, rng)

    cycle = event_cycle(dut, board)

    count = rng.getrandbits(16)
    epoch = rng.getrandbits(1)
    results = []
    for index, (freq_dwell, length_log2, steps) in enumerate(rounds):
        if index:
            config = dict(config, freq_dwell=freq_dwell, artm_est_length_log2=length_log2)
            drive_config(dut, config)
            epoch ^= 1
        decided = model.decisions
        while model.decisions == decided or model.state != FREQ_ACQ:
            for _ in range(rng.randint(12, 16)):
                drive_symbol(dut, rng, False)
                await cycle()
            parity = count & 1
            symbol = {"count": count, "epoch": epoch, "parity": parity, "corr_i": rng.randint(CORR_MIN, CORR_MAX),
                      "corr_q": rng.randint(CORR_MIN, CORR_MAX), "timing_error": rng.randint(-999, 999),
                      "distance": 0, "psp_step": rng.randint(PSP_STEP_MIN, PSP_STEP_MAX),
                      "est": [pair[parity] for pair in steps]}
            result = send_symbol(dut, rng, model, reference, board, symbol, config)
            await cycle()
            count = (count + 1) & 0xFFFF
        results.append((model.est_result, [model.est_sums[p][0] - model.est_sums[p][1] for p in range(4)]))

    await drain(dut, rng, board, cycle)
    for result, differences in results:
        dut._log.info("decision %s from D = %s", result, differences)
    first, differences = results[0]
    assert [first[0], first[2], first[4]] == [(p + EST_SLIP_OFFSET) % 4 for p in (2, 3, 1)]
    assert differences[2] == -differences[3] and abs(differences[2]) > 1 << 26
    tie, differences = results[1]
    assert differences == [0, 0, 0, 0] and [tie[0], tie[2], tie[4]] == [(p + EST_SLIP_OFFSET) % 4 for p in (0, 1, 2)]
    assert tie[1] == tie[3] == tie[5] == EST_FLIP_SENSE
    assert model.cell_entries[CELLS - 1] == len(rounds) and model.cell_reacquisitions == len(rounds)


# Cell judge on the last symbol of a dwell. With lock_shift 0 and C_q at 0 the lock metric of a symbol is its
# distance, so the bench places it exactly.

JUDGE_DWELL = 12
JUDGE_THRESHOLD = 1 << 16
# The cell judged on its last symbol and the lock metric there. Above the threshold the pass row comes before
# the dwell row, and at the threshold the cell fails.
JUDGE_ROUNDS = [
    (0, JUDGE_THRESHOLD + 1),
    (1, JUDGE_THRESHOLD + 1),
    (2, JUDGE_THRESHOLD),
    (2, JUDGE_THRESHOLD + 1),
    (3, JUDGE_THRESHOLD + 1),
    (3, JUDGE_THRESHOLD),
    (0, JUDGE_THRESHOLD),
]


def judge_config(rng):
    config = random_config(rng)
    config.update(mode=MODE_ARTM, freq_dwell=6, phase_dwell=JUDGE_DWELL + 8, freq_aid_dwell=0, track_dwell=10,
                  lock_shift=0, lock_on=(1 << 20) - 1, lock_off=0, timing_limit=0, freq_disc_enable=0,
                  phase_slope_limit=0, artm_acq_enable=1, artm_est_length_log2=0, psp_shift=3, psp_gear_shift=2,
                  cell_dwell=JUDGE_DWELL, psp_gear_time=1, cell_threshold=JUDGE_THRESHOLD)
    return config


@cocotb.test()
async def cell_judge_on_last_symbol(dut):
    """Each round fails the cells before its own at their dwell and judges its own cell on the last symbol of the
    dwell. A pass stays in the cell until the phase dwell reacquires, and a fail enters the next cell, or
    reacquires from cell 3."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    model = LoopModel()
    reference = ModelLoops()
    board = Scoreboard()
    config = judge_config(rng)
    drive_config(dut, config)
    dut.cfg_filler.value = rng.getrandbits(32)
    drive_symbol(dut, rng, False)
    await start_clock(dut, rng)

    cycle = event_cycle(dut, board)

    count = rng.getrandbits(16)
    epoch = rng.getrandbits(1)
    outcomes = []
    for cell, level in JUDGE_ROUNDS:
        judged = None
        while judged is None or model.state != FREQ_ACQ:
            for _ in range(rng.randint(8, 14)):
                drive_symbol(dut, rng, False)
                await cycle()
            judge = (model.state == PHASE_ACQ and model.cell == cell and not model.passed and
                     model.dwell + 1 == JUDGE_DWELL)
            symbol = {"count": count, "epoch": epoch, "parity": count & 1, "corr_i": rng.randint(CORR_MIN, CORR_MAX),
                      "corr_q": 0, "timing_error": rng.randint(-999, 999), "distance": level if judge else 0,
                      "psp_step": rng.randint(-20, 20), "est": [rng.randint(0, 255) for _ in range(4)]}
            result = send_symbol(dut, rng, model, reference, board, symbol, config)
            await cycle()
            count = (count + 1) & 0xFFFF
            if judge:
                judged = (model.state, model.cell, model.passed, result["pulse"])
                if level > JUDGE_THRESHOLD:
                    assert judged == (PHASE_ACQ, cell, True, None), f"cell {cell} did not pass on its last symbol"
                elif cell < CELLS - 1:
                    assert judged == (PHASE_ACQ, cell + 1, False, "cell"), f"cell {cell} did not fail at the threshold"
                else:
                    assert judged[0] == FREQ_ACQ and judged[3] == "reacquire", "cell 3 did not reacquire"
                outcomes.append((cell, level - JUDGE_THRESHOLD, judged))

    await drain(dut, rng, board, cycle)
    for cell, above, judged in outcomes:
        dut._log.info("cell %d judged %+d from the threshold on its last symbol: state %d, cell %d, passed %d, %s",
                      cell, above, *judged)
    assert len(outcomes) == len(JUDGE_ROUNDS)
