"""ARTM carrier search over frequency bins guided by the lock metric, run on the bit-exact channel."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import fixed_channel, fixed_settings, lock_sweep
from .fixed_common import SEQ_TRACK

TRUE_LOCK_BER = 0.01


def bin_register(frequency, samples_per_symbol):
    """NCO_FREQUENCY_INIT for a carrier of `frequency` cycles per symbol."""
    return int(round(frequency / samples_per_symbol * 2.0**32)) & 0xFFFFFFFF


def attempt(signal, samples_per_symbol, frequency, num_symbols, overrides):
    """One bin from a cold start: the FLL frozen at the bin, PHASE_ACQ with the parity retry. Returns the first
    locked symbol and the BER after it, or None."""
    config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0,
                                        fll_shift=31, freq_dwell=1,
                                        nco_frequency_init=bin_register(frequency, samples_per_symbol),
                                        **overrides)
    words = signal.words[: num_symbols * samples_per_symbol]
    result = fixed_channel.run_channel(words, config, fixed_settings.artm_coefficient_image())
    lock = result.first_locked_symbol()
    if lock is None:
        return None, None
    return lock, lock_sweep.error_rate_after(result, signal.bits, lock)


def pull_in_job(job):
    seed, samples_per_symbol, residual, num_symbols, overrides = job
    rng = np.random.default_rng(seed)
    parity = int(rng.integers(0, 2))
    signal = lock_sweep.artm_signal(num_symbols, seed, samples_per_symbol, 12.0, frequency_offset=residual,
                                    rate_error_ppm=100.0 * rng.choice([-1, 1]))
    lock, rate = attempt(signal, samples_per_symbol, 0.0, num_symbols, dict(overrides, parity_offset=parity))
    return samples_per_symbol, residual, lock, rate


def pull_in(residuals, seeds, samples_per_symbol, num_symbols, processes, overrides=None):
    jobs = [(seed, sps, residual, num_symbols, overrides or {}) for sps in samples_per_symbol for residual in residuals
            for seed in seeds]
    with ProcessPoolExecutor(max_workers=processes) as pool:
        results = list(pool.map(pull_in_job, jobs))
    print(f"{'sps':>3} {'residual %':>10} {'true locks':>10} {'false locks':>11} {'median lock':>11}")
    for sps in samples_per_symbol:
        for residual in residuals:
            rows = [r for r in results if r[0] == sps and r[1] == residual]
            true = [r[2] for r in rows if r[2] is not None and r[3] is not None and r[3] < TRUE_LOCK_BER]
            false = [r for r in rows if r[2] is not None and (r[3] is None or r[3] >= TRUE_LOCK_BER)]
            median = int(np.median(true)) if true else None
            print(f"{sps:3d} {100 * residual:10.2f} {len(true):5d} of {len(rows):2d} {len(false):11d} {median!s:>11}",
                  flush=True)
    return results


def bin_order(spacing, limit=0.022):
    """Bin centres from 0 outwards, positive first, up to limit cycles per symbol."""
    centres = [0.0]
    k = 1
    while k * spacing <= limit:
        centres += [k * spacing, -k * spacing]
        k += 1
    return centres


def search_job(job):
    """Serial search over frequency bins for one random start. Each bin gets one acquisition from a cold start
    (FREQ_ACQ of one symbol, PHASE_ACQ and its parity retry) on the part of the signal that the search has
    reached. The search stops at the first bin that reaches TRACK and then LOCKED. Returns the start, the bins tried, the
    first locked symbol counted from the start of the signal and the BER after it."""
    seed, samples_per_symbol, spacing, phase_dwell, budget = job
    rng = np.random.default_rng(seed + 104729 * samples_per_symbol)
    offset = float(rng.uniform(-0.02, 0.02))
    ppm = float(rng.choice([-100.0, 100.0]))
    attempt_symbols = 2 * phase_dwell + 1
    total = budget + attempt_symbols + 600
    signal = lock_sweep.artm_signal(total, seed, samples_per_symbol, 12.0, frequency_offset=offset,
                                    rate_error_ppm=ppm)
    start = 0
    tried = 0
    for centre in bin_order(spacing):
        if start >= budget:
            break
        tried += 1
        config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0, fll_shift=31, freq_dwell=1,
                                            phase_dwell=phase_dwell,
                                            nco_frequency_init=bin_register(centre, samples_per_symbol))
        words = signal.words[start * samples_per_symbol : (start + attempt_symbols + 600) * samples_per_symbol]
        result = fixed_channel.run_channel(words, config, fixed_settings.artm_coefficient_image())
        states = np.array(result.trace.states)
        tracking = np.flatnonzero(states[:attempt_symbols] >= SEQ_TRACK)
        lock = result.first_locked_symbol()
        if tracking.size and lock is not None:
            rate = lock_sweep.error_rate_after(result, signal.bits[2 * start :], lock)
            return offset, tried, start + lock, rate
        start += attempt_symbols
    return offset, tried, None, None


def search(seeds, samples_per_symbol, spacing, phase_dwell, budget, processes):
    jobs = [(seed, sps, spacing, phase_dwell, budget) for sps in samples_per_symbol for seed in seeds]
    with ProcessPoolExecutor(max_workers=processes) as pool:
        results = list(pool.map(search_job, jobs))
    for sps in samples_per_symbol:
        rows = [result for job, result in zip(jobs, results) if job[1] == sps]
        true = [r for r in rows if r[2] is not None and r[2] <= budget and r[3] is not None and r[3] < TRUE_LOCK_BER]
        false = [r for r in rows if r[2] is not None and (r[3] is None or r[3] >= TRUE_LOCK_BER)]
        times = sorted(r[2] for r in true)
        median = times[len(times) // 2] if times else None
        print(f"{sps} samples/symbol, bins {100 * spacing:.2f} % apart, phase_dwell {phase_dwell}: {len(true)} of "
              f"{len(rows)} true locks by symbol {budget} (median {median}), {len(false)} false locks, "
              f"{np.mean([r[1] for r in rows]):.1f} bins tried on average", flush=True)
        for offset, tried, lock, rate in rows:
            print(f"  offset {100 * offset:+.2f} %: {tried} bins, lock {lock}, BER after lock {rate}")
    return results


def metric_job(job):
    seed, samples_per_symbol, residual, right_parity, num_symbols = job
    rng = np.random.default_rng(seed)

    # The timing stays within a quarter symbol of the symbol start, so that the timing loop settles on the
    # symbol whose parity the run names
    signal = lock_sweep.artm_signal(num_symbols, seed, samples_per_symbol, 12.0, frequency_offset=residual,
                                    rate_error_ppm=100.0 * rng.choice([-1, 1]),
                                    timing_offset=float(rng.uniform(-0.25, 0.25)))
    config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0,
                                        fll_shift=31, freq_dwell=1, phase_dwell=0xFFFF,
                                        lock_on_threshold=(1 << 20) - 1, parity_offset=0 if right_parity else 1)
    result = fixed_channel.run_channel(signal.words, config, fixed_settings.artm_coefficient_image())
    metric = np.array(result.trace.lock_metric) / fixed_settings.artm_scales()["correlation"]
    return samples_per_symbol, residual, right_parity, metric


def metric_levels(residuals, seeds, samples_per_symbol, num_symbols, processes, spans=((100, 200), (200, 300))):
    """Mean M over the given spans of PHASE_ACQ with the FLL frozen at a carrier residual, the sequencer held
    in PHASE_ACQ, on the right and on the wrong parity, with random carrier phase and the timing within a
    quarter symbol."""
    jobs = [(seed, sps, residual, right, num_symbols) for sps in samples_per_symbol for residual in residuals
            for right in (True, False) for seed in seeds]
    with ProcessPoolExecutor(max_workers=processes) as pool:
        results = list(pool.map(metric_job, jobs))
    heads = " ".join(f"{f'M {a}-{b}, mean and range':>26}" for a, b in spans)
    print(f"{'sps':>3} {'residual %':>10} {'parity':>6} {heads}")
    for sps in samples_per_symbol:
        for residual in residuals:
            for right in (True, False):
                rows = [r[3] for r in results if r[0] == sps and r[1] == residual and r[2] == right]
                cells = []
                for a, b in spans:
                    means = np.array([np.mean(m[a:b]) for m in rows])
                    cells.append(f"{means.mean():8.2f} ({means.min():5.2f} to {means.max():5.2f})")
                print(f"{sps:3d} {100 * residual:10.2f} {'right' if right else 'wrong':>6} {' '.join(cells)}",
                      flush=True)
    return results


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.artm_search",
                                     description="ARTM pull-in of the phase loop against a frozen carrier residual")
    parser.add_argument("--starts", type=int, default=10)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--residuals", type=float, nargs="+", default=[0.0, 0.1, 0.2, 0.3, 0.4, 0.6],
                        help="carrier residual in percent of the symbol rate")
    parser.add_argument("--sps", type=int, nargs="+", default=[8, 4])
    parser.add_argument("--symbols", type=int, default=1000)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--search", type=float, metavar="SPACING",
                        help="instead, a serial search over bins SPACING percent of the symbol rate apart")
    parser.add_argument("--phase-dwell", type=int, default=fixed_settings.ARTM_PHASE_DWELL)
    parser.add_argument("--budget", type=int, default=3000)
    parser.add_argument("--metric", action="store_true",
                        help="instead, the lock metric after 100 to 300 symbols of PHASE_ACQ against the residual")
    args = parser.parse_args(argv)

    began = time.time()
    if args.search:
        search(range(args.first_seed, args.first_seed + args.starts), args.sps, args.search / 100, args.phase_dwell,
               args.budget, args.processes)
        print(f"{time.time() - began:.0f} s")
        return 0
    if args.metric:
        metric_levels([r / 100 for r in args.residuals], range(args.first_seed, args.first_seed + args.starts),
                      args.sps, min(args.symbols, 300), args.processes)
        print(f"{time.time() - began:.0f} s")
        return 0
    pull_in([r / 100 for r in args.residuals], range(args.first_seed, args.first_seed + args.starts), args.sps,
            args.symbols, args.processes)
    print(f"{time.time() - began:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
