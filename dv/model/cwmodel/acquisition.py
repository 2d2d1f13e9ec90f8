"""Lock times of the bit-exact channel over random starts (python -m cwmodel.acquisition, make acquisition)."""

import argparse
import multiprocessing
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
    image: Callable


def _soqpsk(mode):
    def settings(samples_per_symbol):
        return fixed_settings.soqpsk_config(mode, samples_per_symbol)

    return settings


# A mode joins once the channel model runs it
MODES = {
    waveforms.SOQPSK_MIL: Mode(waveforms.SOQPSK_MIL, _soqpsk(fixed_common.MODE_SOQPSK_MIL),
                               fixed_settings.coefficient_image),
    waveforms.SOQPSK_TG: Mode(waveforms.SOQPSK_TG, _soqpsk(fixed_common.MODE_SOQPSK_TG),
                              fixed_settings.coefficient_image),
}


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
    sent = waveforms.transmit(MODES[mode].waveform, bits, 16)
    config = channel.ChannelConfig(carrier_phase=start.carrier_phase, frequency_offset=start.frequency_offset,
                                   timing_offset=start.timing_offset, rate_error_ppm=start.rate_error_ppm,
                                   ebn0_db=ebn0_db, output_sps=start.samples_per_symbol, adc_peak=None)
    received = channel.apply_channel(sent, config, rng).samples
    codes, _ = channel.adc(received, fixed_settings.ADC_PEAK)
    return [(int(s.real), int(s.imag)) for s in codes]


def first_lock(channel_model):
    for symbol, state in enumerate(channel_model.trace.states):
        if state == fixed_common.SEQ_LOCKED:
            return symbol
    return None


def run_start(job):
    mode, index, seed, ebn0_db, target = job
    start = draw_start(index, seed)
    words = received_words(mode, start, target + HOLD_SYMBOLS + CHUNK_SYMBOLS, ebn0_db, seed)
    config = MODES[mode].settings(start.samples_per_symbol)
    model = fixed_channel.FixedChannel(config, MODES[mode].image())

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
        return Outcome(start, lock)

    # Compare the loops with the channel
    trace = model.trace
    frequency_error = trace.nco_frequency[-1] / 2**32 * start.samples_per_symbol - start.frequency_offset
    rate_ppm = trace.events[-1].timing_integrator / config.counter_step * 1e6
    held = (all(state == fixed_common.SEQ_LOCKED for state in trace.states[lock : lock + HOLD_SYMBOLS])
            and abs(frequency_error) < FREQUENCY_TOLERANCE
            and abs(rate_ppm - start.rate_error_ppm) < RATE_TOLERANCE_PPM)
    return Outcome(start, lock, held, frequency_error, rate_ppm)


def measure(mode, starts, seed, ebn0_db, processes, target=LOCK_TARGET):
    jobs = [(mode, index, seed, ebn0_db, target) for index in range(starts)]
    if processes > 1:
        with multiprocessing.Pool(processes) as pool:
            return pool.map(run_start, jobs, chunksize=1)
    return [run_start(job) for job in jobs]


# Eb/N0 of BER 1e-4 in the bit-exact model, where a lock must hold
HOLD_EBN0 = {waveforms.SOQPSK_MIL: 9.0, waveforms.SOQPSK_TG: 9.4}
HOLD_START = Start(0, 4, 0.013, RATE_ERROR_PPM, 1.1, 0.37)


def run_hold(job):
    """Lock losses over a long run from one start, with the metric in units of the decided correlation."""
    mode, samples_per_symbol, num_symbols, seed = job
    start = Start(HOLD_START.index, samples_per_symbol, HOLD_START.frequency_offset, HOLD_START.rate_error_ppm,
                  HOLD_START.carrier_phase, HOLD_START.timing_offset)
    words = received_words(mode, start, num_symbols, HOLD_EBN0[mode], seed)
    config = MODES[mode].settings(samples_per_symbol)
    model = fixed_channel.FixedChannel(config, MODES[mode].image())
    scale = fixed_settings.detector_scales(config.mode)["correlation"]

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
    locked = np.flatnonzero(states == fixed_common.SEQ_LOCKED)
    if locked.size == 0:
        return mode, samples_per_symbol, None, model.sequencer.lock_losses, None, None, None, None, None
    in_lock = states[locked[0]:] == fixed_common.SEQ_LOCKED
    held = np.array(metric)[locked[0]:][in_lock] / scale
    timing_peak = np.max(np.abs(np.array(timing)[locked[0]:][in_lock])) / config.counter_step * 1e6
    return (mode, samples_per_symbol, int(locked[0]), model.sequencer.lock_losses, float(held.mean()),
            float(held.min()), frequency_error, rate_ppm, float(timing_peak))


def hold(modes, num_symbols, seed, processes):
    jobs = [(mode, sps, num_symbols, seed) for mode in modes for sps in SAMPLES_PER_SYMBOL]
    with multiprocessing.Pool(processes) as pool:
        results = pool.map(run_hold, jobs, chunksize=1)
    for mode, sps, first, losses, mean, low, frequency_error, rate_ppm, timing_peak in results:
        metric = "" if first is None else (f", lock metric mean {mean:.2f} and least {low:.2f} of |C|, at the end "
                                           f"frequency error {frequency_error:+.5f}, rate {rate_ppm:+.0f} ppm, "
                                           f"largest |I_timing| in LOCKED {timing_peak:.0f} ppm")
        print(f"{mode:12s} {sps} samples/symbol at {HOLD_EBN0[mode]} dB: first lock {first}, "
              f"{losses} lock losses in {num_symbols} symbols{metric}", flush=True)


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


def report(name, outcomes, target=LOCK_TARGET):
    lines = []
    groups = [("all", outcomes)] + [(f"{sps} samples/symbol", [o for o in outcomes
                                                              if o.start.samples_per_symbol == sps])
                                    for sps in SAMPLES_PER_SYMBOL]
    for label, group in groups:
        figures = summary(group, target)
        lines.append(f"{name:12s} {label:18s} locked {figures['locked']:3d} of {figures['starts']:3d} "
                     f"(declared {figures['declared']:3d}), median {figures['median']}, "
                     f"worst {figures['worst']} symbols")
    missed = [o for o in outcomes if not (o.true_lock and o.lock_symbol <= target)]
    for outcome in missed:
        s = outcome.start
        if outcome.lock_symbol is None or outcome.lock_symbol > target:
            what = "no lock"
        else:
            what = (f"false lock at {outcome.lock_symbol}, frequency error {outcome.frequency_error:+.4f}, "
                    f"rate {outcome.rate_ppm:+.0f} ppm")
        lines.append(f"{name:12s}   {what}: start {s.index}, {s.samples_per_symbol} sps, offset "
                     f"{s.frequency_offset:+.4f}, {s.rate_error_ppm:+.0f} ppm")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", nargs="+", default=list(MODES), choices=list(MODES))
    parser.add_argument("--starts", type=int, default=200)
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--no-missed", action="store_true", help="leave out the list of starts that miss")
    parser.add_argument("--hold", type=int, metavar="SYMBOLS",
                        help="instead, count lock losses over this many symbols at the Eb/N0 of HOLD_EBN0")
    args = parser.parse_args(argv)

    if args.hold:
        hold(args.mode, args.hold, args.seed, args.processes)
        return

    for mode in args.mode:
        began = time.perf_counter()
        outcomes = measure(mode, args.starts, args.seed, args.ebn0, args.processes)
        text = report(mode, outcomes)
        if args.no_missed:
            text = "\n".join(line for line in text.splitlines() if "lock:" not in line and "lock at" not in line)
        print(text)
        print(f"{mode}: {args.starts} starts at {args.ebn0} dB in {time.perf_counter() - began:.0f} s", flush=True)


if __name__ == "__main__":
    main()
