"""ARTM tracking traced symbol by symbol: carrier and timing against the true signal, bit errors per window."""

import argparse
import math
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

from . import fixed_channel, fixed_settings, lock_sweep
from .fixed_common import SEQ_LOCKED

PI_EIGHTH = math.pi / 8


def phase_gains(samples_per_symbol, kp_trk, damping_acq=None, kp_acq=None, damping_trk=None):
    """Phase-loop registers for a tracking gain per symbol and the gain and damping of the acquisition loop, as
    fixed_settings.artm_config sets them."""
    unit = 2 * math.pi * fixed_settings.artm_scales()["correlation"] * 2.0**16 / 2.0**32
    damping_trk = fixed_settings.ARTM_DAMPING_TRK if damping_trk is None else damping_trk
    kp = fixed_settings.gain_code(kp_trk, unit)
    ki = fixed_settings.gain_code(fixed_settings.integral_gain(kp_trk, damping_trk), unit * samples_per_symbol)
    gains = dict(phase_kp_trk_mant=kp[0], phase_kp_trk_shift=kp[1], phase_ki_trk_mant=ki[0], phase_ki_trk_shift=ki[1])
    if damping_acq is not None or kp_acq is not None:
        kp_acq = fixed_settings.ARTM_PHASE_KP_ACQ if kp_acq is None else kp_acq
        ki_acq = (kp_acq / fixed_settings.ARTM_PHASE_TAKEOVER_ACQ if damping_acq is None
                  else fixed_settings.integral_gain(kp_acq, damping_acq))
        gains["phase_kp_acq_mant"], gains["phase_kp_acq_shift"] = fixed_settings.gain_code(kp_acq, unit)
        gains["phase_ki_acq_mant"], gains["phase_ki_acq_shift"] = fixed_settings.gain_code(
            ki_acq, unit * samples_per_symbol)
    return gains


def _gains(samples_per_symbol, kp_trk, overrides):
    fields = dict(overrides or {})
    damping = fields.pop("damping_acq", None)
    kp_acq = fields.pop("kp_acq", None)
    damping_trk = fields.pop("damping_trk", None)
    return dict(phase_gains(samples_per_symbol, kp_trk, damping, kp_acq, damping_trk), **fields)


@dataclass
class TrackingTrace:
    samples_per_symbol: int
    states: np.ndarray
    lock_metric: np.ndarray
    carrier_error: np.ndarray
    frequency_error: np.ndarray
    timing_error: np.ndarray
    errors: np.ndarray
    lock_losses: int
    parity_flips: int


def trace_run(signal, config, carrier_phase, frequency_offset, timing_offset, rate_error_ppm, num_symbols=None):
    """Runs the channel on the words of signal and returns per symbol: the state, M over the decided correlation
    amplitude, the carrier error at the on-time interpolant (carrier less NCO phase, radians), the NCO frequency
    error (cycles per symbol), the timing error against the nearest transmitted symbol (symbols) and the bit
    errors of the symbol against the sent bits."""
    sps = signal.samples_per_symbol
    words = signal.words if num_symbols is None else signal.words[: num_symbols * sps]
    model = fixed_channel.FixedChannel(config, fixed_settings.artm_coefficient_image())
    scale = fixed_settings.artm_scales()["correlation"]
    states, metric, carrier, frequency, positions = [], [], [], [], []
    interpolants = samples = 0
    chunk = 1000 * sps
    for first in range(0, len(words), chunk):
        model.feed(words[first : first + chunk])
        trace = model.trace
        states += trace.states
        metric += [m / scale for m in trace.lock_metric]
        basepoints = np.array(trace.interpolant_basepoint)
        mus = np.array(trace.interpolant_mu)
        on_time = (np.arange(interpolants, interpolants + basepoints.size) % 4) == 0
        position = basepoints[on_time] + mus[on_time] / 65536.0
        phase = np.array(trace.nco_phase, dtype=np.float64)
        nco_frequency = np.array(trace.nco_frequency, dtype=np.float64)
        index = np.clip(np.round(position).astype(np.int64) - samples, 0, phase.size - 1)
        nco = 2 * math.pi * phase[index] / 2.0**32
        carrier += list(carrier_phase + 2 * math.pi * frequency_offset * position / sps - nco)
        signed = np.where(nco_frequency[index] >= 2.0**31, nco_frequency[index] - 2.0**32, nco_frequency[index])
        frequency += list(frequency_offset - signed * sps / 2.0**32)
        positions += list(position)
        interpolants += basepoints.size
        samples += phase.size
        model.trace = fixed_channel.Trace()

    count = min(len(states), len(positions))
    source = (1 + rate_error_ppm * 1e-6) * (np.array(positions[:count]) / sps - timing_offset)
    # Each symbol is scored against the transmitted symbol nearest its on-time interpolant, so a timing slip
    # of whole symbols during a reacquisition does not count as bit errors
    nearest = np.round(source).astype(np.int64)
    bits = np.array([bit.bit for bit in model.bits], dtype=np.int8)
    symbols = np.array([bit.symbol for bit in model.bits], dtype=np.int64)
    keep = symbols < count
    sent = 2 * nearest[symbols[keep]] + np.arange(bits.size)[keep] % 2
    inside = (sent >= 0) & (sent < signal.bits.size)
    wrong = np.zeros(np.count_nonzero(keep), dtype=np.int64)
    wrong[inside] = bits[keep][inside] != signal.bits[sent[inside]]
    errors = np.bincount(symbols[keep], weights=wrong, minlength=count)[:count].astype(np.int64)
    return TrackingTrace(sps, np.array(states[:count]), np.array(metric[:count]), np.array(carrier[:count]),
                         np.array(frequency[:count]), source - np.round(source), errors,
                         model.sequencer.lock_losses, model.sequencer.parity_flips)


def slips(trace, first=0):
    """Steps of pi/8 that the carrier error takes from symbol first on. A step counts once the error is three
    quarters of a step away from the multiple of pi/8 it sat at, so noise around a half step does not count."""
    unwrapped = np.unwrap(trace.carrier_error[first:]) / PI_EIGHTH
    level = round(float(unwrapped[0])) if unwrapped.size else 0
    count = 0
    for value in unwrapped:
        while value - level > 0.75:
            level += 1
            count += 1
        while level - value > 0.75:
            level -= 1
            count += 1
    return count


def windows(trace, width):
    for start in range(0, trace.states.size - width + 1, width):
        part = slice(start, start + width)
        carrier = np.unwrap(trace.carrier_error[part]) / PI_EIGHTH
        yield (start, int(trace.errors[part].sum()), np.bincount(trace.states[part], minlength=5)[1:],
               float(trace.lock_metric[part].min()), float(trace.lock_metric[part].max()),
               float(carrier[-1] - carrier[0]), float(np.mean(trace.frequency_error[part])),
               float(np.mean(trace.timing_error[part])))


def print_windows(trace, width, only_errors=False):
    print(f"{'symbol':>7} {'errors':>6} {'FREQ PHASE TRACK LOCKED':>24} {'M least, most':>14} "
          f"{'carrier turn (pi/8)':>19} {'NCO error %':>11} {'timing':>7}")
    for start, errors, states, least, most, turn, frequency, timing in windows(trace, width):
        if only_errors and errors == 0 and states[3] == width:
            continue
        counts = " ".join(f"{c:5d}" for c in states)
        print(f"{start:7d} {errors:6d} {counts:>24} {least:6.2f} {most:6.2f} {turn:19.2f} {100 * frequency:11.3f} "
              f"{timing:7.3f}")


def summary(trace, label):
    locked = np.flatnonzero(trace.states == SEQ_LOCKED)
    first = int(locked[0]) if locked.size else None
    held = trace.lock_metric[trace.states == SEQ_LOCKED]
    last_entry = None
    if locked.size:
        gaps = np.flatnonzero(np.diff(locked) > 1)
        last_entry = int(locked[gaps[-1] + 1]) if gaps.size else first
    after = int(trace.errors[last_entry:].sum()) if last_entry is not None else None
    span = trace.states.size - last_entry if last_entry is not None else 0
    least = f"{held.min():.2f}" if held.size else "-"
    print(f"{label}: first lock {first}, {trace.lock_losses} lock losses, {trace.parity_flips} parity flips, "
          f"{int(trace.errors.sum())} bit errors in all, last lock from symbol {last_entry} with {after} bit errors "
          f"in {span} symbols and {slips(trace, last_entry) if last_entry is not None else '-'} carrier steps of "
          f"pi/8, least M in LOCKED {least}", flush=True)


# Cases


def hold_case(samples_per_symbol, kp_trk, num_symbols=100000, seed=1000, overrides=None,
              ebn0_db=lock_sweep.HOLD_EBN0, frequency_offset=0.0):
    """The hold of python -m cwmodel.lock_sweep --hold, with the phase-loop gains and the carrier offset given."""
    signal = lock_sweep.artm_signal(num_symbols, seed, samples_per_symbol, ebn0_db,
                                    rate_error_ppm=lock_sweep.HOLD_RATE_ERROR_PPM, carrier_phase=0.5,
                                    timing_offset=0.0, frequency_offset=frequency_offset)
    config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0,
                                        fll_shift=31, freq_dwell=1,
                                        **_gains(samples_per_symbol, kp_trk, overrides))
    return trace_run(signal, config, 0.5, frequency_offset, 0.0, lock_sweep.HOLD_RATE_ERROR_PPM)


def retry_case(seed, kp_trk, samples_per_symbol=8, frequency_offset=0.001, overrides=None):
    """The case of test_cw_demod[artm_parity_retry] (seed 204) and of the model's retry test (seed 3): the wrong
    parity behind a 420-symbol fade, the FLL frozen and a carrier offset of 0.1 % of the symbol rate."""
    signal = lock_sweep.artm_signal(1100, seed, samples_per_symbol, 12, carrier_phase=0.5, timing_offset=0.05,
                                    frequency_offset=frequency_offset, fade=(0, 420))
    config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0, parity_offset=1,
                                        fll_shift=31, freq_dwell=100,
                                        phase_dwell=300, **_gains(samples_per_symbol, kp_trk, overrides))
    return trace_run(signal, config, 0.5, frequency_offset, 0.05, 0.0)


def starts_case(seed, samples_per_symbol, kp_trk, ebn0_db, frequency_offset, num_symbols, overrides=None):
    """A start on the right parity with random carrier phase and timing and the FLL frozen."""
    rng = np.random.default_rng(seed)
    phase = float(rng.uniform(0, 2 * math.pi))
    timing = float(rng.uniform(0, 1))
    signal = lock_sweep.artm_signal(num_symbols, seed, samples_per_symbol, ebn0_db, carrier_phase=phase,
                                    timing_offset=timing, frequency_offset=frequency_offset,
                                    rate_error_ppm=lock_sweep.HOLD_RATE_ERROR_PPM)
    config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0,
                                        fll_shift=31, freq_dwell=1,
                                        **_gains(samples_per_symbol, kp_trk, overrides))
    return trace_run(signal, config, phase, frequency_offset, timing, lock_sweep.HOLD_RATE_ERROR_PPM)


def _job(job):
    name, arguments = job
    return job, {"hold": hold_case, "retry": retry_case, "starts": starts_case}[name](*arguments)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.artm_tracking",
                                     description="ARTM tracking traced against the true carrier and timing")
    parser.add_argument("case", choices=("hold", "retry", "starts"))
    parser.add_argument("--kp-trk", type=float, nargs="+", default=[fixed_settings.ARTM_PHASE_KP_TRK],
                        help="tracking phase gains per symbol to compare")
    parser.add_argument("--sps", type=int, nargs="+", default=[4, 8])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1000])
    parser.add_argument("--symbols", type=int, default=100000)
    parser.add_argument("--ebn0", type=float, default=lock_sweep.HOLD_EBN0)
    parser.add_argument("--offset", type=float, default=0.0, help="carrier offset in percent of the symbol rate")
    parser.add_argument("--window", type=int, default=0, help="print windows of this many symbols")
    parser.add_argument("--kp-acq", type=float, help="acquisition phase gain per symbol")
    parser.add_argument("--damping-acq", type=float, help="damping of the acquisition phase loop")
    parser.add_argument("--damping-trk", type=float, help="damping of the tracking phase loop")
    parser.add_argument("--set", nargs="+", default=[], metavar="FIELD=VALUE",
                        help="register fields to override, for example lock_shift=8")
    parser.add_argument("--processes", type=int, default=2)
    args = parser.parse_args(argv)
    overrides = {name: int(value) for name, value in (item.split("=") for item in args.set)}
    if args.damping_acq is not None:
        overrides["damping_acq"] = args.damping_acq
    if args.kp_acq is not None:
        overrides["kp_acq"] = args.kp_acq
    if args.damping_trk is not None:
        overrides["damping_trk"] = args.damping_trk

    jobs = []
    for kp in args.kp_trk:
        for sps in args.sps:
            for seed in args.seeds:
                if args.case == "hold":
                    jobs.append(("hold", (sps, kp, args.symbols, seed, overrides, args.ebn0, args.offset / 100)))
                elif args.case == "retry":
                    jobs.append(("retry", (seed, kp, sps, args.offset / 100, overrides)))
                else:
                    jobs.append(("starts", (seed, sps, kp, args.ebn0, args.offset / 100, args.symbols, overrides)))
    began = time.time()
    with ProcessPoolExecutor(max_workers=args.processes) as pool:
        for (name, arguments), trace in pool.map(_job, jobs):
            kp = arguments[1] if name != "starts" else arguments[2]
            sps = trace.samples_per_symbol
            seed = arguments[3] if name == "hold" else arguments[0]
            extra = "".join(f", {key} {value}" for key, value in overrides.items())
            summary(trace, f"{name} seed {seed}, {sps} samples/symbol, tracking Kp {kp}{extra}")
            if args.window:
                print_windows(trace, args.window, only_errors=True)
    print(f"{time.time() - began:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
