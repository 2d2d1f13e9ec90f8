"""ARTM frequency and parity estimator of FREQ_ACQ, bit-exact, and its study over random starts."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field

import numpy as np

from . import artm, fixed_settings, lock_sweep, waveforms
from .fixed_common import as_sample_pairs, rsh, sat, wrap_signed
from .fixed_detector import loop_gain, pulse_taps
from .fixed_front import Agc, DcRemover, FrequencyAcquisition, InterpolatorCounter, farrow
from .fixed_pcmfm import matched_filter
from .freq_disc import cordic_angle

# Widths and shifts, named as cw_pkg would name them
ARTM_EST_PHASES = (0, 1, 2, 3)
ARTM_EST_PRODUCT_SHIFT = 13
ARTM_EST_SQUARE_SHIFT = 14
ARTM_EST_POWER_WIDTH = 16
ARTM_EST_SUM_WIDTH = 26
ARTM_EST_ANGLE_INPUT_WIDTH = 14

# Per block of symbols the bank has room for the on-time phase and two more. Block b of the sum serves the
# pair EXTRA_SCHEDULE[b mod 3], so over three blocks every late phase is filtered on two of them.
EXTRA_SCHEDULE = ((1, 2), (2, 3), (3, 1))


def fourth_power(current, previous):
    """(y0(n) conj(y0(n-1)))^4 with its rounding shifts, 16 bits per component."""
    pi = current[0] * previous[0] + current[1] * previous[1]
    pq = current[1] * previous[0] - current[0] * previous[1]
    ai = sat(rsh(pi, ARTM_EST_PRODUCT_SHIFT), ARTM_EST_POWER_WIDTH)
    aq = sat(rsh(pq, ARTM_EST_PRODUCT_SHIFT), ARTM_EST_POWER_WIDTH)
    bi = sat(rsh(ai * ai - aq * aq, ARTM_EST_SQUARE_SHIFT), ARTM_EST_POWER_WIDTH)
    bq = sat(rsh(2 * ai * aq, ARTM_EST_SQUARE_SHIFT), ARTM_EST_POWER_WIDTH)
    ci = sat(rsh(bi * bi - bq * bq, ARTM_EST_SQUARE_SHIFT), ARTM_EST_POWER_WIDTH)
    cq = sat(rsh(2 * bi * bq, ARTM_EST_SQUARE_SHIFT), ARTM_EST_POWER_WIDTH)
    return ci, cq


def magnitude(value):
    """max + min / 2 of the component magnitudes, within 12 % above the true magnitude."""
    a, b = abs(value[0]), abs(value[1])
    return max(a, b) + (min(a, b) >> 1)


def normalize(value, width=ARTM_EST_ANGLE_INPUT_WIDTH):
    """Both components shifted right by max(0, bit length of the larger magnitude - (width - 1))."""
    largest = max(abs(value[0]), abs(value[1]))
    shift = max(0, largest.bit_length() - (width - 1))
    return value[0] >> shift, value[1] >> shift


@dataclass
class EstimatorDecision:
    phase: int
    parity: int
    angle: int
    fll_step: int
    magnitudes: dict
    sums: dict


@dataclass
class ArtmEstimator:
    """Sums of the fourth power per interpolant phase and tag parity over the last symbols of FREQ_ACQ."""

    phases: tuple = ARTM_EST_PHASES
    sums: dict = field(default_factory=dict)
    counts: dict = field(default_factory=dict)
    previous: dict = field(default_factory=dict)

    def clear(self):
        self.sums = {}
        self.counts = {}
        self.previous = {}

    def symbol(self, parity, records):
        """records maps each phase filtered at this symbol to its y0. A phase not filtered at the symbol
        before has no product at this one."""
        for phase, y0 in records.items():
            before = self.previous.get(phase)
            if before is not None:
                key = (phase, parity)
                ci, cq = fourth_power(y0, before)
                si, sq = self.sums.get(key, (0, 0))
                self.sums[key] = (sat(si + ci, ARTM_EST_SUM_WIDTH), sat(sq + cq, ARTM_EST_SUM_WIDTH))
                self.counts[key] = self.counts.get(key, 0) + 1
        self.previous = dict(records)

    def decide(self, mant, shift):
        """Largest sum over phases and parities (lowest phase, then parity 0, on a tie), its angle and the
        frequency step. On a 4/16 symbol the fourth power is -exp(j 8 pi f T), so the angle is taken of -S."""
        magnitudes = {key: magnitude(value) for key, value in self.sums.items()}
        order = sorted(magnitudes, key=lambda key: (-magnitudes[key], key[0], key[1]))
        phase, parity = order[0] if order else (0, 0)
        si, sq = self.sums.get((phase, parity), (0, 0))
        ni, nq = normalize((-si, -sq))
        angle = wrap_signed(cordic_angle(ni, nq), 16)
        return EstimatorDecision(phase, parity, angle, loop_gain(angle, mant, shift), magnitudes, dict(self.sums))


def step_register(samples_per_symbol):
    """Mantissa and shift of the FLL step per unit of angle: 2^14 / S of 2^-32 cycle per sample."""
    return fixed_settings.gain_code(2.0**14 / samples_per_symbol, 2.0**16)


# Open-loop front end of FREQ_ACQ: the FLL and the timing loop hold still, so the DC remover, AGC, NCO and
# interpolator of the channel model run alone.


def open_loop_interpolants(words, config):
    """Interpolants (pairs) and their positions in samples."""
    dc = DcRemover()
    agc = Agc(config)
    nco = FrequencyAcquisition(config)
    nco.fll_enable = False
    counter = InterpolatorCounter()
    window = [(0, 0)] * 4
    values = []
    positions = []
    for j, x in enumerate(as_sample_pairs(words)):
        y = agc.process(j, dc.process(x, config.dc_shift), config, False)
        derotated, _, _ = nco.process(y, config, 0)
        window = window[1:] + [derotated]
        if j < 2:
            continue
        b = j - 2
        _, mus = counter.step(config, 0)
        a, c0, c1, c2 = window
        for mu in mus:
            values.append((farrow(a[0], c0[0], c1[0], c2[0], mu), farrow(a[1], c0[1], c1[1], c2[1], mu)))
            positions.append(b + mu / 65536.0)
    return values, np.array(positions)


def y0_streams(interpolants, config, image, num_symbols, parity_offset=0):
    """y0[p][m] for every phase p, with the pulse of symbol m's tag parity."""
    x = np.array(interpolants, dtype=np.int64)[None]
    out = np.zeros((4, num_symbols, 2), dtype=np.int64)
    parities = (np.arange(num_symbols) + parity_offset) & 1
    for parity in (0, 1):
        taps = pulse_taps(image, config, parity)[0][1]
        for phase in range(4):
            y = matched_filter(x, taps, phase, config.mf_shift, num_symbols)[0]
            out[phase, parities == parity] = y[parities == parity]
    return out


# Study over random starts


SETTLE_SYMBOLS = 64
BLOCK_SYMBOLS = 32
SCHEDULES = {
    "on-time only": lambda block: (),
    "phases 1 and 2": lambda block: (1, 2),
    "cycled": lambda block: EXTRA_SCHEDULE[block % 3],
    "all four": lambda block: (1, 2, 3),
}


@dataclass
class StartDraw:
    seed: int
    samples_per_symbol: int
    frequency_offset: float
    rate_error_ppm: float
    timing_offset: float
    carrier_phase: float


def draw(seed, samples_per_symbol):
    rng = np.random.default_rng(seed + 7919 * samples_per_symbol)
    return StartDraw(seed, samples_per_symbol, float(rng.uniform(-0.02, 0.02)), float(rng.choice([-100.0, 100.0])),
                     float(rng.uniform(0, 1)), float(rng.uniform(0, 2 * np.pi)))


def true_alignment(start, positions, symbol, phase):
    """Transmitted symbol nearest the interpolant 4 symbol + phase, and the timing error there in symbols."""
    t = positions[4 * symbol + phase] / start.samples_per_symbol
    source = (1 + start.rate_error_ppm * 1e-6) * (t - start.timing_offset)
    nearest = int(np.round(source))
    return nearest, source - nearest


def run_estimate(y0, parities, first, last, schedule, mant, shift):
    estimator = ArtmEstimator()
    for n in range(first, last + 1):
        block = (n - first) // BLOCK_SYMBOLS
        phases = (0,) + tuple(schedule(block))
        estimator.symbol(int(parities[n]), {p: (int(y0[p, n, 0]), int(y0[p, n, 1])) for p in phases})
    return estimator.decide(mant, shift)


def study_start(job):
    seed, samples_per_symbol, lengths, ebn0_db = job
    start = draw(seed, samples_per_symbol)
    total = SETTLE_SYMBOLS + max(lengths) + 24
    signal = lock_sweep.artm_signal(total, seed, samples_per_symbol, ebn0_db, frequency_offset=start.frequency_offset,
                                    rate_error_ppm=start.rate_error_ppm, carrier_phase=start.carrier_phase,
                                    timing_offset=start.timing_offset)
    config = fixed_settings.artm_config(samples_per_symbol, fll_shift=31)
    image = fixed_settings.artm_coefficient_image()
    interpolants, positions = open_loop_interpolants(signal.words, config)
    count = min(total, (len(interpolants) - 20) // 4)
    y0 = y0_streams(interpolants, config, image, count)
    parities = np.arange(count) & 1
    mant, shift = step_register(samples_per_symbol)
    rows = []
    for length in lengths:
        last = SETTLE_SYMBOLS + length
        for name, schedule in SCHEDULES.items():
            decision = run_estimate(y0, parities, last - length + 1, last, schedule, mant, shift)
            estimate = decision.angle / 2.0**18
            nearest, error = true_alignment(start, positions, last, decision.phase)
            right_parity = decision.parity == ((nearest - last) & 1)
            best_error = min(abs(true_alignment(start, positions, last, p)[1]) for p in range(4))
            rows.append((length, name, start.frequency_offset - estimate, right_parity, abs(error), best_error))
    return start, rows


def study(seeds, lengths, ebn0_db, processes):
    jobs = [(seed, sps, lengths, ebn0_db) for sps in (4, 8) for seed in seeds]
    with ProcessPoolExecutor(max_workers=processes) as pool:
        return list(pool.map(study_start, jobs))


def summarize(results, lengths):
    print(f"{'sps':>3} {'length':>6} {'phases':>15} {'rms residual %':>14} {'within 0.3 %':>12} "
          f"{'right parity':>12} {'timing error rms':>16} {'within 1/8':>10}")
    for sps in (4, 8):
        for length in lengths:
            for name in SCHEDULES:
                rows = [row for start, found in results if start.samples_per_symbol == sps for row in found
                        if row[0] == length and row[1] == name]
                if not rows:
                    continue
                residual = np.array([row[2] for row in rows])
                parity = np.mean([row[3] for row in rows])
                timing = np.array([row[4] for row in rows])
                print(f"{sps:3d} {length:6d} {name:>15} {100 * np.sqrt(np.mean(residual**2)):14.3f} "
                      f"{np.mean(np.abs(residual) < 0.003):12.2f} {parity:12.2f} {np.sqrt(np.mean(timing**2)):16.3f} "
                      f"{np.mean(timing <= 0.125):10.2f}")


def coherence(samples_per_symbol, timing_offset, ebn0_db=None, num_symbols=4000, seed=5):
    """|sum Q| / sum |Q| of the bit-exact fourth power per tag parity at each interpolant phase, with parity 0 on
    the 4/16 symbols at the on-time phase."""
    signal = lock_sweep.artm_signal(num_symbols, seed, samples_per_symbol, ebn0_db, carrier_phase=0.3,
                                    timing_offset=timing_offset)
    config = fixed_settings.artm_config(samples_per_symbol, fll_shift=31)
    interpolants, _ = open_loop_interpolants(signal.words, config)
    count = num_symbols - 8
    y0 = y0_streams(interpolants, config, fixed_settings.artm_coefficient_image(), count)
    rows = []
    for phase in range(4):
        powers = np.array([fourth_power(tuple(y0[phase, n]), tuple(y0[phase, n - 1]))
                           for n in range(SETTLE_SYMBOLS, count)])
        value = powers[:, 0] + 1j * powers[:, 1]
        parity = np.arange(SETTLE_SYMBOLS, count) & 1
        rows.append(tuple(float(np.abs(value[parity == q].sum()) / np.abs(value[parity == q]).sum()) for q in (0, 1)))
    return rows


def float_self_noise(num_symbols=4000, seed=1, zero_forcing=(1, 3, 5)):
    """Floating point, no noise: the correlation of y0(n) with b0(n + d), and the coherence of the fourth power
    per parity (parity 0 holds the 4/16 symbols) after a zero-forcing filter of the g0 autocorrelation."""
    pulse_set = artm.artm_pulse_set(4)
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, 2 * num_symbols).astype(np.int8)
    alpha = waveforms.artm_map(bits)
    b0 = np.exp(1j * np.cumsum(np.pi * artm.symbol_index(np.arange(alpha.size)) * alpha))
    y0 = artm.matched_filter(waveforms.transmit(waveforms.ARTM_CPM, bits, 4).samples, pulse_set, num_symbols - 10)[:, 0]
    n = np.arange(100, num_symbols - 20)
    rms = np.sqrt(np.mean(np.abs(y0[n]) ** 2))
    correlation = {d: float(np.abs(np.mean(y0[n] * np.conj(b0[n + d]))) / rms) for d in (-1, 0, 1)}

    g = pulse_set[0].g0
    lags = np.array([g[: g.size - 4 * lag] @ g[4 * lag :] for lag in range(4)]) / (g @ g)
    size = 64
    gram = sum(np.diag(np.full(size - lag, lags[lag]), lag) + (np.diag(np.full(size - lag, lags[lag]), -lag)
                                                               if lag else 0) for lag in range(4))
    rows = []
    for taps in zero_forcing:
        half = taps // 2
        inverse = np.linalg.inv(gram)[size // 2, size // 2 - half : size // 2 + half + 1]
        z = np.convolve(y0, inverse[::-1], mode="same")
        q = (z[n] * np.conj(z[n - 1])) ** 4
        rows.append((taps, tuple(float(np.abs(q[n % 2 == k].sum()) / np.abs(q[n % 2 == k]).sum()) for k in (0, 1))))
    return correlation, rows


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.artm_estimator",
                                     description="ARTM frequency and parity estimator over random starts")
    parser.add_argument("--starts", type=int, default=50)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--lengths", type=int, nargs="+", default=[256, 512, 1024])
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--self-noise", action="store_true",
                        help="instead, the coherence of the fourth power without noise and at --ebn0")
    args = parser.parse_args(argv)

    if args.self_noise:
        correlation, rows = float_self_noise()
        print("floating point, no noise: y0(n) against b0(n - 1), b0(n), b0(n + 1): "
              + ", ".join(f"{correlation[d]:.2f}" for d in (-1, 0, 1)))
        for taps, (even, odd) in rows:
            print(f"floating point, no noise, {taps}-tap zero forcing: coherence {even:.3f} on the 4/16 symbols, "
                  f"{odd:.3f} on the 5/16 symbols")
        for sps in (4, 8):
            for ebn0 in (None, args.ebn0):
                for timing in (0.0, 0.125, 0.25, 0.375):
                    rows = coherence(sps, timing, ebn0)
                    text = "  ".join(f"phase {p}: {even:.3f} {odd:.3f}" for p, (even, odd) in enumerate(rows))
                    noise = "no noise" if ebn0 is None else f"{ebn0} dB"
                    print(f"{sps} sps, {noise}, timing {timing:.3f} symbol late, coherence even and odd tags: {text}",
                          flush=True)
        return 0

    began = time.time()
    results = study(range(args.first_seed, args.first_seed + args.starts), args.lengths, args.ebn0, args.processes)
    summarize(results, args.lengths)
    print(f"{time.time() - began:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
