"""EBN0 readings of the bit-exact channel in tracking against the true Eb/N0 (python -m cwmodel.ebn0_table)."""

import argparse
import math
import multiprocessing
import time
from dataclasses import dataclass
from typing import Callable

import numpy as np

from . import channel, fixed_channel, fixed_common, fixed_settings, lock_sweep, waveforms

# One step of ebn0_log2 is an eighth of an octave
DB_PER_STEP = 10 * math.log10(2) / 8

EBN0_RANGE = tuple(float(value) for value in range(6, 16))
WINDOWS = 6

# Every run locks at 15 dB and has the noise of the point under test from symbol 960 on. The first window
# that counts starts at symbol 1024, so the AGC has 64 symbols to settle on the new level.
LOCK_EBN0_DB = 15.0
NOISE_STEP_SYMBOL = 960
FIRST_WINDOW_SYMBOL = 1024


@dataclass(frozen=True)
class Mode:
    waveform: str
    samples_per_symbol: int
    frequency_offset: float
    settings: Callable
    image: Callable


def _soqpsk_settings(mode):
    return lambda: fixed_settings.quick_lock(fixed_settings.soqpsk_config(mode))


# Settings of each mode's top-level tests. SOQPSK and ARTM take their quick-lock form (short dwells, FLL all but
# frozen), which only changes acquisition.
MODES = {
    "soqpsk_mil": Mode(waveforms.SOQPSK_MIL, 4, 0.001, _soqpsk_settings(fixed_common.MODE_SOQPSK_MIL),
                       fixed_settings.coefficient_image),
    "soqpsk_tg": Mode(waveforms.SOQPSK_TG, 4, 0.001, _soqpsk_settings(fixed_common.MODE_SOQPSK_TG),
                      fixed_settings.coefficient_image),
    "pcm_fm": Mode(waveforms.PCM_FM, 4, 0.001, lambda: fixed_settings.pcmfm_config(),
                   lambda: fixed_settings.pcmfm_coefficient_image(short=True)),
    "artm": Mode(waveforms.ARTM_CPM, 8, 0.0005,
                 lambda: fixed_settings.artm_config(8, artm_acq_enable=0, fll_shift=31, freq_dwell=64, phase_dwell=600, track_dwell=64),
                 fixed_settings.artm_coefficient_image),
}


def received_words(name, num_symbols, ebn0_db, seed):
    """The same frame twice, with the noise of the same seed at two levels, joined at NOISE_STEP_SYMBOL."""
    mode = MODES[name]
    rng = np.random.default_rng(seed)
    carrier_phase = float(rng.uniform(0, 2 * np.pi))
    timing_offset = float(rng.uniform(0, 1))
    impairments = dict(carrier_phase=carrier_phase, timing_offset=timing_offset,
                       frequency_offset=mode.frequency_offset)
    pieces = []
    for level in (LOCK_EBN0_DB, ebn0_db):
        if mode.waveform == waveforms.ARTM_CPM:
            pieces.append(lock_sweep.artm_signal(num_symbols, seed, mode.samples_per_symbol, ebn0_db=level,
                                                 **impairments).words)
            continue
        rng = np.random.default_rng(seed)
        bits = rng.integers(0, 2, num_symbols).astype(np.int8)
        sent = waveforms.transmit(mode.waveform, bits, 16)
        config = channel.ChannelConfig(ebn0_db=level, output_sps=mode.samples_per_symbol, adc_peak=None,
                                       **impairments)
        received = channel.apply_channel(sent, config, rng).samples
        codes, _ = channel.adc(received, fixed_settings.ADC_PEAK)
        pieces.append([fixed_common.pack_axis_word(int(s.real), int(s.imag)) for s in codes])
    step = NOISE_STEP_SYMBOL * mode.samples_per_symbol
    return pieces[0][:step] + pieces[1][step:]


def tracked_readings(result, window):
    """Reports of the windows after the noise step whose every symbol ran in TRACK or LOCKED."""
    tracking = np.isin(np.array(result.trace.states), (fixed_common.SEQ_TRACK, fixed_common.SEQ_LOCKED))
    readings = []
    for last, value in result.trace.ebn0_reports:
        first = last - window + 1
        if first >= FIRST_WINDOW_SYMBOL and tracking[first : last + 1].all():
            readings.append(value)
    return readings


def run_point(job):
    name, ebn0_db, seed, windows = job
    mode = MODES[name]
    config = mode.settings()
    window = 1 << config.ebn0_window_log2
    words = received_words(name, FIRST_WINDOW_SYMBOL + windows * window + 16, ebn0_db, seed)
    result = fixed_channel.run_channel(words, config, mode.image())
    return name, ebn0_db, seed, tracked_readings(result, window), result.lock_losses


@dataclass
class Point:
    ebn0_db: float
    readings: dict  # seed -> list of ebn0_log2

    def all_db(self):
        return np.array([value for values in self.readings.values() for value in values]) * DB_PER_STEP

    def seed_means_db(self):
        return [np.mean(values) * DB_PER_STEP for values in self.readings.values() if values]


def measure(names, seeds, windows, processes):
    # The same frames and noise at every point, so the points differ by the noise level alone
    jobs = [(name, ebn0_db, seed, windows) for name in names for ebn0_db in EBN0_RANGE
            for seed in range(1, seeds + 1)]
    if processes > 1:
        with multiprocessing.Pool(processes) as pool:
            outcomes = pool.map(run_point, jobs, chunksize=1)
    else:
        outcomes = [run_point(job) for job in jobs]
    table = {name: {ebn0_db: Point(ebn0_db, {}) for ebn0_db in EBN0_RANGE} for name in names}
    losses = {name: 0 for name in names}
    for name, ebn0_db, seed, readings, lock_losses in outcomes:
        table[name][ebn0_db].readings[seed] = readings
        losses[name] += lock_losses
    return table, losses


def report(name, points, lock_losses):
    lines = [f"{name}: Eb/N0 dB, mean EBN0 (eighths), mean dB, offset dB, seed spread dB, window sd dB, windows"]
    offsets = []
    for point in points.values():
        values = point.all_db()
        if values.size == 0:
            lines.append(f"{name:10s} {point.ebn0_db:5.1f}   no window in tracking")
            continue
        seed_means = point.seed_means_db()
        offset = np.mean(values) - point.ebn0_db
        offsets.append(offset)
        lines.append(f"{name:10s} {point.ebn0_db:5.1f} {np.mean(values) / DB_PER_STEP:8.2f} {np.mean(values):7.2f} "
                     f"{offset:+7.2f} {max(seed_means) - min(seed_means):6.2f} {np.std(values):6.2f} "
                     f"{values.size:4d}")
    if not offsets:
        return "\n".join(lines)

    # Two ways to read EBN0: one offset for the whole range, or the table of means above interpolated
    offset = float(np.mean(offsets))
    measured = [point for point in points.values() if point.all_db().size]
    errors = np.concatenate([point.all_db() - offset - point.ebn0_db for point in measured])
    mean_errors = [np.mean(point.all_db()) - offset - point.ebn0_db for point in measured]
    table_db = np.array([np.mean(point.all_db()) for point in measured])
    table_ebn0 = np.array([point.ebn0_db for point in measured])
    order = np.argsort(table_db)
    table_errors = np.concatenate([np.interp(point.all_db(), table_db[order], table_ebn0[order]) - point.ebn0_db
                                   for point in measured])
    spread = max(max(point.seed_means_db()) - min(point.seed_means_db()) for point in measured)
    lines.append(f"{name}: offset {offset:+.2f} dB, worst error of the mean {max(np.abs(mean_errors)):.2f} dB, "
                 f"worst single window {np.max(np.abs(errors)):.2f} dB")
    lines.append(f"{name}: through the table, worst single window {np.max(np.abs(table_errors)):.2f} dB, "
                 f"rms {np.sqrt(np.mean(table_errors ** 2)):.2f} dB")
    lines.append(f"{name}: {errors.size} windows, widest seed spread {spread:.2f} dB, {lock_losses} lock losses")
    return "\n".join(lines)


def noise_free(names, seeds, windows, processes):
    """Mean reading with no noise after the step, the ceiling of each mode."""
    jobs = [(name, None, seed, windows) for name in names for seed in range(1, seeds + 1)]
    with multiprocessing.Pool(processes) as pool:
        outcomes = pool.map(run_point, jobs, chunksize=1)
    lines = []
    for name in names:
        readings = [value for job_name, _, _, values, _ in outcomes if job_name == name for value in values]
        mean = np.mean(readings) if readings else float("nan")
        lines.append(f"{name}: no noise, mean EBN0 {mean:.2f} ({mean * DB_PER_STEP:.2f} dB) over {len(readings)} "
                     f"windows")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", nargs="+", default=list(MODES), choices=list(MODES))
    parser.add_argument("--seeds", type=int, default=5)
    parser.add_argument("--windows", type=int, default=WINDOWS, help="windows after the warm-up in each run")
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--noise-free", action="store_true", help="only the reading with no noise after the step")
    args = parser.parse_args(argv)
    started = time.time()
    if args.noise_free:
        print(noise_free(args.mode, args.seeds, args.windows, args.processes))
        return
    table, losses = measure(args.mode, args.seeds, args.windows, args.processes)
    for name in args.mode:
        print(report(name, table[name], losses[name]), flush=True)
    print(f"{time.time() - started:.0f} s on {args.processes} processes")


if __name__ == "__main__":
    main()
