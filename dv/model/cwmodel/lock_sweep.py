"""Lock time of the bit-exact channel over random starts."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

from . import channel, fixed_channel, fixed_common, fixed_settings, waveforms


@dataclass
class ReceivedSignal:
    bits: np.ndarray
    words: list
    samples_per_symbol: int
    impairments: dict


def artm_signal(num_symbols, seed, samples_per_symbol=8, ebn0_db=None, frequency_offset=0.0, rate_error_ppm=0.0,
                carrier_phase=None, timing_offset=None, phase_step=None, level=1.0, fade=None):
    """12-bit input words of a random ARTM CPM frame. Phase and timing are drawn from the seed when not given.
    phase_step = (symbol, radians) turns the carrier from that symbol on, level scales the ADC input, and
    fade = (first, last) leaves only the noise from symbol first up to symbol last."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, 2 * num_symbols).astype(np.int8)
    if carrier_phase is None:
        carrier_phase = float(rng.uniform(0, 2 * np.pi))
    if timing_offset is None:
        timing_offset = float(rng.uniform(0, 1))
    impairments = dict(carrier_phase=carrier_phase, frequency_offset=frequency_offset, timing_offset=timing_offset,
                       rate_error_ppm=rate_error_ppm, ebn0_db=ebn0_db)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, 16)
    config = channel.ChannelConfig(output_sps=samples_per_symbol, seed=seed, adc_peak=None, **impairments)
    received = channel.apply_channel(sent, config, rng).samples
    if fade is not None:
        clean = channel.ChannelConfig(output_sps=samples_per_symbol, seed=seed, adc_peak=None,
                                      **dict(impairments, ebn0_db=None))
        signal = channel.apply_channel(sent, clean, np.random.default_rng(seed)).samples
        first, last = (int(round(symbol * samples_per_symbol)) for symbol in fade)
        received[first:last] -= signal[first:last]
    if phase_step is not None:
        symbol, radians = phase_step
        received[symbol * samples_per_symbol :] *= np.exp(1j * radians)
    codes, _ = channel.adc(received, fixed_settings.ADC_PEAK * level)
    words = [fixed_common.pack_axis_word(int(s.real), int(s.imag)) for s in codes]
    return ReceivedSignal(bits, words, samples_per_symbol, impairments)


def start_draw(seed, samples_per_symbol):
    """Carrier offset (symbol rates) and clock error (ppm) of a start, uniform over +-2 % and +-100 ppm."""
    rng = np.random.default_rng([seed, samples_per_symbol, 24])
    return float(rng.uniform(-0.02, 0.02)), float(rng.uniform(-100.0, 100.0))


def artm_trial(arguments):
    seed, sign, samples_per_symbol, num_symbols, ebn0_db, overrides = arguments
    if sign == 0:
        frequency_offset, rate_error_ppm = start_draw(seed, samples_per_symbol)
    else:
        frequency_offset, rate_error_ppm = 0.02 * sign, 100.0 * sign
    signal = artm_signal(num_symbols, seed, samples_per_symbol, ebn0_db, frequency_offset=frequency_offset,
                         rate_error_ppm=rate_error_ppm)
    config = fixed_settings.artm_config(samples_per_symbol, **overrides)
    image = fixed_settings.artm_coefficient_image()
    result = fixed_channel.run_channel(signal.words, config, image, trace=True)
    lock = result.first_locked_symbol()
    return dict(seed=seed, offset=frequency_offset, ppm=rate_error_ppm, lock=lock,
                reacquisitions=result.reacquisitions, losses=result.lock_losses,
                rate=error_rate_after(result, signal.bits, lock), track=track_entry(result, signal, config),
                cells=result.cell_entries, estimate=result.estimate, timing=signal.impairments["timing_offset"])


def track_entry(result, signal, config, sample_rate_offset=0.0):
    """(symbol, NCO error in symbol rates, cell) at each entry into TRACK."""
    states = np.asarray(result.trace.states)
    entries = np.flatnonzero((states[1:] == fixed_common.SEQ_TRACK) & (states[:-1] != fixed_common.SEQ_TRACK)) + 1
    sps = signal.samples_per_symbol
    out = []
    for n in entries:
        sample = min(result.trace.basepoints[n], len(result.trace.nco_frequency) - 1)
        nco = result.trace.nco_frequency[sample] * sps / 2**32
        out.append((int(n), float(nco - signal.impairments["frequency_offset"]), int(result.trace.cells[n - 1])))
    return out


def error_rate_after(result, sent, symbol, guard=100, slip=6):
    """Bit error rate from `symbol + guard` on, against the sent bits at the best alignment within `slip`
    symbols, or None without such bits."""
    if symbol is None:
        return None
    bits = result.bit_values
    chosen = np.nonzero(np.array([bit.symbol for bit in result.bits]) >= symbol + guard)[0]
    best = None
    for offset in range(-2 * slip, 2 * slip + 1, 2):
        index = chosen + offset
        inside = (index >= 0) & (index < len(sent))
        if not np.any(inside):
            continue
        rate = np.count_nonzero(bits[chosen[inside]] != sent[index[inside]]) / np.count_nonzero(inside)
        best = rate if best is None else min(best, rate)
    return best


def sweep(seeds, samples_per_symbol=8, num_symbols=3200, ebn0_db=12.0, processes=2, overrides=None, corners=False):
    """Starts over the seeds. With corners the offsets are +-2 % and +-100 ppm by the seed's parity, otherwise
    drawn over the whole range."""
    jobs = [(seed, (1 if seed % 2 == 0 else -1) if corners else 0, samples_per_symbol, num_symbols, ebn0_db,
             overrides or {}) for seed in seeds]
    with ProcessPoolExecutor(max_workers=processes) as pool:
        return list(pool.map(artm_trial, jobs))


def lock_metric_levels(samples_per_symbol=8, num_symbols=1200, seed=5, ebn0_db=12.0, settle=400):
    """Mean lock metric M over the decided correlation amplitude of the former acquisition, with the FLL and the
    timing loop frozen and the sequencer held in PHASE_ACQ, on the right parity and timing and on two false
    ones."""
    cases = (("right parity and timing", 0, 0.0), ("wrong parity", 1, 0.0), ("timing 0.3 symbol off", 0, 0.3))
    correlation = fixed_settings.artm_scales()["correlation"]
    frozen = dict(fll_shift=31, freq_dwell=64, phase_dwell=0xFFFF, lock_on_threshold=(1 << 20) - 1,
                  timing_kp_acq_mant=0, timing_kp_trk_mant=0, timing_ki_trk_mant=0)
    levels = []
    for name, parity, timing in cases:
        signal = artm_signal(num_symbols, seed, samples_per_symbol, ebn0_db, carrier_phase=0.5, timing_offset=timing)
        config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0, parity_offset=parity, **frozen)
        result = fixed_channel.run_channel(signal.words, config, fixed_settings.artm_coefficient_image())
        metric = np.array(result.trace.lock_metric[settle:])
        decided = np.array([step.correlation for step in result.trace.decisions[settle:]])
        former = np.mean(np.abs(decided[:, 0]) - np.abs(decided[:, 1]))
        levels.append((name, float(np.mean(metric)) / correlation, float(former) / correlation,
                       error_rate_after(result, signal.bits, settle)))
    return levels


# Eb/N0 of BER 1e-4 of the ARTM detector model (python -m cwmodel.fixed_artm)
HOLD_EBN0 = 10.0
HOLD_RATE_ERROR_PPM = 100.0
HOLD_FREQUENCY_OFFSET = 0.001
HOLD_START_OFFSET = 0.02


def run_hold(arguments):
    """Lock losses over a long run. The former acquisition starts on the right parity and timing with the FLL
    frozen and FREQ_ACQ one symbol long. ARTM-PSP starts from a random carrier phase and timing and acquires
    with its recommended settings."""
    seed, samples_per_symbol, num_symbols, ebn0_db, frequency_offset, former = arguments
    if former:
        signal = artm_signal(num_symbols, seed, samples_per_symbol, ebn0_db, rate_error_ppm=HOLD_RATE_ERROR_PPM,
                             carrier_phase=0.5, timing_offset=0.0, frequency_offset=frequency_offset)
        config = fixed_settings.artm_config(samples_per_symbol, artm_acq_enable=0, fll_shift=31, freq_dwell=1)
    else:
        signal = artm_signal(num_symbols, seed, samples_per_symbol, ebn0_db, rate_error_ppm=HOLD_RATE_ERROR_PPM,
                             frequency_offset=frequency_offset)
        config = fixed_settings.artm_config(samples_per_symbol)
    model = fixed_channel.FixedChannel(config, fixed_settings.artm_coefficient_image())
    scale = fixed_settings.artm_scales()["correlation"]
    states = []
    metric = []
    chunk = 1000 * samples_per_symbol
    for first in range(0, len(signal.words), chunk):
        model.feed(signal.words[first : first + chunk])
        states += model.trace.states
        metric += model.trace.lock_metric
        model.trace = fixed_channel.Trace()
    states = np.array(states)
    locked = np.flatnonzero(states == fixed_common.SEQ_LOCKED)
    out = dict(sps=samples_per_symbol, first=None, losses=model.sequencer.lock_losses,
               flips=model.sequencer.parity_flips, mean=None, least=None, rate=None, losses_after=None)
    if locked.size == 0:
        return out
    after = states[locked[0]:]
    held = np.array(metric)[locked[0]:][after == fixed_common.SEQ_LOCKED] / scale
    dropped = np.count_nonzero((after[:-1] >= fixed_common.SEQ_TRACK) & (after[1:] == fixed_common.SEQ_FREQ_ACQ))
    bits = np.array([bit.bit for bit in model.bits], dtype=np.int8)
    symbols = np.array([bit.symbol for bit in model.bits])
    out.update(first=int(locked[0]), mean=float(held.mean()), least=float(held.min()), losses_after=int(dropped),
               rate=aligned_error_rate(bits, symbols, signal.bits, int(locked[0]) + 100))
    return out


def aligned_error_rate(bits, symbols, sent, first, slip=6):
    chosen = np.nonzero(symbols >= first)[0]
    best = None
    for offset in range(-2 * slip, 2 * slip + 1, 2):
        index = chosen + offset
        inside = (index >= 0) & (index < len(sent))
        if np.any(inside):
            rate = np.count_nonzero(bits[chosen[inside]] != sent[index[inside]]) / np.count_nonzero(inside)
            best = rate if best is None else min(best, rate)
    return best


def hold(num_symbols, seed, ebn0_db, processes, frequency_offset=HOLD_START_OFFSET, former=False):
    jobs = [(seed, sps, num_symbols, ebn0_db, frequency_offset, former) for sps in (8, 4)]
    with ProcessPoolExecutor(max_workers=processes) as pool:
        results = list(pool.map(run_hold, jobs))
    for r in results:
        metric = "" if r["first"] is None else (
            f", {r['losses_after']} after the first lock, lock metric mean {r['mean']:.2f} and least "
            f"{r['least']:.2f} of |C|, BER after lock {r['rate']:.2e}")
        print(f"ARTM {r['sps']} samples/symbol at {ebn0_db} dB, seed {seed}, carrier offset {frequency_offset:.2%}"
              f"{' (former acquisition)' if former else ''}: first lock {r['first']}, {r['losses']} lock losses and "
              f"{r['flips']} parity flips in {num_symbols} symbols{metric}", flush=True)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.lock_sweep",
                                     description="ARTM CPM lock time over random phase and timing, carrier offset "
                                                 "within +-2 % and clock within +-100 ppm")
    parser.add_argument("--starts", type=int, default=50)
    parser.add_argument("--first-seed", type=int, default=1000)
    parser.add_argument("--sps", type=int, default=8)
    parser.add_argument("--symbols", type=int, default=3200)
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--target", type=int, default=3000)
    parser.add_argument("--ber-limit", type=float, default=0.01)
    parser.add_argument("--lock-in", type=float, default=0.03,
                        help="NCO error at TRACK entry, in percent of the symbol rate, counted as outside lock-in")
    parser.add_argument("--corners", action="store_true", help="offsets +-2 %% and +-100 ppm by seed parity")
    parser.add_argument("--set", nargs="*", default=[], metavar="FIELD=VALUE",
                        help="configuration overrides, for example cell_dwell=300")
    parser.add_argument("--cells", action="store_true",
                        help="print the ARTM-PSP lock metric in a right cell, on the wrong parity and off in timing")
    parser.add_argument("--levels", action="store_true", help="print the lock metric on right and false trellises")
    parser.add_argument("--hold", type=int, metavar="SYMBOLS",
                        help="instead, count lock losses over this many symbols at the Eb/N0 of HOLD_EBN0")
    parser.add_argument("--offset", type=float,
                        help="carrier offset of the hold in percent of the symbol rate (2, or 0.1 with --former)")
    parser.add_argument("--former", action="store_true",
                        help="the hold with the former acquisition from the right parity and timing")
    args = parser.parse_args(argv)

    if args.hold:
        offset = args.offset if args.offset is not None else 100 * (HOLD_FREQUENCY_OFFSET if args.former
                                                                      else HOLD_START_OFFSET)
        hold(args.hold, args.first_seed, HOLD_EBN0, args.processes, offset / 100, args.former)
        return 0

    if args.cells:
        from . import psp_study

        kinds = tuple(psp_study.CELL_KINDS)
        results = psp_study.cell_levels(args.sps, kinds, args.starts, args.first_seed, 600, args.processes, {})
        print(f"ARTM-PSP cell 0 entered after FREQ_ACQ, {args.sps} samples/symbol, {args.ebn0} dB, {args.starts} "
              f"starts per kind: M over |C| at t (mean / std / least / largest)")
        for kind in kinds:
            metric = np.array([r["metric"] for r in results if r["kind"] == kind])
            print(f"{kind:8s} " + " ".join(f"t{t}: {metric[:, t].mean():.2f}/{metric[:, t].std():.2f}/"
                                           f"{metric[:, t].min():.2f}/{metric[:, t].max():.2f}"
                                           for t in (150, 250, 350, 500, 599)), flush=True)
        return 0

    if args.levels:
        for name, level, former, rate in lock_metric_levels(args.sps, ebn0_db=args.ebn0):
            print(f"{name}: M {level:.2f} of the decided correlation (|C_i| - |C_q| {former:.2f}), BER {rate:.3f}")
        return 0

    overrides = {}
    for item in args.set:
        name, value = item.split("=")
        overrides[name] = int(value)
    start = time.time()
    results = sweep(range(args.first_seed, args.first_seed + args.starts), args.sps, args.symbols, args.ebn0,
                    args.processes, overrides, args.corners)
    limit = args.lock_in / 100
    for r in results:
        track = " ".join(f"{n}:{error * 100:+.4f}%:c{cell}" for n, error, cell in r["track"])
        rate = "None" if r["rate"] is None else f"{r['rate']:.4f}"
        print(f"seed {r['seed']} offset {r['offset'] * 100:+.3f} % {r['ppm']:+.0f} ppm timing {r['timing']:.2f}: "
              f"lock {r['lock']} BER after lock {rate} cells {r['cells']} reacquisitions {r['reacquisitions']} "
              f"losses {r['losses']} estimate {r['estimate']} TRACK {track}", flush=True)
    times = [r["lock"] for r in results if r["lock"] is not None]
    within = [lock for lock in times if lock <= args.target]
    true = [r for r in results if r["lock"] is not None and r["lock"] <= args.target and r["rate"] is not None
            and r["rate"] < args.ber_limit]
    false = [r for r in results if r["lock"] is not None and (r["rate"] is None or r["rate"] >= args.ber_limit)]
    outside = [r for r in results if any(abs(error) > limit for _, error, _ in r["track"])]
    errors = [abs(error) for r in results for _, error, _ in r["track"]]
    print(f"{len(within)} of {len(results)} starts reach LOCKED within {args.target} symbols, worst "
          f"{max(times) if times else None}")
    print(f"{len(true)} of {len(results)} lock truly (BER after lock below {args.ber_limit}) within {args.target} "
          f"symbols, {len(false)} lock falsely")
    print(f"{len(outside)} of {len(results)} enter TRACK with the NCO more than {args.lock_in} % off, largest "
          f"{max(errors) * 100 if errors else 0:.4f} %")
    print(f"{time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
