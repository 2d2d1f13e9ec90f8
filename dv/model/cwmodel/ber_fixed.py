"""Bit error rate of the bit-exact channel model against the floating-point detector."""

import argparse
import math
import multiprocessing
import sys
import time
from dataclasses import dataclass, field, fields, replace
from functools import lru_cache

import numpy as np

from . import artm, channel, fixed_channel, fixed_settings, float_detector, pcmfm, pulses, waveforms
from .ber import ebn0_at
from .fixed_detector import CellPlan
from .fixed_common import (DWELL_MAX, MODE_ARTM, MODE_PCMFM, MODE_SOQPSK_MIL, MODE_SOQPSK_TG, PSP_SLOPE_SUM_WIDTH,
                           SEQ_LOCKED, SEQ_TRACK, THETA_WIDTH)

MODE_CODES = {waveforms.SOQPSK_MIL: MODE_SOQPSK_MIL, waveforms.SOQPSK_TG: MODE_SOQPSK_TG,
              waveforms.PCM_FM: MODE_PCMFM, waveforms.ARTM_CPM: MODE_ARTM}
MODE_NAMES = {"soqpsk_mil": waveforms.SOQPSK_MIL, "soqpsk_tg": waveforms.SOQPSK_TG, "pcm_fm": waveforms.PCM_FM,
              "artm": waveforms.ARTM_CPM}
DEFAULT_POINTS = {
    waveforms.SOQPSK_MIL: (8.5, 9.0, 9.5),
    waveforms.SOQPSK_TG: (9.0, 9.5, 10.0),
    waveforms.PCM_FM: (7.0, 7.5, 8.0),
    waveforms.ARTM_CPM: (9.5, 10.0, 10.5),
}
BITS_PER_SYMBOL = {waveforms.ARTM_CPM: 2}

# Record m of PCM/FM carries the bit of data symbol m - 2
BIT_DELAY = {waveforms.PCM_FM: 2}

TRANSMIT_SPS = 16
MAX_PROCESSES = 3

# The ADC runs 6 dB below its nominal peak of 1400 LSB, because at the nominal peak the noise at 9 dB Eb/N0
# clips about one rail sample in twenty.
ADC_PEAK = 700.0

FRAME_SYMBOLS = 6000
SETTLE_SYMBOLS = 1024
TAIL_SYMBOLS = 64

# Every frame starts with symbols free of noise. It was needed while the SOQPSK trellis kept a single path
# class, which on noisy symbols now and then settled one symbol late, and stays so the figures compare.
PREAMBLE_SYMBOLS = 256

# A timing slip during settling is forgiven by scoring every frame at the symbol offset with the fewest errors.
# A slip inside the counted symbols still costs the bits on one side of it.
SLIPS = range(-2, 3)

# From acquisition the SOQPSK timing loop can settle some symbols away from the start before the first lock,
# which a frame sync would take out, so those frames are scored over a wider search.
ACQUIRE_SLIPS = range(-TAIL_SYMBOLS, TAIL_SYMBOLS + 1)

# ARTM in tracking takes cell 0 with no slip and no flip in place of the estimate, which is right on these frames
ARTM_RIGHT_CELL = CellPlan((0, 1, 2), (0, 0, 0), None)


@dataclass(frozen=True)
class FrameLayout:
    symbols: int = FRAME_SYMBOLS
    settle: int = SETTLE_SYMBOLS
    tail: int = TAIL_SYMBOLS
    preamble: int = PREAMBLE_SYMBOLS

    @property
    def counted(self):
        return self.symbols - self.settle - self.tail


@dataclass(frozen=True)
class Point:
    mode: str
    ebn0_db: float
    samples_per_symbol: float = 4.0
    fixed: bool = True
    index: float = waveforms.PCM_FM_NOMINAL_INDEX
    table_index: float = waveforms.PCM_FM_NOMINAL_INDEX
    acquire: bool = False
    former: bool = False


@dataclass
class Tally:
    frames: int = 0
    bits: int = 0
    float_errors: int = 0
    fixed_errors: int = 0
    lock_events: int = 0
    slipped_frames: int = 0
    unlocked_frames: int = 0
    low_metric_frames: int = 0
    adc_clips: int = 0
    agc_saturations: int = 0
    seconds: float = 0.0
    traces: list = field(default_factory=list)

    def add(self, other):
        for item in fields(self):
            setattr(self, item.name, getattr(self, item.name) + getattr(other, item.name))

    @property
    def float_ber(self):
        return self.float_errors / self.bits if self.bits else math.nan

    @property
    def fixed_ber(self):
        return self.fixed_errors / self.bits if self.bits else math.nan


# Channel settings


@lru_cache(maxsize=None)
def channel_config(mode, samples_per_symbol, adc_peak=ADC_PEAK, acquire=False):
    """soqpsk_config with the sequencer taken straight to LOCKED and the FLL frozen, or with acquire the
    recommended settings unchanged, so the channel starts in FREQ_ACQ and acquires on its own.

    With one-symbol dwells, no frequency aid and zero thresholds the sequencer is in LOCKED from symbol 3 on, so
    the loops run with their tracking gains and every frame measures the detector rather than acquisition. A
    zero lock_off_threshold also keeps the still empty lock filters from declaring a loss, and a zero
    timing_limit keeps the timing jitter at low Eb/N0 from declaring one. The FLL would pick
    up part of the modulation in the few samples it runs, so it is frozen.
    """
    config = fixed_settings.soqpsk_config(MODE_CODES[mode], samples_per_symbol, adc_peak=adc_peak)
    if acquire:
        return config
    return config.copy(freq_dwell=1, freq_aid_dwell=0, lock_on_threshold=0, lock_off_threshold=0, track_dwell=1,
                       fll_shift=31, timing_limit=0)


@lru_cache(maxsize=None)
def pcmfm_channel_config(samples_per_symbol, table_index, acquire, adc_peak=ADC_PEAK):
    """PCM/FM settings for the tables of table_index. With acquire the channel starts in FREQ_ACQ with the
    normal dwells and thresholds, otherwise it goes straight to LOCKED as channel_config does."""
    config = fixed_settings.pcmfm_config(table_index, samples_per_symbol, adc_peak=adc_peak)
    if acquire:
        return config
    return config.copy(freq_dwell=1, lock_on_threshold=0, lock_off_threshold=0, track_dwell=1, fll_shift=31)


@lru_cache(maxsize=None)
def artm_channel_config(samples_per_symbol, acquire, adc_peak=ADC_PEAK, former=False):
    """ARTM settings, with the ARTM acquisition unless former. Unless acquire the channel goes straight to
    LOCKED as channel_config does.

    With the ARTM acquisition the channel enters cell 0 after one symbol (run_frame forces its plan), passes it
    on the first positive lock metric, and clears both slope windows of 256 symbols each, so per-survivor phase
    runs in PHASE_ACQ for about 512 symbols and the fine phases are frozen from TRACK on, as in any lock. The
    channel is in LOCKED before symbol 600. A cell dwell at its maximum keeps the channel in cell 0."""
    config = fixed_settings.artm_config(int(samples_per_symbol), adc_peak=adc_peak, artm_acq_enable=int(not former))
    if acquire:
        return config
    config = config.copy(freq_dwell=1, lock_on_threshold=0, lock_off_threshold=0, track_dwell=1, fll_shift=31,
                         timing_limit=0)
    if former:
        return config
    return config.copy(cell_dwell=DWELL_MAX, cell_threshold=0, phase_slope_limit=1 << PSP_SLOPE_SUM_WIDTH)


def lock_off_threshold(point, adc_peak=ADC_PEAK):
    """LOCK_OFF_THRESHOLD of the recommended settings of the point's mode and rate."""
    if point.mode == waveforms.PCM_FM:
        config = pcmfm_channel_config(point.samples_per_symbol, point.table_index, True, adc_peak)
    elif point.mode == waveforms.ARTM_CPM:
        config = artm_channel_config(point.samples_per_symbol, True, adc_peak, point.former)
    else:
        config = channel_config(point.mode, point.samples_per_symbol, adc_peak, True)
    return config.lock_off_threshold


@lru_cache(maxsize=None)
def pcmfm_float_detector(table_index):
    return pcmfm.PcmfmDetector(pcmfm.design_tables(table_index), traceback_depth=fixed_settings.TRACEBACK_DEPTH)


@lru_cache(maxsize=None)
def artm_float_detector():
    return artm.ArtmDetector(traceback_depth=fixed_settings.ARTM_TRACEBACK_DEPTH, known_start=False)


@lru_cache(maxsize=None)
def float_pulses(mode):
    return pulses.soqpsk_pulses(mode, float_detector.INTERPOLANTS_PER_SYMBOL)


def frame_rng(seed, point, frame):
    noise_key = 0 if math.isinf(point.ebn0_db) else round(100 * point.ebn0_db) % (1 << 32)
    key = [seed, MODE_CODES[point.mode], round(100 * point.samples_per_symbol), noise_key, frame]
    if point.mode == waveforms.PCM_FM:
        key.append(round(1000 * point.index))
    return np.random.default_rng(key)


# One frame


def run_frame(point, frame, layout=FrameLayout(), seed=1, adc_peak=ADC_PEAK, trace=False):
    """Errors of both detectors over the counted symbols of one frame.

    Every bit of the model output carries its symbol, and with ideal timing at the input the interpolator
    places interpolant 4n on the start of symbol n, so bit n is sent bit n unless the timing loop slipped.
    ARTM hands out two bits a symbol, bits 2n and 2n + 1 for symbol n.
    """
    start = time.process_time()
    rng = frame_rng(seed, point, frame)
    width = BITS_PER_SYMBOL.get(point.mode, 1)
    bits = rng.integers(0, 2, width * layout.symbols).astype(np.int8)
    pcm = point.mode == waveforms.PCM_FM
    cpm = point.mode == waveforms.ARTM_CPM
    sent = waveforms.transmit(point.mode, bits, TRANSMIT_SPS, index=point.index if pcm else None)
    config = channel.ChannelConfig(output_sps=point.samples_per_symbol, adc_peak=None)
    received = channel.apply_channel(sent, config).samples

    # noise from the end of the preamble on
    if not math.isinf(point.ebn0_db):
        noisy = channel.apply_channel(sent, replace(config, ebn0_db=point.ebn0_db), rng).samples
        noise = noisy - received
        noise[: math.ceil(layout.preamble * point.samples_per_symbol)] = 0
        received = received + noise

    counted = slice(width * layout.settle, width * (layout.symbols - layout.tail))
    tally = Tally(frames=1, bits=width * layout.counted)

    # float detector on ideal interpolants
    interpolants = float_detector.ideal_interpolants(received, point.samples_per_symbol)
    if pcm:
        decided = pcmfm_float_detector(point.table_index).detect(interpolants, layout.symbols).bits
    elif cpm:
        decided = artm_float_detector().detect(interpolants, layout.symbols).bits
    else:
        detector = float_detector.SoqpskPamDetector(float_pulses(point.mode), fixed_settings.TRACEBACK_DEPTH)
        decided = detector.detect(interpolants, layout.symbols).bits
    tally.float_errors = int(np.count_nonzero(decided[counted] != bits[counted]))

    # bit-exact channel on the ADC codes of the same signal
    if point.fixed:
        codes, tally.adc_clips = channel.adc(received, adc_peak)
        samples = list(zip(codes.real.astype(np.int64).tolist(), codes.imag.astype(np.int64).tolist()))
        if pcm:
            config = pcmfm_channel_config(point.samples_per_symbol, point.table_index, point.acquire, adc_peak)
            short = config.tap_count[0] < fixed_settings.PCMFM_FULL_WINDOWS[0]
            image = fixed_settings.pcmfm_coefficient_image(short)
        elif cpm:
            config = artm_channel_config(point.samples_per_symbol, point.acquire, adc_peak, point.former)
            image = fixed_settings.artm_coefficient_image()
        else:
            config = channel_config(point.mode, point.samples_per_symbol, adc_peak, point.acquire)
            image = fixed_settings.coefficient_image()
        plan = ARTM_RIGHT_CELL if cpm and not (point.acquire or point.former) else None
        result = fixed_channel.run_channel(samples, config, image, trace=True, forced_plan=plan)
        delay = width * BIT_DELAY.get(point.mode, 0)
        last = counted.stop - 1 + delay
        if len(result.bits) <= last or result.bits[last].symbol != last // width:
            raise RuntimeError(f"{point}, frame {frame}: symbol {last // width} was not handed out as bit {last}")
        output = result.bit_values[counted.start + delay : counted.stop + delay]
        slips = ACQUIRE_SLIPS if point.acquire and not pcm else SLIPS
        errors = {slip: int(np.count_nonzero(
                      output != bits[counted.start + width * slip : counted.stop + width * slip]))
                  for slip in slips}
        slip = min(slips, key=lambda slip: (errors[slip], abs(slip)))
        tally.fixed_errors = errors[slip]
        if trace:
            sent = bits[counted.start + width * slip : counted.stop + width * slip]
            tally.traces = [frame_trace(point, frame, result, config, layout, output, sent, slip,
                                        tally.float_errors)]
        tally.slipped_frames = int(slip != 0)
        tally.lock_events = result.lock_losses + result.reacquisitions + result.parity_flips
        counted_states = result.trace.states[layout.settle : layout.symbols - layout.tail]
        tally.unlocked_frames = int(not np.all(np.isin(counted_states, (SEQ_TRACK, SEQ_LOCKED))))

        # a dip that the recommended lock-off threshold would have taken for a loss of lock
        metric = result.trace.lock_metric[layout.settle : layout.symbols - layout.tail]
        tally.low_metric_frames = int(min(metric) < lock_off_threshold(point, adc_peak))
        tally.agc_saturations = result.agc_saturations

    tally.seconds = time.process_time() - start
    return tally


def signed(value, width=THETA_WIDTH):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def frame_trace(point, frame, result, config, layout, output, sent, slip, float_errors):
    """Loop state of one frame of the bit-exact channel, for --trace.

    The carrier is read as the NCO frequency plus the turn of Theta over the 64 symbols before a symbol, in
    percent of the symbol rate, and the carrier phase as the NCO phase plus the turn R of the record, in turns.
    Both are 0 on the frames of this script. I_timing is in ppm of counter_step, and the timing is the place of
    the on-time interpolant in symbols from the start of its symbol, less the slip."""
    trace = result.trace
    sps = point.samples_per_symbol
    states = np.array(trace.states)
    first, last = layout.settle, layout.symbols - layout.tail

    # entry of the lock that runs to the end of the frame
    held = np.isin(states, (SEQ_TRACK, SEQ_LOCKED))
    outside = np.flatnonzero(~held[:last])
    entry = int(outside[-1]) + 1 if outside.size else 0
    locked = np.flatnonzero(states == SEQ_LOCKED)
    first_lock = int(locked[0]) if locked.size else None

    def carrier(n):
        frequency = signed(trace.nco_frequency[trace.basepoints[n]]) / 2**32 * sps
        turn = signed(trace.theta[n - 1] - trace.theta[max(n - 65, 0)]) / 2**32 / min(64, max(n - 1, 1))
        return 100 * frequency, 100 * turn

    def phase(n):
        return (trace.nco_phase[trace.basepoints[n]] + trace.record_turn[n]) % 2**32 / 2**32

    timing_integrator = np.array([event.timing_integrator for event in trace.events]) / config.counter_step * 1e6
    counted_timing = timing_integrator[first:last]
    carrier_phase = np.unwrap(2 * np.pi * np.array([phase(n) for n in range(first, last)])) / (2 * np.pi)
    position = np.array([(trace.basepoints[n] + trace.interpolant_mu[4 * n] / 2**16) / sps - n - slip
                         for n in range(first, last)])

    # errors in bursts at least 32 symbols apart
    wrong = np.flatnonzero(output != sent)
    bursts = 0 if wrong.size == 0 else 1 + int(np.count_nonzero(np.diff(wrong) > 32))
    nco_entry, theta_entry = carrier(entry) if entry > 0 else (math.nan, math.nan)
    nco_end, theta_end = carrier(last - 1)
    return dict(
        mode=point.mode, ebn0=point.ebn0_db, frame=frame, float_errors=float_errors, fixed_errors=int(wrong.size),
        bursts=bursts, slip=slip, first_lock=first_lock, entry=entry,
        attempts=result.lock_losses + result.reacquisitions + 1,
        carrier_entry=nco_entry + theta_entry, nco_entry=nco_entry, theta_entry=theta_entry,
        carrier_end=nco_end + theta_end, fll=signed(result.fll_frequency) / 2**32 * sps * 100,
        timing_entry=float(timing_integrator[entry]), timing_mean=float(counted_timing.mean()),
        timing_peak=float(np.abs(counted_timing).max()),
        phase=float(carrier_phase[0] % 1), quarter_turns=float((carrier_phase.max() - carrier_phase.min()) * 4),
        timing=float(position.mean()), timing_rms=float(position.std()),
    )


def format_trace(t):
    lock = "never" if t["first_lock"] is None else f"{t['first_lock']}"
    return (f"trace {t['mode']} {t['ebn0']:.2f} dB frame {t['frame']}: errors {t['float_errors']} float, "
            f"{t['fixed_errors']} fixed in {t['bursts']} bursts, slip {t['slip']:+d}, first lock {lock}, "
            f"held from {t['entry']} (attempt {t['attempts']}), carrier at TRACK {t['carrier_entry']:+.3f} % "
            f"(NCO {t['nco_entry']:+.3f}, Theta {t['theta_entry']:+.3f}), at the end {t['carrier_end']:+.4f} %, "
            f"F_fll {t['fll']:+.3f} %, I_timing at TRACK {t['timing_entry']:+.0f} ppm, counted mean "
            f"{t['timing_mean']:+.0f} peak {t['timing_peak']:.0f} ppm, phase {t['phase']:.3f} turn, span "
            f"{t['quarter_turns']:.2f} quarter turns, timing {t['timing']:+.3f} rms {t['timing_rms']:.3f} symbol")


def _run_job(job):
    point, frame, layout, seed, adc_peak, trace = job
    return point, run_frame(point, frame, layout, seed, adc_peak, trace)


def measure(points, bits, layout=FrameLayout(), seed=1, adc_peak=ADC_PEAK, processes=MAX_PROCESSES,
            report=None, trace=None, first_frame=0):
    """Tally per point over whole frames, at least `bits` counted bits each. report(point, tally) is called
    as each point completes, and trace(record) for every frame of a fixed point if given. With first_frame
    only the frames from there on run, so a run can be completed in parts."""
    frames = {point: math.ceil(bits / (BITS_PER_SYMBOL.get(point.mode, 1) * layout.counted)) - first_frame
              for point in points}
    jobs = [(point, frame, layout, seed, adc_peak, trace is not None) for point in points
            for frame in range(first_frame, first_frame + frames[point])]
    tallies = {point: Tally() for point in points}

    def collect(results):
        for point, tally in results:
            if trace is not None:
                for record in tally.traces:
                    trace(record)
            tallies[point].add(tally)
            if report is not None and tallies[point].frames == frames[point]:
                report(point, tallies[point])

    processes = max(1, min(processes, MAX_PROCESSES))
    if processes == 1:
        collect(map(_run_job, jobs))
    else:
        with multiprocessing.Pool(processes) as pool:
            collect(pool.imap_unordered(_run_job, jobs))
    return tallies


# Results


def mode_rows(mode, tallies):
    return sorted(((p, t) for p, t in tallies.items() if p.mode == mode), key=lambda row: row[0].ebn0_db)


def point_loss(ebn0_db, fixed_ber, float_points):
    """Extra Eb/N0 the float detector needs to reach the fixed BER measured at ebn0_db."""
    if not fixed_ber > 0:
        return None
    ebn0 = [e for e, _ in float_points]
    rates = [b for _, b in float_points]
    reached = ebn0_at(ebn0, rates, fixed_ber)
    return None if reached is None else ebn0_db - reached


def evaluate(mode, tallies, target, tolerance):
    """Print the crossings of one waveform and return the list of failures."""
    rows = mode_rows(mode, tallies)
    float_points = [(p.ebn0_db, t.float_ber) for p, t in rows]
    fixed_points = [(p.ebn0_db, t.fixed_ber) for p, t in rows if p.fixed]
    float_crossing = ebn0_at(*zip(*float_points), target) if len(float_points) > 1 else None
    fixed_crossing = ebn0_at(*zip(*fixed_points), target) if len(fixed_points) > 1 else None
    failures = []

    for name, crossing in (("float detector", float_crossing), ("fixed model", fixed_crossing)):
        if crossing is not None:
            print(f"{mode}: {name} reaches BER {target:g} at {crossing:.2f} dB")

    if len(fixed_points) > 1:
        if float_crossing is None or fixed_crossing is None:
            failures.append(f"{mode}: BER {target:g} is not bracketed by the measured points")
        else:
            difference = fixed_crossing - float_crossing
            print(f"{mode}: difference at BER {target:g} is {difference:+.2f} dB")
            if abs(difference) > tolerance:
                failures.append(f"{mode}: difference {difference:+.2f} dB is outside {tolerance:.2f} dB")
    elif fixed_points:
        # a single fixed point is judged by its own loss against the float curve
        ebn0_db, fixed_ber = fixed_points[0]
        loss = point_loss(ebn0_db, fixed_ber, float_points)
        if loss is None:
            failures.append(f"{mode}: the float points do not bracket the fixed BER at {ebn0_db:.2f} dB")
        else:
            print(f"{mode}: loss at {ebn0_db:.2f} dB is {loss:+.2f} dB")
            if abs(loss) > tolerance:
                failures.append(f"{mode}: loss {loss:+.2f} dB is outside {tolerance:.2f} dB")
    return failures


def format_row(point, tally, float_points):
    fixed = f"{tally.fixed_errors:8d} {tally.fixed_ber:10.3e}" if point.fixed else f"{'-':>8} {'-':>10}"
    loss = point_loss(point.ebn0_db, tally.fixed_ber, float_points) if point.fixed else None
    loss = f"{loss:+8.2f}" if loss is not None else f"{'-':>8}"
    return (f"{point.mode:>10} {point.samples_per_symbol:5.2f} {point.ebn0_db:7.2f} {tally.float_errors:8d} "
            f"{tally.float_ber:10.3e} {fixed} {tally.bits:9d} {loss} {tally.slipped_frames:5d} "
            f"{tally.lock_events:5d} {tally.unlocked_frames:5d} {tally.low_metric_frames:5d} {tally.adc_clips:6d} {tally.agc_saturations:6d} {tally.seconds:8.0f}")


HEADER = (f"{'mode':>10} {'sps':>5} {'Eb/N0':>7} {'float':>8} {'float BER':>10} {'fixed':>8} {'fixed BER':>10} "
          f"{'bits':>9} {'loss dB':>8} {'slips':>5} {'lock':>5} {'out':>5} {'dips':>5} {'clips':>6} {'agc':>6} {'cpu s':>8}")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.ber_fixed", description=__doc__)
    parser.add_argument("--mode", nargs="+", default=["soqpsk_mil", "soqpsk_tg"], choices=tuple(MODE_NAMES))
    parser.add_argument("--bits", type=float, default=1e6, help="counted bits per point, at least")
    parser.add_argument("--ebn0", type=float, nargs="+", help="points for both detectors (inf for no noise)")
    parser.add_argument("--float-ebn0", type=float, nargs="*", default=[],
                        help="points for the float detector only")
    parser.add_argument("--sps", type=float, default=4.0, help="samples per symbol at the channel input")
    parser.add_argument("--adc-peak", type=float, default=ADC_PEAK)
    parser.add_argument("--frame-symbols", type=int, default=FRAME_SYMBOLS)
    parser.add_argument("--settle", type=int, default=SETTLE_SYMBOLS)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--first-frame", type=int, default=0,
                        help="skip the frames before this one, to complete a run in parts")
    parser.add_argument("--processes", type=int, default=MAX_PROCESSES, choices=range(1, MAX_PROCESSES + 1))
    parser.add_argument("--target", type=float, default=1e-4)
    parser.add_argument("--tolerance", type=float, default=0.25)
    parser.add_argument("--index", type=float, default=waveforms.PCM_FM_NOMINAL_INDEX,
                        help="PCM/FM modulation index of the signal")
    parser.add_argument("--table-index", type=float, help="PCM/FM index of the tables (default --index)")
    parser.add_argument("--acquire", action="store_true",
                        help="acquire with the recommended sequencer settings instead of starting in LOCKED")
    parser.add_argument("--artm-former", action="store_true",
                        help="ARTM with the former acquisition (ARTM_ACQ.ENABLE = 0)")
    parser.add_argument("--trace", action="store_true",
                        help="print the lock, the loops and the errors of every frame of the fixed channel")
    args = parser.parse_args(argv)
    args.mode = [MODE_NAMES[name] for name in args.mode]
    table_index = args.index if args.table_index is None else args.table_index
    extra = dict(index=args.index, table_index=table_index, acquire=args.acquire, former=args.artm_former)

    layout = FrameLayout(args.frame_symbols, args.settle, TAIL_SYMBOLS, min(PREAMBLE_SYMBOLS, args.settle))
    if layout.counted <= 0:
        parser.error("the frame has no symbols left after the settling and tail symbols")
    points = []
    for mode in args.mode:
        fixed = args.ebn0 if args.ebn0 else DEFAULT_POINTS[mode]
        points += [Point(mode, ebn0, args.sps, **extra) for ebn0 in fixed]
        points += [Point(mode, ebn0, args.sps, fixed=False, **extra) for ebn0 in args.float_ebn0
                   if ebn0 not in fixed]

    print(f"{int(args.bits)} bits per point in frames of {layout.symbols} symbols, noise from symbol "
          f"{layout.preamble}, symbols {layout.settle} to {layout.symbols - layout.tail - 1} counted, "
          f"ADC peak {args.adc_peak:g} LSB, {args.processes} processes")
    print(HEADER)
    wall = time.time()

    def report(point, tally):
        print(format_row(point, tally, []), flush=True)

    def trace(record):
        print(format_trace(record), flush=True)

    tallies = measure(points, int(args.bits), layout, args.seed, args.adc_peak, args.processes, report,
                      trace if args.trace else None, args.first_frame)

    print()
    print(HEADER)
    failures = []
    for mode in args.mode:
        rows = mode_rows(mode, tallies)
        float_points = [(p.ebn0_db, t.float_ber) for p, t in rows]
        for point, tally in rows:
            print(format_row(point, tally, float_points))
    for mode in args.mode:
        failures += evaluate(mode, tallies, args.target, args.tolerance)
    print(f"wall time {time.time() - wall:.0f} s")

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
