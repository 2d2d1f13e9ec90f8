"""Bit error rate of the floating-point SOQPSK detector."""

import argparse
import math
import sys
import time

import numpy as np

from . import channel, float_detector, pulses, waveforms

DEFAULT_POINTS = (7.0, 8.0, 9.0, 9.5, 10.0, 10.5)

# Squared distances of SOQPSK-MIL with the 2-state PAM detector (thesis, sections 4.3 and 4.4)
MIL_D0 = 1.73
MIL_D1 = 2.36
MIL_PAM_D2 = (2.83, 3.03)


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def mil_pam_bound(ebn0_db):
    """Union bound (4.9) for the 2-state PAM detector, d2 averaged over the ends of its range."""
    x = 10.0 ** (ebn0_db / 10.0)
    bound = q_function(math.sqrt(MIL_D0 * x)) + q_function(math.sqrt(MIL_D1 * x))
    bound += sum(q_function(math.sqrt(d * x)) for d in MIL_PAM_D2) / len(MIL_PAM_D2)
    return bound


def ebn0_at(ebn0_points, ber_points, target):
    """Eb/N0 where the BER crosses target, linear in log10(BER) between measured points."""
    pairs = [(e, b) for e, b in zip(ebn0_points, ber_points) if b > 0]
    for (e_low, b_low), (e_high, b_high) in zip(pairs, pairs[1:]):
        if b_low >= target >= b_high and b_low != b_high:
            slope = (math.log10(target) - math.log10(b_low)) / (math.log10(b_high) - math.log10(b_low))
            return e_low + slope * (e_high - e_low)
    return None


def bound_ebn0_at(target, low=4.0, high=14.0):
    for _ in range(60):
        middle = 0.5 * (low + high)
        if mil_pam_bound(middle) > target:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def run_frame(mode, bits, ebn0_db, rng, path, output_sps, pulse_set, traceback_depth):
    if path == "direct":
        sent = waveforms.transmit(mode, bits, float_detector.INTERPOLANTS_PER_SYMBOL)
        received = channel.add_noise(sent.samples, sent.samples_per_symbol, ebn0_db, 1, rng)
        interpolants = received
    else:
        sent = waveforms.transmit(mode, bits, 16)
        config = channel.ChannelConfig(ebn0_db=ebn0_db, output_sps=output_sps, adc_peak=None)
        received = channel.apply_channel(sent, config, rng)
        interpolants = float_detector.ideal_interpolants(received.samples, output_sps)
    detector = float_detector.SoqpskPamDetector(pulse_set, traceback_depth)
    decided = detector.detect(interpolants, bits.size).bits
    return int(np.count_nonzero(decided != bits))


def measure(mode, ebn0_db, num_bits, rng, frame_bits=100_000, path="direct", output_sps=4.0,
            pulse_set=None, traceback_depth=32):
    """(errors, bits) over independent frames of frame_bits each."""
    if pulse_set is None:
        pulse_set = pulses.soqpsk_pulses(mode, float_detector.INTERPOLANTS_PER_SYMBOL)
    errors = 0
    done = 0
    while done < num_bits:
        count = min(frame_bits, num_bits - done)
        bits = rng.integers(0, 2, count).astype(np.int8)
        errors += run_frame(mode, bits, ebn0_db, rng, path, output_sps, pulse_set, traceback_depth)
        done += count
    return errors, done


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.ber", description=__doc__)
    parser.add_argument("--mode", default=waveforms.SOQPSK_MIL, choices=(waveforms.SOQPSK_MIL, waveforms.SOQPSK_TG))
    parser.add_argument("--bits", type=float, default=1e6)
    parser.add_argument("--ebn0", type=float, nargs="+", default=list(DEFAULT_POINTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--path", choices=("direct", "channel"), default="direct",
                        help="direct: white noise on 4 samples per symbol; channel: 16 samples per symbol "
                             "through the down-converter")
    parser.add_argument("--output-sps", type=float, default=4.0)
    parser.add_argument("--taps", type=int, nargs=2, metavar=("G0", "G1"))
    parser.add_argument("--traceback-depth", type=int, default=32)
    parser.add_argument("--target", type=float, default=1e-4)
    parser.add_argument("--expect", type=float, help="fail unless the Eb/N0 at the target BER is within --tolerance")
    parser.add_argument("--tolerance", type=float, default=0.3)
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    taps = tuple(args.taps) if args.taps else None
    pulse_set = pulses.soqpsk_pulses(args.mode, float_detector.INTERPOLANTS_PER_SYMBOL, taps)

    print(f"{args.mode}, {int(args.bits)} bits per point, path {args.path}, D = {args.traceback_depth}")
    print(f"{'Eb/N0 dB':>9} {'errors':>8} {'BER':>10} {'bound':>10} {'seconds':>8}")
    rates = []
    for ebn0 in args.ebn0:
        start = time.time()
        errors, count = measure(args.mode, ebn0, int(args.bits), rng, path=args.path,
                                output_sps=args.output_sps, pulse_set=pulse_set,
                                traceback_depth=args.traceback_depth)
        rates.append(errors / count)
        bound = f"{mil_pam_bound(ebn0):10.3e}" if args.mode == waveforms.SOQPSK_MIL else f"{'-':>10}"
        print(f"{ebn0:9.2f} {errors:8d} {errors / count:10.3e} {bound} {time.time() - start:8.1f}")

    crossing = ebn0_at(args.ebn0, rates, args.target)
    if crossing is None:
        print(f"BER {args.target:g} is not bracketed by the measured points")
    else:
        print(f"Eb/N0 at BER {args.target:g}: {crossing:.2f} dB")
    if args.mode == waveforms.SOQPSK_MIL:
        print(f"union bound (4.9) at BER {args.target:g}: {bound_ebn0_at(args.target):.2f} dB")

    if args.expect is not None:
        if crossing is None or abs(crossing - args.expect) > args.tolerance:
            print(f"FAIL: expected {args.expect:.2f} dB within {args.tolerance:.2f} dB")
            return 1
        print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
