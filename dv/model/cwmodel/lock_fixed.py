"""Lock time of the bit-exact PCM/FM channel from random starts."""

import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import channel, fixed_channel, fixed_common, fixed_settings, waveforms

TRANSMIT_SPS = 16
LOCK_TARGET = 3000
SLIPS = range(-2, 3)

# Carrier offset in symbol rates and clock error in ppm, taken in turn
CORNERS = ((0.02, 100.0), (-0.02, -100.0), (0.02, -100.0), (-0.02, 100.0))


def received_words(num_symbols, seed, index, samples_per_symbol, ebn0_db, frequency_offset, rate_error_ppm):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, num_symbols).astype(np.int8)
    impairments = dict(carrier_phase=float(rng.uniform(0, 2 * np.pi)), frequency_offset=frequency_offset,
                       timing_offset=float(rng.uniform(0, 1)), rate_error_ppm=rate_error_ppm, ebn0_db=ebn0_db)
    sent = waveforms.transmit(waveforms.PCM_FM, bits, TRANSMIT_SPS, index=index)
    config = channel.ChannelConfig(output_sps=samples_per_symbol, seed=seed, adc_peak=None, **impairments)
    received = channel.apply_channel(sent, config, rng).samples
    codes, _ = channel.adc(received, fixed_settings.ADC_PEAK)
    return bits, [fixed_common.pack_axis_word(int(s.real), int(s.imag)) for s in codes]


def run_start(job):
    seed, index, table_index, sps, ebn0_db, corner, symbols, overrides = job
    frequency_offset, ppm = CORNERS[corner % len(CORNERS)]
    bits, words = received_words(symbols, seed, index, sps, ebn0_db, frequency_offset, ppm)
    config = fixed_settings.pcmfm_config(table_index, sps, **overrides)
    short = config.tap_count[0] < fixed_settings.PCMFM_FULL_WINDOWS[0]
    result = fixed_channel.run_channel(words, config, fixed_settings.pcmfm_coefficient_image(short), trace=True)
    lock = result.first_locked_symbol()

    # Bit errors over the locked bits at the best alignment, because a random timing offset can leave the
    # receiver a symbol early or late. Record m carries data bit m - 2.
    locked = [(bit.symbol - 2, bit.bit) for bit in result.bits if bit.locked]
    best = None
    for slip in SLIPS:
        pairs = [(k + slip, value) for k, value in locked if 0 <= k + slip < symbols]
        errors = sum(int(value != bits[k]) for k, value in pairs)
        if best is None or errors < best[0]:
            best = (errors, len(pairs), slip)
    errors, counted, slip = best if best else (0, 0, 0)
    return dict(seed=seed, frequency_offset=frequency_offset, ppm=ppm, lock=lock, errors=errors, counted=counted,
                slip=slip, reacquisitions=result.reacquisitions, losses=result.lock_losses)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.lock_fixed", description=__doc__)
    parser.add_argument("--index", type=float, default=waveforms.PCM_FM_NOMINAL_INDEX)
    parser.add_argument("--table-index", type=float, help="index of the tables (default --index)")
    parser.add_argument("--sps", type=int, default=4)
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--starts", type=int, default=50)
    parser.add_argument("--symbols", type=int, default=LOCK_TARGET + 400)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--processes", type=int, default=2, choices=(1, 2))
    parser.add_argument("--set", nargs="*", default=[], metavar="FIELD=VALUE",
                        help="configuration overrides, for example freq_dwell=400")
    args = parser.parse_args(argv)

    overrides = {}
    for item in args.set:
        name, value = item.split("=")
        overrides[name] = int(value)
    table_index = args.index if args.table_index is None else args.table_index
    jobs = [(args.seed + k, args.index, table_index, args.sps, args.ebn0, k, args.symbols, overrides) for k in range(args.starts)]
    print(f"PCM/FM h = {args.index}, tables for h = {table_index}, {args.sps} samples per symbol, Eb/N0 {args.ebn0} dB, {args.starts} starts, "
          f"overrides {overrides}")
    start = time.time()
    if args.processes == 1:
        results = list(map(run_start, jobs))
    else:
        with multiprocessing.Pool(args.processes) as pool:
            results = pool.map(run_start, jobs)
    for r in results:
        print(f"seed {r['seed']:6d} offset {r['frequency_offset']:+.3f} {r['ppm']:+6.0f} ppm lock {r['lock']} "
              f"reacq {r['reacquisitions']} losses {r['losses']} errors {r['errors']}/{r['counted']} slip {r['slip']}")
    locks = [r["lock"] for r in results]
    within = sum(1 for lock in locks if lock is not None and lock <= LOCK_TARGET)
    known = [lock for lock in locks if lock is not None]
    worst = max(known) if len(known) == len(locks) else None
    print(f"locked within {LOCK_TARGET} symbols: {within} of {len(locks)}, worst lock symbol {worst}, "
          f"median {np.median(known) if known else None}, {time.time() - start:.0f} s")
    return 0 if within == len(locks) else 1


if __name__ == "__main__":
    sys.exit(main())
