"""ARTM per-survivor phase on the bit-exact channel: pull-in with timing and parity right."""

import argparse
import math
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import fixed_artm, fixed_channel, fixed_settings, lock_sweep
from .fixed_detector import CellPlan

SETTLE = 300

# timing and parity right: cell 0 with no slip and no flip
RIGHT_CELL = CellPlan((0, 1, 2), (0, 0, 0), None)


def psp_gain(psp_shift):
    """mu in radians of fine phase per radian of error at the AGC level."""
    return 2 * math.pi * fixed_settings.artm_scales()["correlation"] / 2**16 * 2.0**-psp_shift


def kf_register(kf, samples_per_symbol):
    """phase_kf_acq (mantissa, shift) for a fraction kf of the fine-phase step per symbol into the NCO."""
    return fixed_settings.gain_code(kf, samples_per_symbol) if kf > 0 else (0, 0)


def held_config(samples_per_symbol, psp_shift, kf=0.0, **overrides):
    """ARTM-PSP held in PHASE_ACQ with psp_on on every record: FLL, timing loop and the judge all still."""
    mantissa, shift = kf_register(kf, samples_per_symbol)
    values = dict(fll_shift=31, freq_dwell=1, phase_dwell=0xFFFF, lock_on_threshold=(1 << 20) - 1,
                  artm_acq_enable=1, psp_shift=psp_shift, psp_gear_shift=0, psp_gear_time=0,
                  cell_dwell=0xFFFF, cell_threshold=(1 << 20) - 1, phase_kf_acq_mant=mantissa, phase_kf_acq_shift=shift, phase_kp_acq_mant=0,
                  phase_ki_acq_mant=0, timing_kp_acq_mant=0, timing_ki_acq_mant=0)
    values.update(overrides)
    return fixed_settings.artm_config(samples_per_symbol, **values)


def pull_in(job):
    """BER of the traced path in windows, the mean fine-phase step against the carrier, and the NCO."""
    offset, samples_per_symbol, psp_shift, kf, seed, symbols, ebn0_db = job
    signal = lock_sweep.artm_signal(symbols, seed, samples_per_symbol, ebn0_db, frequency_offset=offset,
                                    carrier_phase=0.5, timing_offset=0.0)
    config = held_config(samples_per_symbol, psp_shift, kf)
    result = fixed_channel.run_channel(signal.words, config, fixed_settings.artm_coefficient_image(),
                                       forced_plan=RIGHT_CELL)
    steps = np.array([step.psp_step for step in result.trace.decisions])
    nco = np.array(result.trace.nco_frequency[::samples_per_symbol], dtype=float) * samples_per_symbol / 2**32
    windows = []
    for first in range(SETTLE, symbols - 250, 500):
        windows.append(window_error_rate(result, signal.bits, first, first + 500))
    ratio = steps[SETTLE:].mean() / (offset * 2**16) if offset else steps[SETTLE:].mean()
    late = nco[1000:] - offset
    return dict(offset=offset, sps=samples_per_symbol, psp_shift=psp_shift, kf=kf, seed=seed, windows=windows,
                step_ratio=float(ratio), nco=nco, last_rate=windows[-1] if windows else None,
                wander=(float(np.sqrt(np.mean(late**2))), float(np.max(np.abs(late)))) if late.size else None)


def window_error_rate(result, sent, first, last, slip=6):
    bits = result.bit_values
    symbols = np.array([bit.symbol for bit in result.bits])
    chosen = np.nonzero((symbols >= first) & (symbols < last))[0]
    best = None
    for offset in range(-2 * slip, 2 * slip + 1, 2):
        index = chosen + offset
        inside = (index >= 0) & (index < len(sent))
        if not np.any(inside):
            continue
        rate = np.count_nonzero(bits[chosen[inside]] != sent[index[inside]]) / np.count_nonzero(inside)
        best = rate if best is None else min(best, rate)
    return best


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.psp_study", description=__doc__)
    parser.add_argument("--sps", type=int, nargs="+", default=[8])
    parser.add_argument("--psp-shift", type=int, nargs="+", default=[2, 3, 4])
    parser.add_argument("--kf", type=float, nargs="+", default=[0.0])
    parser.add_argument("--offsets", type=float, nargs="+", default=[0.25, 0.5, 1.0, 2.0, -2.0],
                        help="carrier offsets in percent of the symbol rate")
    parser.add_argument("--symbols", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--processes", type=int, default=2)
    args = parser.parse_args(argv)

    jobs = [(offset / 100, sps, shift, kf, args.seed, args.symbols, args.ebn0)
            for sps in args.sps for shift in args.psp_shift for kf in args.kf for offset in args.offsets]
    start = time.time()
    print("offset %, sps, psp_shift (mu), K_f: BER of 500-symbol windows from symbol 300, mean fine-phase step "
          "over the carrier, NCO at symbols 500/1000/1500/end and its error after symbol 1,000, in % of the symbol "
          "rate")
    with ProcessPoolExecutor(max_workers=args.processes) as pool:
        for out in pool.map(pull_in, jobs):
            nco = out["nco"]
            marks = [nco[min(k, nco.size - 1)] * 100 for k in (500, 1000, 1500, nco.size - 1)]
            kf = f"1/{1 / out['kf']:.0f}" if out["kf"] else "0"
            print(f"{out['offset'] * 100:+.3f} {out['sps']} {out['psp_shift']} ({psp_gain(out['psp_shift']):.3f}) "
                  f"{kf}: BER " + " ".join(f"{w:.4f}" for w in out["windows"]) +
                  f", step/carrier {out['step_ratio']:.2f}, NCO " + " ".join(f"{m:+.3f}" for m in marks) +
                  (f", NCO error after 1,000 rms {out['wander'][0] * 100:.3f} max {out['wander'][1] * 100:.3f}"
                   if kf and out["wander"] else ""), flush=True)
    print(f"{time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())


# Lock metric in a cell that is right, on the wrong parity and a quarter symbol off

CELL_KINDS = {"right": (0.0, 0), "parity": (0.0, 1), "quarter": (0.25, 0), "eighth": (0.125, 0)}


def cell_trace(job):
    """M over |C| and the NCO error (symbol rates) per symbol of cell 0 entered after a normal FREQ_ACQ, with
    the cell's slip and flip forced and no judge."""
    seed, samples_per_symbol, kind, cell_symbols, overrides = job
    timing, flip = CELL_KINDS[kind]
    offset, ppm = lock_sweep.start_draw(seed, samples_per_symbol)
    config = fixed_settings.artm_config(samples_per_symbol, **dict(dict(cell_dwell=0xFFFF), **overrides))
    symbols = config.freq_dwell + cell_symbols + 20
    signal = lock_sweep.artm_signal(symbols, seed, samples_per_symbol, 12.0, frequency_offset=offset,
                                    rate_error_ppm=ppm, timing_offset=timing)
    plan = CellPlan((0, 1, 2), (flip, 0, 0), None)
    result = fixed_channel.run_channel(signal.words, config, fixed_settings.artm_coefficient_image(),
                                       forced_plan=plan)
    scale = fixed_settings.artm_scales()["correlation"]
    first = config.freq_dwell
    metric = np.array(result.trace.lock_metric[first : first + cell_symbols]) / scale
    samples = np.minimum(np.array(result.trace.basepoints[first : first + cell_symbols]),
                         len(result.trace.nco_frequency) - 1)
    nco = np.array(result.trace.nco_frequency)[samples] * samples_per_symbol / 2**32 - offset
    steps = np.array([step.psp_step for step in result.trace.decisions[first : first + cell_symbols]])
    return dict(seed=seed, kind=kind, offset=offset, metric=metric, nco=nco, start_error=float(nco[0]),
                steps=steps)


def cell_levels(samples_per_symbol, kinds, starts, first_seed, cell_symbols, processes, overrides):
    jobs = [(seed, samples_per_symbol, kind, cell_symbols, overrides)
            for kind in kinds for seed in range(first_seed, first_seed + starts)]
    with ProcessPoolExecutor(max_workers=processes) as pool:
        return list(pool.map(cell_trace, jobs))
