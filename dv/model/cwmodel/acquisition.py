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


@dataclass(frozen=True)
class Mode:
    waveform: str
    settings: Callable  # (samples_per_symbol, frequency_aid) -> ChannelConfig
    image: Callable


def _soqpsk(mode):
    def settings(samples_per_symbol, frequency_aid):
        return fixed_settings.soqpsk_config(mode, samples_per_symbol, frequency_aid=frequency_aid)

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
    mode, index, seed, ebn0_db, frequency_aid, target = job
    start = draw_start(index, seed)
    words = received_words(mode, start, target + CHUNK_SYMBOLS, ebn0_db, seed)
    config = MODES[mode].settings(start.samples_per_symbol, frequency_aid)
    model = fixed_channel.FixedChannel(config, MODES[mode].image())

    # Stop at the first locked symbol
    chunk = CHUNK_SYMBOLS * start.samples_per_symbol
    for first in range(0, len(words), chunk):
        model.feed(words[first : first + chunk])
        lock = first_lock(model)
        if lock is not None:
            return Outcome(start, lock)
    return Outcome(start, None)


def measure(mode, starts, seed, ebn0_db, frequency_aid, processes, target=LOCK_TARGET):
    jobs = [(mode, index, seed, ebn0_db, frequency_aid, target) for index in range(starts)]
    if processes > 1:
        with multiprocessing.Pool(processes) as pool:
            return pool.map(run_start, jobs, chunksize=1)
    return [run_start(job) for job in jobs]


def summary(outcomes, target=LOCK_TARGET):
    times = [o.lock_symbol for o in outcomes if o.lock_symbol is not None and o.lock_symbol <= target]
    return {
        "starts": len(outcomes),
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
        lines.append(f"{name:28s} {label:18s} locked {figures['locked']:3d} of {figures['starts']:3d}, "
                     f"median {figures['median']}, worst {figures['worst']} symbols")
    missed = [o for o in outcomes if o.lock_symbol is None or o.lock_symbol > target]
    for outcome in missed:
        s = outcome.start
        lines.append(f"{name:28s}   no lock: start {s.index}, {s.samples_per_symbol} sps, offset "
                     f"{s.frequency_offset:+.4f}, {s.rate_error_ppm:+.0f} ppm")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", nargs="+", default=list(MODES), choices=list(MODES))
    parser.add_argument("--starts", type=int, default=200)
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--frequency-aid", action="store_true",
                        help="acquisition settings AID_SETTINGS of cwmodel.fixed_settings")
    parser.add_argument("--no-missed", action="store_true", help="leave out the list of starts that miss")
    args = parser.parse_args(argv)

    for mode in args.mode:
        began = time.perf_counter()
        outcomes = measure(mode, args.starts, args.seed, args.ebn0, args.frequency_aid, args.processes)
        name = mode + (" with the aid" if args.frequency_aid else "")
        text = report(name, outcomes)
        if args.no_missed:
            text = "\n".join(line for line in text.splitlines() if "no lock" not in line)
        print(text)
        print(f"{name}: {args.starts} starts at {args.ebn0} dB in {time.perf_counter() - began:.0f} s", flush=True)


if __name__ == "__main__":
    main()
