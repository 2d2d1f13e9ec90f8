"""Lock times of the bit-exact channel over random starts (python -m cwmodel.acquisition, make acquisition)."""

import argparse
import multiprocessing
import sys
import time
from dataclasses import dataclass
from typing import Callable

import numpy as np

from . import channel, fixed_channel, fixed_common, fixed_settings, waveforms

LOCK_TARGET = 3000
FREQUENCY_OFFSET_MAX = 0.02
RATE_ERROR_PPM = 100
SAMPLES_PER_SYMBOL = (4, 8)
CHUNK_SYMBOLS = 50

# A declared lock counts only if the channel holds it and has found the carrier and the symbol rate. The
# decided-correlation lock metric is biased upwards on a channel that is not locked, so a count of declared
# locks alone overstates acquisition.
HOLD_SYMBOLS = 1000
FREQUENCY_TOLERANCE = 0.001
RATE_TOLERANCE_PPM = 300


@dataclass(frozen=True)
class Mode:
    waveform: str
    settings: Callable  # samples_per_symbol -> ChannelConfig
    image: Callable  # samples_per_symbol -> coefficient RAM image
    scale: Callable  # samples_per_symbol -> decided correlation amplitude
    index: float | None = None  # PCM/FM modulation index of the signal and of the tables


def _soqpsk(mode):
    def settings(samples_per_symbol):
        return fixed_settings.soqpsk_config(mode, samples_per_symbol)

    return settings


def _soqpsk_image(samples_per_symbol):
    return fixed_settings.coefficient_image()


def _soqpsk_scale(mode):
    def scale(samples_per_symbol):
        return fixed_settings.detector_scales(mode)["correlation"]

    return scale


def _pcmfm_settings(index):
    def settings(samples_per_symbol):
        return fixed_settings.pcmfm_config(index, samples_per_symbol)

    return settings


# The short windows go with 4 samples per symbol, as in pcmfm_config
def _pcmfm_image(samples_per_symbol):
    return fixed_settings.pcmfm_coefficient_image(samples_per_symbol <= 4)


def _pcmfm_scale(index):
    def scale(samples_per_symbol):
        return fixed_settings.pcmfm_scales(index, short=samples_per_symbol <= 4)["correlation"]

    return scale


def _pcmfm(index):
    return Mode(waveforms.PCM_FM, _pcmfm_settings(index), _pcmfm_image, _pcmfm_scale(index), index)


# PCM/FM at an index far from 0.7, each with the tables of its own index
PCMFM_CORNER_INDICES = (0.55, 0.9)

# A mode joins once the channel model runs it
MODES = {
    waveforms.SOQPSK_MIL: Mode(waveforms.SOQPSK_MIL, _soqpsk(fixed_common.MODE_SOQPSK_MIL), _soqpsk_image,
                               _soqpsk_scale(fixed_common.MODE_SOQPSK_MIL)),
    waveforms.SOQPSK_TG: Mode(waveforms.SOQPSK_TG, _soqpsk(fixed_common.MODE_SOQPSK_TG), _soqpsk_image,
                              _soqpsk_scale(fixed_common.MODE_SOQPSK_TG)),
    waveforms.PCM_FM: _pcmfm(waveforms.PCM_FM_NOMINAL_INDEX),
} | {f"{waveforms.PCM_FM}_h{index}": _pcmfm(index) for index in PCMFM_CORNER_INDICES}


@dataclass
class Start:
    index: int
    samples_per_symbol: int
    frequency_offset: float
    rate_error_ppm: float
    carrier_phase: float
    timing_offset: float


@dataclass
class Outcome:
    start: Start
    lock_symbol: int | None
    held: bool = False
    frequency_error: float | None = None
    rate_ppm: float | None = None
    freq_acq_errors: tuple = ()

    @property
    def true_lock(self):
        return self.lock_symbol is not None and self.held


def draw_start(index, seed):
    """The first four starts take the offset extremes at both rates, the rest draw the offset uniformly."""
    rng = np.random.default_rng([seed, index])
    samples_per_symbol = SAMPLES_PER_SYMBOL[index % len(SAMPLES_PER_SYMBOL)]
    if index < 4:
        frequency_offset = FREQUENCY_OFFSET_MAX if index < 2 else -FREQUENCY_OFFSET_MAX
    else:
        frequency_offset = float(rng.uniform(-FREQUENCY_OFFSET_MAX, FREQUENCY_OFFSET_MAX))
    rate_error_ppm = float(rng.choice((-RATE_ERROR_PPM, RATE_ERROR_PPM)))
    return Start(index, samples_per_symbol, frequency_offset, rate_error_ppm, float(rng.uniform(0, 2 * np.pi)),
                 float(rng.uniform(0, 1)))


def received_words(mode, start, num_symbols, ebn0_db, seed):
    rng = np.random.default_rng([seed, start.index, 1])
    bits = rng.integers(0, 2, num_symbols).astype(np.int8)
    sent = waveforms.transmit(MODES[mode].waveform, bits, 16, index=MODES[mode].index)
    config = channel.ChannelConfig(carrier_phase=start.carrier_phase, frequency_offset=start.frequency_offset,
                                   timing_offset=start.timing_offset, rate_error_ppm=start.rate_error_ppm,
                                   ebn0_db=ebn0_db, output_sps=start.samples_per_symbol, adc_peak=None)
    received = channel.apply_channel(sent, config, rng).samples
    codes, _ = channel.adc(received, fixed_settings.ADC_PEAK)
    return [(int(s.real), int(s.imag)) for s in codes]


def freq_acq_errors(channel_model, start, loop_delay):
    """Carrier error in cycles per symbol at the end of every FREQ_ACQ, taken where the NCO first uses the
    last correction of that state."""
    trace = channel_model.trace
    states = trace.states
    errors = []
    for symbol in range(len(states) - 1):
        if states[symbol] != fixed_common.SEQ_FREQ_ACQ or states[symbol + 1] == fixed_common.SEQ_FREQ_ACQ:
            continue
        application = trace.application_index.get(symbol + loop_delay)
        if application is None or application + fixed_common.FLL_DELAY >= len(trace.nco_frequency):
            break
        frequency = trace.nco_frequency[application + fixed_common.FLL_DELAY]
        errors.append(frequency / 2**32 * start.samples_per_symbol - start.frequency_offset)
    return tuple(errors)


def first_lock(channel_model):
    for symbol, state in enumerate(channel_model.trace.states):
        if state == fixed_common.SEQ_LOCKED:
            return symbol
    return None


def run_start(job):
    mode, index, seed, ebn0_db, target = job[:5]
    settings = job[5] if len(job) > 5 else None
    start = job[6] if len(job) > 6 else draw_start(index, seed)
    words = received_words(mode, start, target + HOLD_SYMBOLS + CHUNK_SYMBOLS, ebn0_db, seed)
    config = MODES[mode].settings(start.samples_per_symbol)
    if settings:
        config = config.copy(**settings(config.mode, start.samples_per_symbol))
    delay = fixed_common.loop_delay(config.mode)
    model = fixed_channel.FixedChannel(config, MODES[mode].image(start.samples_per_symbol))

    # Run on to the end of the hold window after the first locked symbol
    chunk = CHUNK_SYMBOLS * start.samples_per_symbol
    lock = None
    for first in range(0, len(words), chunk):
        model.feed(words[first : first + chunk])
        if lock is None:
            lock = first_lock(model)
            if lock is not None and lock > target:
                break
        if lock is not None and len(model.trace.states) >= lock + HOLD_SYMBOLS:
            break
    if lock is None or lock > target:
        return Outcome(start, lock, freq_acq_errors=freq_acq_errors(model, start, delay))

    # Compare the loops with the channel
    trace = model.trace
    frequency_error = trace.nco_frequency[-1] / 2**32 * start.samples_per_symbol - start.frequency_offset
    rate_ppm = trace.events[-1].timing_integrator / config.counter_step * 1e6
    held = (all(state == fixed_common.SEQ_LOCKED for state in trace.states[lock : lock + HOLD_SYMBOLS])
            and abs(frequency_error) < FREQUENCY_TOLERANCE
            and abs(rate_ppm - start.rate_error_ppm) < RATE_TOLERANCE_PPM)
    return Outcome(start, lock, held, frequency_error, rate_ppm, freq_acq_errors(model, start, delay))


# Starts that every run repeats: the timing half a symbol off at both offset extremes and both rates
FIXED_STARTS = tuple(Start(1000 + number, samples_per_symbol, offset, RATE_ERROR_PPM, 0.7, 0.5)
                     for number, (samples_per_symbol, offset) in enumerate(
                         (sps, offset) for sps in SAMPLES_PER_SYMBOL for offset in (FREQUENCY_OFFSET_MAX,
                                                                                  -FREQUENCY_OFFSET_MAX)))

# Random starts of seed 1 that traces have followed
TRACED_STARTS = {waveforms.SOQPSK_TG: (25, 52)}


def aid_settings(mode, samples_per_symbol):
    """Register fields that differ between the recommended SOQPSK settings and the former ones with the aid."""
    config = fixed_settings.soqpsk_config(mode, samples_per_symbol, acquisition=fixed_settings.AID_ACQUISITION)
    return {name: getattr(config, name) for name in ("freq_disc_enable", "freq_disc_mant", "freq_disc_shift",
                                                     "freq_dwell", "phase_dwell", "freq_aid_dwell",
                                                     "phase_kf_acq_mant", "phase_kf_acq_shift")}


def measure(mode, starts, seed, ebn0_db, processes, target=LOCK_TARGET, settings=None, fixed=False):
    jobs = [(mode, index, seed, ebn0_db, target, settings) for index in range(starts)]
    if fixed:
        jobs += [(mode, start.index, seed, ebn0_db, target, settings, start) for start in FIXED_STARTS]
    if processes > 1:
        with multiprocessing.Pool(processes) as pool:
            return pool.map(run_start, jobs, chunksize=1)
    return [run_start(job) for job in jobs]


# Eb/N0 of BER 1e-4 in the bit-exact model, where a lock must hold
HOLD_EBN0 = {waveforms.SOQPSK_MIL: 9.0, waveforms.SOQPSK_TG: 9.4, waveforms.PCM_FM: 7.5}
HOLD_START = Start(0, 4, 0.013, RATE_ERROR_PPM, 1.1, 0.37)


@dataclass
class Hold:
    mode: str
    samples_per_symbol: int
    symbols: int
    first_lock: int | None
    lock_losses: int
    losses_after_lock: int
    metric_mean: float | None = None
    metric_least: float | None = None
    frequency_error: float | None = None
    rate_ppm: float | None = None
    timing_peak: float | None = None


def run_hold(mode, samples_per_symbol, num_symbols, seed=1, ebn0_db=None):
    """Lock losses over a long run from one start, with the metric in units of the decided correlation.
    losses_after_lock leaves out the losses of acquisition before the first LOCKED."""
    start = Start(HOLD_START.index, samples_per_symbol, HOLD_START.frequency_offset, HOLD_START.rate_error_ppm,
                  HOLD_START.carrier_phase, HOLD_START.timing_offset)
    ebn0_db = HOLD_EBN0[mode] if ebn0_db is None else ebn0_db
    words = received_words(mode, start, num_symbols, ebn0_db, seed)
    config = MODES[mode].settings(samples_per_symbol)
    model = fixed_channel.FixedChannel(config, MODES[mode].image(samples_per_symbol))
    scale = MODES[mode].scale(samples_per_symbol)

    # Keep the states, the metric and I_timing, drop the rest of the trace as it goes
    states = []
    metric = []
    timing = []
    chunk = 1000 * samples_per_symbol
    for first in range(0, len(words), chunk):
        model.feed(words[first : first + chunk])
        states += model.trace.states
        metric += model.trace.lock_metric
        timing += [event.timing_integrator for event in model.trace.events]
        frequency_error = model.trace.nco_frequency[-1] / 2**32 * samples_per_symbol - start.frequency_offset
        rate_ppm = model.trace.events[-1].timing_integrator / config.counter_step * 1e6
        model.trace = fixed_channel.Trace()
    states = np.array(states)
    losses = model.sequencer.lock_losses
    locked = np.flatnonzero(states == fixed_common.SEQ_LOCKED)
    if locked.size == 0:
        return Hold(mode, samples_per_symbol, len(states), None, losses, 0)

    # A loss is a step from TRACK or LOCKED straight back to FREQ_ACQ
    after = states[locked[0]:]
    dropped = (after[1:] == fixed_common.SEQ_FREQ_ACQ) & np.isin(after[:-1], (fixed_common.SEQ_TRACK,
                                                                               fixed_common.SEQ_LOCKED))
    in_lock = after == fixed_common.SEQ_LOCKED
    held = np.array(metric)[locked[0]:][in_lock] / scale
    timing_peak = np.max(np.abs(np.array(timing)[locked[0]:][in_lock])) / config.counter_step * 1e6
    return Hold(mode, samples_per_symbol, len(states), int(locked[0]), losses, int(np.count_nonzero(dropped)),
                float(held.mean()), float(held.min()), frequency_error, rate_ppm, float(timing_peak))


def _run_hold_job(job):
    return run_hold(*job)


def hold(modes, num_symbols, seed, processes):
    jobs = [(mode, sps, num_symbols, seed) for mode in modes for sps in SAMPLES_PER_SYMBOL]
    with multiprocessing.Pool(processes) as pool:
        results = pool.map(_run_hold_job, jobs, chunksize=1)
    for r in results:
        metric = "" if r.first_lock is None else (
            f" ({r.losses_after_lock} after the first lock), lock metric mean {r.metric_mean:.2f} and least "
            f"{r.metric_least:.2f} of |C|, at the end frequency error {r.frequency_error:+.5f}, rate "
            f"{r.rate_ppm:+.0f} ppm, largest |I_timing| in LOCKED {r.timing_peak:.0f} ppm")
        print(f"{r.mode:12s} {r.samples_per_symbol} samples/symbol at {HOLD_EBN0[r.mode]} dB: first lock "
              f"{r.first_lock}, {r.lock_losses} lock losses in {num_symbols} symbols{metric}", flush=True)


def summary(outcomes, target=LOCK_TARGET):
    declared = [o for o in outcomes if o.lock_symbol is not None and o.lock_symbol <= target]
    times = [o.lock_symbol for o in declared if o.held]
    return {
        "starts": len(outcomes),
        "declared": len(declared),
        "locked": len(times),
        "median": int(np.median(times)) if times else None,
        "worst": max(times) if times else None,
    }


def describe(outcome, target=LOCK_TARGET):
    s = outcome.start
    if outcome.lock_symbol is None or outcome.lock_symbol > target:
        what = "no lock"
    elif outcome.held:
        what = f"lock at {outcome.lock_symbol}"
    else:
        what = (f"false lock at {outcome.lock_symbol}, frequency error {outcome.frequency_error:+.4f}, "
                f"rate {outcome.rate_ppm:+.0f} ppm")
    errors = " ".join(f"{100 * e:+.2f}" for e in outcome.freq_acq_errors)
    return (f"{what}: start {s.index}, {s.samples_per_symbol} sps, offset {s.frequency_offset:+.4f}, "
            f"timing {s.timing_offset:.2f}, {s.rate_error_ppm:+.0f} ppm, carrier error (%) at the end of each "
            f"FREQ_ACQ: {errors}")


def freq_acq_summary(name, outcomes, group="all"):
    """Spread of the carrier error at the end of the first FREQ_ACQ and of every FREQ_ACQ."""
    lines = []
    for label, pick in (("first", lambda o: o.freq_acq_errors[:1]), ("every", lambda o: o.freq_acq_errors)):
        errors = np.abs([100 * e for o in outcomes for e in pick(o)])
        if errors.size == 0:
            continue
        lines.append(f"{name:12s} {group:18s} carrier error at the end of {label} FREQ_ACQ: "
                     f"rms {np.sqrt(np.mean(errors**2)):.3f} %, "
                     f"median {np.median(errors):.3f} %, 90th percentile {np.percentile(errors, 90):.3f} %, "
                     f"worst {errors.max():.3f} %, within 0.25 % in {np.mean(errors < 0.25) * 100:.0f} % "
                     f"of {errors.size}")
    return lines


def report(name, outcomes, target=LOCK_TARGET):
    fixed = [o for o in outcomes if o.start.index >= 1000]
    outcomes = [o for o in outcomes if o.start.index < 1000]
    lines = []
    groups = [("all", outcomes)] + [(f"{sps} samples/symbol", [o for o in outcomes
                                                              if o.start.samples_per_symbol == sps])
                                    for sps in SAMPLES_PER_SYMBOL]
    for label, group in groups:
        figures = summary(group, target)
        lines.append(f"{name:12s} {label:18s} locked {figures['locked']:3d} of {figures['starts']:3d} "
                     f"(declared {figures['declared']:3d}), median {figures['median']}, "
                     f"worst {figures['worst']} symbols")
    for label, group in groups:
        lines += freq_acq_summary(name, group, label)
    missed = [o for o in outcomes if not (o.true_lock and o.lock_symbol <= target)]
    for outcome in missed:
        lines.append(f"{name:12s}   {describe(outcome, target)}")
    for outcome in fixed:
        lines.append(f"{name:12s}   fixed start, {describe(outcome, target)}")
    for index in TRACED_STARTS.get(name, ()):
        if index < len(outcomes):
            lines.append(f"{name:12s}   traced start, {describe(outcomes[index], target)}")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", nargs="+", default=list(MODES), choices=list(MODES))
    parser.add_argument("--starts", type=int, default=200)
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--no-missed", action="store_true", help="leave out the list of starts that miss")
    parser.add_argument("--settings", choices=("recommended", "aid"), default="recommended",
                        help="aid: the former SOQPSK settings with the cross-product FLL and the frequency aid")
    parser.add_argument("--no-fixed", action="store_true", help="leave out the fixed starts")
    parser.add_argument("--hold", type=int, metavar="SYMBOLS",
                        help="instead, count lock losses over this many symbols at the Eb/N0 of HOLD_EBN0")
    args = parser.parse_args(argv)

    if args.hold:
        hold(args.mode, args.hold, args.seed, args.processes)
        return

    failures = []
    for mode in args.mode:
        began = time.perf_counter()
        settings = aid_settings if args.settings == "aid" else None
        outcomes = measure(mode, args.starts, args.seed, args.ebn0, args.processes, settings=settings,
                           fixed=not args.no_fixed)
        text = report(mode, outcomes)
        if args.no_missed:
            text = "\n".join(line for line in text.splitlines() if "lock:" not in line and "lock at" not in line)
        print(text)
        print(f"{mode}: {args.starts} starts at {args.ebn0} dB in {time.perf_counter() - began:.0f} s", flush=True)
        missed = sum(1 for o in outcomes if not (o.true_lock and o.lock_symbol <= LOCK_TARGET))
        if missed:
            failures.append(f"{mode}: {missed} of {len(outcomes)} starts without a true lock within {LOCK_TARGET} "
                            f"symbols")

    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
