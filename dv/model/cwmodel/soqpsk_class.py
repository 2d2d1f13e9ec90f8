"""Trellis classes of SOQPSK: fresh starts on a clean signal and noisy starts of the BER frames."""

import argparse
import math
import multiprocessing
import sys
from dataclasses import dataclass

import numpy as np

from . import ber_fixed, channel, fixed_channel, fixed_common, fixed_settings, waveforms

MODE_CODES = {waveforms.SOQPSK_MIL: fixed_common.MODE_SOQPSK_MIL,
              waveforms.SOQPSK_TG: fixed_common.MODE_SOQPSK_TG}
TRANSMIT_SPS = 16
SAMPLES_PER_SYMBOL = 4
START_SYMBOLS = 400
START_SETTLE = 40
LAGS = range(-3, 4)


def signal_class(bits, first_symbol, quarter_turns):
    """Parity of phase (quarter turns), sign state and symbol count of the transmitted symbols, counted from
    first_symbol with the carrier turned by quarter_turns."""
    alpha = waveforms.soqpsk_precode(bits)
    phase = int(np.sum(alpha[:first_symbol]))
    sign = 0
    for symbol in alpha[:first_symbol].tolist():
        sign = (sign + symbol + 1) & 1
    return (phase + quarter_turns + sign) & 1


def path_class(theta, sign_state, count):
    return ((theta >> 14) + sign_state + count) & 1


def lag_errors(output, sent, first, last):
    """Bit errors of output[first:last] against the sent bits shifted by each lag."""
    errors = {}
    for lag in LAGS:
        if first - lag >= 0 and last - lag <= len(sent) and last <= len(output):
            errors[lag] = int(np.count_nonzero(output[first:last] != sent[first - lag : last - lag]))
    return errors


@dataclass
class FreshStart:
    mode: str
    seed: int
    first_symbol: int
    quarter_turns: int
    errors: dict

    @property
    def late(self):
        return self.errors[0] > 0


def fresh_start(mode, seed, first_symbol, quarter_turns, symbols=START_SYMBOLS):
    """Open-loop channel started at symbol first_symbol of a clean signal whose carrier is turned by a whole
    number of quarter turns, so that the only error left is the class of the fresh trellis."""
    bits = np.random.default_rng(seed).integers(0, 2, symbols + first_symbol).astype(np.int8)
    sent = waveforms.transmit(mode, bits, TRANSMIT_SPS)
    config = channel.ChannelConfig(output_sps=SAMPLES_PER_SYMBOL, carrier_phase=quarter_turns * math.pi / 2,
                                   seed=seed)
    received = channel.apply_channel(sent, config).samples[first_symbol * SAMPLES_PER_SYMBOL :]
    samples = [(int(s.real), int(s.imag)) for s in received]
    settings = fixed_settings.open_loop(fixed_settings.soqpsk_config(MODE_CODES[mode]))
    result = fixed_channel.run_channel(samples, settings, fixed_settings.coefficient_image(), trace=False)
    output = result.bit_values
    errors = lag_errors(output, bits[first_symbol:], START_SETTLE, len(output) - max(LAGS))
    return FreshStart(mode, seed, first_symbol, quarter_turns, errors)


def fresh_starts(mode, seeds=(5, 6), first_symbols=range(4)):
    return [fresh_start(mode, seed, first, quarter) for seed in seeds for first in first_symbols
            for quarter in range(4)]


def noisy_start(job):
    """BER frame with noise from the first symbol, scored at every lag after the settling symbols."""
    mode, ebn0_db, frame = job
    layout = ber_fixed.FrameLayout(preamble=0)
    point = ber_fixed.Point(mode, ebn0_db)
    tally = ber_fixed.run_frame(point, frame, layout)
    return mode, frame, tally.fixed_errors, tally.slipped_frames


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.soqpsk_class", description=__doc__)
    parser.add_argument("--mode", nargs="+", default=list(MODE_CODES), choices=list(MODE_CODES))
    parser.add_argument("--frames", type=int, default=0, help="noisy-start BER frames per mode")
    parser.add_argument("--ebn0", type=float, default=9.0)
    parser.add_argument("--processes", type=int, default=2, choices=(1, 2))
    args = parser.parse_args(argv)

    for mode in args.mode:
        starts = fresh_starts(mode)
        late = [s for s in starts if s.late]
        print(f"{mode}: {len(late)} of {len(starts)} clean open-loop starts not on the data")
        for start in late:
            print(f"  seed {start.seed}, first symbol {start.first_symbol}, {start.quarter_turns} quarter turns, "
                  f"errors by lag {start.errors}")

    if args.frames:
        jobs = [(mode, args.ebn0, frame) for mode in args.mode for frame in range(args.frames)]
        with multiprocessing.Pool(args.processes) as pool:
            results = pool.map(noisy_start, jobs)
        for mode in args.mode:
            rows = [r for r in results if r[0] == mode]
            slipped = [r[1] for r in rows if r[3]]
            spoiled = [r[1] for r in rows if r[2] > 20]
            print(f"{mode}: {len(rows)} frames at {args.ebn0:g} dB with noise from symbol 0, "
                  f"{len(slipped)} slipped {slipped}, {len(spoiled)} with more than 20 errors {spoiled}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
