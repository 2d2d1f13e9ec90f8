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

# (seed, carrier offset in symbol rates) of the open-loop lock metric runs
UNLOCKED_STARTS = ((1, 0.005), (2, 0.01), (3, 0.02), (4, -0.01), (5, 0.003))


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


@dataclass
class CarrierStep:
    errors: dict
    burst: int
    timing_integrator: int
    timing_ppm: float
    takeover: int | None
    lock_losses: list


def takeover_symbol(result, step_symbol, end=None, hold=16):
    """First symbol after step_symbol from which the best state stays in the other class for hold symbols.
    A lock loss flushes the trellis, so the search stops at end."""
    classes = [acs.best_state >> 1 for acs in result.trace.decisions][:end]
    before = classes[step_symbol - 1]
    for symbol in range(step_symbol, len(classes) - hold):
        if all(c != before for c in classes[symbol : symbol + hold]):
            return symbol
    return None


def lost_symbols(result, first):
    """Symbols from first on at which the sequencer left TRACK or LOCKED for FREQ_ACQ."""
    states = result.trace.states
    return [n for n in range(max(first, 1), len(states))
            if states[n] == fixed_common.SEQ_FREQ_ACQ
            and states[n - 1] in (fixed_common.SEQ_TRACK, fixed_common.SEQ_LOCKED)]


def step_settings(mode, timing_limit=False, depth=None):
    """The settings of ber_fixed.channel_config, optionally with the recommended timing limit put back and
    another traceback depth. The lock-off threshold stays at 0, because the lock filter is still empty when
    these settings reach LOCKED."""
    settings = ber_fixed.channel_config(mode, SAMPLES_PER_SYMBOL)
    recommended = fixed_settings.soqpsk_config(MODE_CODES[mode], SAMPLES_PER_SYMBOL)
    changes = {}
    if timing_limit:
        changes["timing_limit"] = recommended.timing_limit
    if depth is not None:
        changes["traceback_depth"] = depth
    return settings.copy(**changes)


def quarter_turn_step(mode, seed, ebn0_db=15.0, step_symbol=1000, symbols=3000, settings=None):
    """Channel taken straight to LOCKED as in ber_fixed, with the carrier turned by a quarter turn at
    step_symbol. Returns the bit errors by lag from 500 symbols after the step, the errors in those 500
    symbols, the largest timing integrator after the step, the symbol at which the other class took the lead
    and the symbols at which the lock was lost."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, symbols).astype(np.int8)
    sent = waveforms.transmit(mode, bits, TRANSMIT_SPS)
    config = channel.ChannelConfig(output_sps=SAMPLES_PER_SYMBOL, adc_peak=None, ebn0_db=ebn0_db, carrier_phase=0.3)
    received = channel.apply_channel(sent, config, rng).samples
    received[step_symbol * SAMPLES_PER_SYMBOL :] *= 1j
    codes, _ = channel.adc(received, ber_fixed.ADC_PEAK)
    samples = list(zip(codes.real.astype(np.int64).tolist(), codes.imag.astype(np.int64).tolist()))
    if settings is None:
        settings = step_settings(mode)
    result = fixed_channel.run_channel(samples, settings, fixed_settings.coefficient_image())
    output = result.bit_values
    settled = step_symbol + 500
    errors = lag_errors(output, bits, settled, min(len(output), symbols) - max(LAGS))
    burst = int(np.count_nonzero(output[step_symbol - 10 : settled] != bits[step_symbol - 10 : settled]))
    integrator = max(abs(event.timing_integrator) for event in result.trace.events[step_symbol:])
    losses = lost_symbols(result, step_symbol)
    takeover = takeover_symbol(result, step_symbol, losses[0] if losses else None)
    return CarrierStep(errors, burst, integrator, integrator / settings.counter_step * 1e6, takeover, losses)


def unlocked_metric(mode, ebn0_db=12.0, symbols=1000, skip=200):
    """Mean and peak of M over open-loop runs on a turning carrier, as fractions of the decided correlation."""
    scale = fixed_settings.detector_scales(MODE_CODES[mode])["correlation"]
    settings = fixed_settings.open_loop(fixed_settings.soqpsk_config(MODE_CODES[mode]))
    means, peaks = [], []
    for seed, offset in UNLOCKED_STARTS:
        bits = np.random.default_rng(seed).integers(0, 2, symbols).astype(np.int8)
        sent = waveforms.transmit(mode, bits, TRANSMIT_SPS)
        config = channel.ChannelConfig(output_sps=SAMPLES_PER_SYMBOL, carrier_phase=1.0, frequency_offset=offset,
                                       ebn0_db=ebn0_db, seed=seed)
        samples = [(int(s.real), int(s.imag)) for s in channel.apply_channel(sent, config).samples]
        result = fixed_channel.run_channel(samples, settings, fixed_settings.coefficient_image())
        metric = np.array(result.trace.lock_metric[skip:]) / scale
        means.append(metric.mean())
        peaks.append(metric.max())
    return float(np.mean(means)), float(np.max(peaks))


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.soqpsk_class", description=__doc__)
    parser.add_argument("--mode", nargs="+", default=list(MODE_CODES), choices=list(MODE_CODES))
    parser.add_argument("--frames", type=int, default=0, help="noisy-start BER frames per mode")
    parser.add_argument("--ebn0", type=float, default=9.0)
    parser.add_argument("--processes", type=int, default=2, choices=(1, 2))
    parser.add_argument("--unlocked", action="store_true", help="lock metric of open-loop runs at 12 dB")
    parser.add_argument("--step", action="store_true", help="quarter turn of the carrier in LOCKED at 15 dB")
    parser.add_argument("--timing-limit", action="store_true",
                        help="quarter turn with the recommended timing_limit in place of 0")
    parser.add_argument("--depth", type=int, choices=(16, 24, 32, 40, 48), help="traceback depth of the quarter turn")
    parser.add_argument("--no-starts", action="store_true", help="leave out the clean open-loop starts")
    args = parser.parse_args(argv)

    for mode in [] if args.no_starts else args.mode:
        starts = fresh_starts(mode)
        late = [s for s in starts if s.late]
        print(f"{mode}: {len(late)} of {len(starts)} clean open-loop starts not on the data")
        for start in late:
            print(f"  seed {start.seed}, first symbol {start.first_symbol}, {start.quarter_turns} quarter turns, "
                  f"errors by lag {start.errors}")

    if args.unlocked:
        for mode in args.mode:
            mean, peak = unlocked_metric(mode)
            print(f"{mode}: open-loop lock metric at 12 dB, mean {mean:.3f}, peak {peak:.3f} of the decided "
                  "correlation")

    if args.step:
        for mode in args.mode:
            settings = step_settings(mode, args.timing_limit, args.depth)
            print(f"{mode}: quarter turn at symbol 1000, D = {settings.traceback_depth}, timing_limit "
                  f"{settings.timing_limit}")
            for seed in (1, 2, 3):
                step = quarter_turn_step(mode, seed, settings=settings)
                lag = min(step.errors, key=step.errors.get)
                print(f"{mode}: quarter turn in LOCKED, seed {seed}, {step.burst} bit errors in 500 symbols, "
                      f"then bits at lag {lag} with {step.errors[lag]} errors, largest timing integrator "
                      f"{step.timing_integrator} ({step.timing_ppm:.0f} ppm), other class leads from "
                      f"{step.takeover or 'no symbol before a loss'}, lock lost at {step.lock_losses or 'no symbol'}",
                      flush=True)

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
