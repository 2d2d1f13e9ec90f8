"""Pull-in range and phase margin of the phase loop with the symbol-domain carrier phase
(python -m cwmodel.phase_pull_in)."""

import argparse
import math
import multiprocessing
import sys
import time
from dataclasses import dataclass
from typing import Callable

import numpy as np

from . import channel, fixed_channel, fixed_common, fixed_settings, waveforms

TRANSMIT_SPS = 16
FREQ_DWELL = 16
PULL_IN_SYMBOLS = 500
SETTLE_SYMBOLS = 100
FREQUENCY_TOLERANCE = 5e-4
AVERAGE_SYMBOLS = 64
KP_GRID = (0.04, 0.08, 0.12, 0.15, 0.2, 0.25)
OFFSET_GRID = (0.005, 0.01, 0.015, 0.02, 0.025, 0.03, 0.04)
TAKEOVER = 50
PCMFM_MAIN_TAP = 5


@dataclass(frozen=True)
class Mode:
    name: str
    waveform: str
    samples_per_symbol: int
    bits_per_symbol: int
    config: Callable
    image: Callable
    correlation: Callable
    delay: int  # whole proportional delay in symbols


MODES = {
    "soqpsk_mil": Mode("SOQPSK-MIL", waveforms.SOQPSK_MIL, 4, 1,
                       lambda: fixed_settings.soqpsk_config(fixed_common.MODE_SOQPSK_MIL, 4),
                       fixed_settings.coefficient_image,
                       lambda: fixed_settings.detector_scales(fixed_common.MODE_SOQPSK_MIL)["correlation"], 3),
    "soqpsk_tg": Mode("SOQPSK-TG", waveforms.SOQPSK_TG, 4, 1,
                      lambda: fixed_settings.soqpsk_config(fixed_common.MODE_SOQPSK_TG, 4),
                      fixed_settings.coefficient_image,
                      lambda: fixed_settings.detector_scales(fixed_common.MODE_SOQPSK_TG)["correlation"], 3),
    "pcm_fm": Mode("PCM/FM", waveforms.PCM_FM, 4, 1,
                   lambda: fixed_settings.pcmfm_config(samples_per_symbol=4),
                   lambda: fixed_settings.pcmfm_coefficient_image(True),
                   lambda: fixed_settings.pcmfm_scales(short=True)["correlation"], 3),
    "artm": Mode("ARTM", waveforms.ARTM_CPM, 8, 2,
                 lambda: fixed_settings.artm_config(8, artm_acq_enable=0),
                 fixed_settings.artm_coefficient_image,
                 lambda: fixed_settings.artm_scales()["correlation"], 4),
}


# Linearized loop


def loop_margin(kp, ki, delay, integrator_delay):
    """Phase margin in degrees, crossover in radians per symbol and stability of
    G(z) = kp z^-delay / (1 - z^-1) + ki z^-integrator_delay / (1 - z^-1)^2."""
    omega = np.linspace(1e-4, np.pi, 400000)
    z = np.exp(1j * omega)
    gain = kp * z ** -delay / (1 - 1 / z) + ki * z ** -integrator_delay / (1 - 1 / z) ** 2
    crossings = np.flatnonzero(np.diff(np.sign(np.abs(gain) - 1)) != 0)
    margins = [(math.degrees(np.angle(-gain[i])), omega[i]) for i in crossings]
    margin, crossover = min(margins, key=lambda item: abs(item[0])) if margins else (180.0, 0.0)

    # 1 + G = 0 times z^(L - 2) (z - 1)^2, highest power first, with L >= delay + 1, or times
    # z^(delay - 1) (z - 1) without the integrator
    if ki == 0:
        poly = np.zeros(delay + 1)
        poly[:2] = [1, -1]
        poly[delay] += kp
    else:
        poly = np.zeros(integrator_delay + 1)
        poly[:3] += [1, -2, 1]
        poly[delay] += kp
        poly[delay + 1] -= kp
        poly[integrator_delay] += ki
    stable = bool(np.all(np.abs(np.roots(poly)) < 1))
    return margin, crossover, stable


def integrator_delay(config, mode):
    """Symbols from the loop input of symbol n to the first record whose centre sees its integrator event at
    A(n + L) = s(n + L) + 6 samples: L + (6 * 4 / S - c) / 4 for a y[0] window centred at interpolant c, five
    more in PCM/FM for the main tap of the feed-forward filter and one more in ARTM for its late loop input.
    Rounded up, at least D + 1."""
    spec = MODES[mode]
    centre = config.tap_start[0] + config.tap_count[0] / 2
    delay = fixed_common.loop_delay(config.mode) + (6 * 4 / spec.samples_per_symbol - centre) / 4
    if config.mode == fixed_common.MODE_PCMFM:
        delay += PCMFM_MAIN_TAP
    if config.mode == fixed_common.MODE_ARTM:
        delay += 1
    return max(spec.delay + 1, math.ceil(delay))


def phase_unit(mode):
    return 2 * math.pi * MODES[mode].correlation() * 2.0**16 / 2.0**32


def loop_gains(config, mode, acquisition=True):
    """Kp and Ki per symbol that the registers of config give."""
    unit = phase_unit(mode)
    suffix = "acq" if acquisition else "trk"
    kp = getattr(config, f"phase_kp_{suffix}_mant") * 2.0 ** -getattr(config, f"phase_kp_{suffix}_shift") * unit
    ki = (getattr(config, f"phase_ki_{suffix}_mant") * 2.0 ** -getattr(config, f"phase_ki_{suffix}_shift") * unit
          * MODES[mode].samples_per_symbol)
    return kp, ki


def gain_fields(mode, kp, takeover=TAKEOVER):
    unit = phase_unit(mode)
    proportional = fixed_settings.gain_code(kp, unit)
    integral = fixed_settings.gain_code(kp / takeover, unit * MODES[mode].samples_per_symbol)
    return dict(phase_kp_acq_mant=proportional[0], phase_kp_acq_shift=proportional[1],
                phase_ki_acq_mant=integral[0], phase_ki_acq_shift=integral[1])


# Pull-in runs


def received_words(mode, num_symbols, seed, frequency_offset, ebn0_db):
    spec = MODES[mode]
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, spec.bits_per_symbol * num_symbols).astype(np.int8)
    # ARTM starts on the right parity and timing, because its parity is found by the retry and not by this loop
    timing = 0.0 if mode == "artm" else float(rng.uniform(0, 1))
    impairments = dict(carrier_phase=float(rng.uniform(0, 2 * np.pi)), frequency_offset=frequency_offset,
                       timing_offset=timing, rate_error_ppm=float(rng.choice((-100.0, 100.0))), ebn0_db=ebn0_db)
    options = dict(index=waveforms.PCM_FM_NOMINAL_INDEX) if mode == "pcm_fm" else {}
    sent = waveforms.transmit(spec.waveform, bits, TRANSMIT_SPS, **options)
    config = channel.ChannelConfig(output_sps=spec.samples_per_symbol, seed=seed, adc_peak=None, **impairments)
    received = channel.apply_channel(sent, config, rng).samples
    codes, _ = channel.adc(received, fixed_settings.ADC_PEAK)
    return [fixed_common.pack_axis_word(int(s.real), int(s.imag)) for s in codes]


def pull_in_config(mode, kp, takeover=TAKEOVER, aid=True):
    """The recommended settings with the FLL and the discriminator off and the sequencer held in PHASE_ACQ."""
    config = MODES[mode].config()
    extra = {} if aid else dict(freq_aid_dwell=0)
    return config.copy(fll_shift=31, freq_disc_enable=0, freq_dwell=FREQ_DWELL, phase_dwell=0xFFFF,
                       lock_on_threshold=(1 << 20) - 1, **gain_fields(mode, kp, takeover), **extra)


def run_pull_in(job):
    """Symbols of PHASE_ACQ until the NCO frequency stays within the tolerance of the carrier, or None."""
    mode, kp, takeover, offset, ebn0_db, seed, aid = job
    spec = MODES[mode]
    symbols = FREQ_DWELL + PULL_IN_SYMBOLS + SETTLE_SYMBOLS + AVERAGE_SYMBOLS + 40
    words = received_words(mode, symbols, seed, offset, ebn0_db)
    result = fixed_channel.run_channel(words, pull_in_config(mode, kp, takeover, aid), spec.image())
    trace = result.trace
    frequency = np.array(trace.nco_frequency, dtype=float)
    basepoints = np.array(trace.basepoints)
    basepoints = basepoints[basepoints < frequency.size]
    # The integrator jitters with the noise, so the error is averaged over a window
    error = frequency[basepoints] * spec.samples_per_symbol / 2**32 - offset
    error = np.abs(np.convolve(error, np.ones(AVERAGE_SYMBOLS) / AVERAGE_SYMBOLS, mode="valid"))
    states = np.array(trace.states[: basepoints.size])
    first = int(np.argmax(states == fixed_common.SEQ_PHASE_ACQ))
    outside = np.flatnonzero(error > FREQUENCY_TOLERANCE)
    settled = first if outside.size == 0 else int(outside[-1]) + 1
    if settled >= error.size - SETTLE_SYMBOLS:
        return job, None
    return job, settled - first


def pull_in_table(modes, kp_grid, offsets, takeover, starts, ebn0_points, seed, processes, aid=True):
    jobs = [(mode, kp, takeover, sign * offset, ebn0, seed + 7919 * index + 104729 * k, aid)
            for mode in modes for kp in kp_grid for offset in offsets for ebn0 in ebn0_points
            for index in range(starts) for k, sign in enumerate((1.0, -1.0))]
    with multiprocessing.Pool(processes) as pool:
        results = pool.map(run_pull_in, jobs, chunksize=1)
    table = {}
    for (mode, kp, _, offset, ebn0, _, _), symbols in results:
        table.setdefault((mode, kp, ebn0, abs(offset)), []).append(symbols)
    return table


def pull_in_range(table, mode, kp, ebn0, offsets):
    """Largest offset up to which every start pulled in within the dwell."""
    reached = 0.0
    for offset in sorted(offsets):
        times = table[(mode, kp, ebn0, offset)]
        if any(t is None or t > PULL_IN_SYMBOLS for t in times):
            break
        reached = offset
    return reached


def describe_margins(modes, kp_grid, takeover):
    for mode in modes:
        config = MODES[mode].config()
        delay = integrator_delay(config, mode)
        for kp in kp_grid:
            margin, crossover, stable = loop_margin(kp, kp / takeover, MODES[mode].delay, delay)
            print(f"{MODES[mode].name:11s} Kp {kp:5.3f} Ki {kp / takeover:.5f} delays {MODES[mode].delay} and {delay}: "
                  f"phase margin {margin:5.1f} deg at {crossover:.3f} rad/symbol, {'stable' if stable else 'UNSTABLE'}")


def describe_settings(modes):
    for mode in modes:
        config = MODES[mode].config()
        delay = integrator_delay(config, mode)
        for acquisition in (True, False):
            kp, ki = loop_gains(config, mode, acquisition)
            margin, crossover, stable = loop_margin(kp, ki, MODES[mode].delay, delay)
            name = "acquisition" if acquisition else "tracking"
            print(f"{MODES[mode].name:11s} recommended {name:11s} Kp {kp:.4f} Ki {ki:.6f} (Kp/Ki {kp / ki:5.0f}): "
                  f"phase margin {margin:5.1f} deg, {'stable' if stable else 'UNSTABLE'}")
        print(f"{MODES[mode].name:11s} phase_slope_limit {config.phase_slope_limit} "
              f"({config.phase_slope_limit / 2**32 / 64 * 100:.3f} % of the symbol rate)")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.phase_pull_in", description=__doc__)
    parser.add_argument("--mode", nargs="*", default=list(MODES), choices=list(MODES))
    parser.add_argument("--kp", nargs="*", type=float, default=list(KP_GRID))
    parser.add_argument("--offset", nargs="*", type=float, default=list(OFFSET_GRID),
                        help="carrier offsets in symbol rates, each taken with both signs")
    parser.add_argument("--takeover", type=float, default=TAKEOVER, help="Kp / Ki of the acquisition gains")
    parser.add_argument("--starts", type=int, default=2, help="random starts per offset and sign")
    parser.add_argument("--ebn0", nargs="*", type=float, default=[None, 12.0],
                        help="Eb/N0 points in dB, none for no noise")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=2, choices=(1, 2))
    parser.add_argument("--margin", action="store_true", help="only the phase margins, no runs")
    parser.add_argument("--no-aid", action="store_true", help="frequency aid off in PCM/FM as well")
    args = parser.parse_args(argv)

    print(f"takeover Kp/Ki {args.takeover:g}, pull-in within {PULL_IN_SYMBOLS} symbols of PHASE_ACQ to "
          f"{FREQUENCY_TOLERANCE:.2%} of the symbol rate over {AVERAGE_SYMBOLS} symbols, FLL and discriminator off",
          flush=True)
    describe_margins(args.mode, args.kp, args.takeover)
    describe_settings(args.mode)
    if args.margin:
        return 0

    start = time.time()
    table = pull_in_table(args.mode, args.kp, args.offset, args.takeover, args.starts, args.ebn0, args.seed,
                          args.processes, not args.no_aid)
    for mode in args.mode:
        for ebn0 in args.ebn0:
            noise = "no noise" if ebn0 is None else f"{ebn0:g} dB"
            for kp in args.kp:
                times = [table[(mode, kp, ebn0, offset)] for offset in sorted(args.offset)]
                cells = " ".join("/".join("-" if t is None else str(t) for t in row) for row in times)
                reached = pull_in_range(table, mode, kp, ebn0, args.offset)
                print(f"{MODES[mode].name:11s} {noise:8s} Kp {kp:5.3f}: pull-in range {reached:.2%}   "
                      f"symbols per offset {cells}", flush=True)
    print(f"{time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
