"""ARTM timing and index-parity estimate of FREQ_ACQ, bit-exact, and its study over random starts."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field

import numpy as np

from . import fixed_settings, lock_sweep
from .artm_estimator import open_loop_interpolants
from .fixed_common import wrap_signed
from .freq_disc import ANGLE_WIDTH, cordic_angle

# Widths and constants, named as cw_pkg would name them
ARTM_EST_PHASES = 4
ARTM_EST_ENERGY_SHIFT = 14
ARTM_EST_ENERGY_WIDTH = 16
ARTM_EST_SUM_WIDTH = 26
ARTM_EST_SLIP_OFFSET = 0
ARTM_EST_FLIP_SENSE = 1

ENERGY_MAX = (1 << ARTM_EST_ENERGY_WIDTH) - 1
SUM_MAX = (1 << ARTM_EST_SUM_WIDTH) - 1


def symbol_energy(angle_now, angle_before):
    """e_p(n) from the angles of interpolants 4n + 4 + p and 4n + p."""
    step = wrap_signed(angle_now - angle_before, ANGLE_WIDTH)
    return min((step * step) >> ARTM_EST_ENERGY_SHIFT, ENERGY_MAX)


@dataclass
class TimingDecision:
    phase: int
    flip: int
    runner_up: int
    runner_up_flip: int
    slip: int
    differences: tuple
    sums: tuple


def flip_of(difference):
    return int(difference > 0) ^ ARTM_EST_FLIP_SENSE


def decide(sums):
    """p*, its flip, the runner-up and its flip from the sums A[p][q]."""
    differences = tuple(sums[p][0] - sums[p][1] for p in range(ARTM_EST_PHASES))
    order = sorted(range(ARTM_EST_PHASES), key=lambda p: (-abs(differences[p]), p))
    best, second = order[0], order[1]
    return TimingDecision(best, flip_of(differences[best]), second, flip_of(differences[second]),
                          (best + ARTM_EST_SLIP_OFFSET) % ARTM_EST_PHASES, differences,
                          tuple(tuple(row) for row in sums))


@dataclass
class ArtmTimingEstimate:
    """Squared phase step over one symbol at each interpolant phase, summed per phase and tag parity.

    The sample side takes the four interpolants of a symbol and its tag parity. The step of phase p of symbol n
    completes with the phase-p interpolant of symbol n + 1, so interpolants() returns the energies of the
    symbol before, with that symbol's parity. The symbol side (accumulate, decide) is separate, because the
    sequencer picks the symbols that go into the sums."""

    boxcar: bool = False
    history: list = field(default_factory=lambda: [None] * ARTM_EST_PHASES)
    window: list = field(default_factory=lambda: [(0, 0)] * 3)
    previous_parity: int = None
    sums: list = field(default_factory=lambda: [[0, 0] for _ in range(ARTM_EST_PHASES)])

    def clear(self):
        self.history = [None] * ARTM_EST_PHASES
        self.window = [(0, 0)] * 3
        self.previous_parity = None

    def clear_sums(self):
        self.sums = [[0, 0] for _ in range(ARTM_EST_PHASES)]

    def angle(self, value):
        if not self.boxcar:
            return cordic_angle(value[0], value[1])
        total_i = value[0] + sum(x[0] for x in self.window)
        total_q = value[1] + sum(x[1] for x in self.window)
        self.window = self.window[1:] + [tuple(value)]
        return cordic_angle(total_i, total_q)

    def interpolants(self, values, parity):
        """Interpolants 4m to 4m + 3 (pairs) of symbol m with its tag parity. Returns (parity of m - 1,
        e_0..e_3 of m - 1), or None for the first symbol after a clear."""
        energies = []
        for p, value in enumerate(values):
            angle = self.angle(value)
            if self.history[p] is not None:
                energies.append(symbol_energy(angle, self.history[p]))
            self.history[p] = angle
        result = None
        if self.previous_parity is not None:
            result = (self.previous_parity, tuple(energies))
        self.previous_parity = parity
        return result

    def accumulate(self, parity, energies):
        for p, e in enumerate(energies):
            self.sums[p][parity] = min(self.sums[p][parity] + e, SUM_MAX)

    def decide(self):
        return decide(self.sums)


def run_symbols(interpolants, parities, first, last, boxcar=False, start=0):
    """Estimate over the symbols first to last of the sum, with the stage cleared at symbol start."""
    estimate = ArtmTimingEstimate(boxcar=boxcar)
    for m in range(start, last + 2):
        values = [tuple(int(v) for v in interpolants[4 * m + p]) for p in range(ARTM_EST_PHASES)]
        out = estimate.interpolants(values, int(parities[m]))
        if out is not None and first <= m - 1 <= last:
            estimate.accumulate(*out)
    return estimate.decide()


# Floating-point counterpart: np.angle in place of the CORDIC, squares of the step in turns


def float_angles(interpolants, boxcar):
    z = interpolants[:, 0].astype(float) + 1j * interpolants[:, 1].astype(float)
    if boxcar:
        z = np.convolve(z, np.ones(4))[: z.size]
    return np.angle(z) / (2 * np.pi)


def float_sums(angles, parities, first, last):
    """A[p][q] in turn^2 over symbols first to last."""
    n = np.arange(first, last + 1)
    sums = np.zeros((ARTM_EST_PHASES, 2))
    for p in range(ARTM_EST_PHASES):
        step = angles[4 * n + 4 + p] - angles[4 * n + p]
        step = (step + 0.5) % 1.0 - 0.5
        for q in (0, 1):
            sums[p, q] = np.sum(step[parities[n] == q] ** 2)
    return sums


# Study over random starts


SETTLE_SYMBOLS = 64
LENGTHS = (128, 256, 512, 1024)


@dataclass
class StartDraw:
    seed: int
    samples_per_symbol: int
    frequency_offset: float
    rate_error_ppm: float
    timing_offset: float
    carrier_phase: float


def draw(seed, samples_per_symbol, ppm=100.0):
    rng = np.random.default_rng(seed + 7919 * samples_per_symbol + 104729)
    return StartDraw(seed, samples_per_symbol, float(rng.uniform(-0.02, 0.02)), float(rng.choice([-ppm, ppm])),
                     float(rng.uniform(-1, 1)), float(rng.uniform(0, 2 * np.pi)))


def alignment(start, positions, symbol, phase):
    """Transmitted symbol that starts nearest interpolant 4 symbol + phase, and the timing error there in
    symbols (positive when the interpolant is late)."""
    t = positions[4 * symbol + phase] / start.samples_per_symbol
    source = (1 + start.rate_error_ppm * 1e-6) * (t - start.timing_offset)
    nearest = int(np.round(source))
    return nearest, source - nearest


def outcome(start, positions, last, phase, flip):
    """Timing error after a slip of `phase` at the end of the sum, and whether the flip puts the 4/16 symbols
    (the even transmitted ones) on tag parity 0."""
    nearest, error = alignment(start, positions, last, phase)
    return error, flip == ((nearest - last) & 1)


def fll_pull(interpolants, positions, start, time_constant):
    """The interpolants with the NCO moving towards the carrier offset with a first-order time constant (in
    symbols), as a free-running FLL would move it during FREQ_ACQ."""
    t = positions / start.samples_per_symbol
    phase = start.frequency_offset * (t - time_constant * (1 - np.exp(-t / time_constant)))
    z = (interpolants[:, 0] + 1j * interpolants[:, 1]) * np.exp(-2j * np.pi * phase)
    return np.stack((np.rint(z.real), np.rint(z.imag)), axis=1).astype(np.int64)


def study_start(job):
    seed, samples_per_symbol, lengths, ebn0_db, fll_time_constant, bit_exact, ppm = job
    start = draw(seed, samples_per_symbol, ppm)
    total = SETTLE_SYMBOLS + max(lengths) + 8
    signal = lock_sweep.artm_signal(total, seed, samples_per_symbol, ebn0_db, frequency_offset=start.frequency_offset,
                                    rate_error_ppm=start.rate_error_ppm, carrier_phase=start.carrier_phase,
                                    timing_offset=start.timing_offset)
    config = fixed_settings.artm_config(samples_per_symbol, fll_shift=31)
    values, positions = open_loop_interpolants(signal.words, config)
    interpolants = np.array(values, dtype=np.int64)
    if fll_time_constant:
        interpolants = fll_pull(interpolants, positions, start, fll_time_constant)
    parities = np.arange(len(values) // 4) & 1
    last = SETTLE_SYMBOLS + max(lengths) - 1
    rows = []
    for source in ("raw", "boxcar"):
        boxcar = source == "boxcar"
        angles = float_angles(interpolants, boxcar)
        for length in lengths:
            first = last - length + 1
            if bit_exact:
                decision = run_symbols(interpolants, parities, first, last, boxcar, start=first - 2)
                sums = np.array(decision.sums, dtype=float)
            else:
                sums = float_sums(angles, parities, first, last)
                decision = decide(sums)
            errors = [outcome(start, positions, last, p, 0) for p in range(ARTM_EST_PHASES)]
            rows.append(dict(source=source, length=length, sums=sums, decision=decision,
                             errors=[e for e, _ in errors],
                             parity_even=[parity for _, parity in errors]))
    return start, rows


def study(seeds, rates, lengths, ebn0_db, processes, fll_time_constant=0.0, bit_exact=False, ppm=100.0):
    jobs = [(seed, sps, lengths, ebn0_db, fll_time_constant, bit_exact, ppm) for sps in rates for seed in seeds]
    with ProcessPoolExecutor(max_workers=processes) as pool:
        return list(pool.map(study_start, jobs))


def judged(row, phase, flip):
    error = row["errors"][phase]
    parity_right = flip == (0 if row["parity_even"][phase] else 1)
    return abs(error) <= 0.125, parity_right


def contrast_table(results, source, length):
    """Mean of A[p][q5] / A[p][q4] against the timing error of the window phase, in bins of 1/8 symbol, with
    q4 the tag parity that the 4/16 symbols would have after a slip to that phase."""
    bins = {}
    for start, rows in results:
        for row in rows:
            if row["source"] != source or row["length"] != length:
                continue
            for p in range(ARTM_EST_PHASES):
                sums = row["sums"][p]
                q4 = 0 if row["parity_even"][p] else 1
                # The window of tag n is dominated by count n - 1, so tag q4 holds the 5/16 windows.
                ratio = sums[q4] / sums[1 - q4]
                error = row["errors"][p]
                key = int(np.floor(error * 8 + 0.5))
                bins.setdefault(key, []).append(ratio)
    return {key: (float(np.mean(v)), len(v)) for key, v in sorted(bins.items())}


def summarize(results, rates, lengths, out=print):
    out(f"{'sps':>3} {'source':>6} {'length':>6} {'both right':>10} {'late':>6} {'early':>6} {'timing':>6} "
        f"{'parity':>6} {'2nd if 1st wrong':>16} {'1st or 2nd':>10} {'within 3/16':>11} {'within 1/4':>10}")
    for sps in rates:
        for source in ("raw", "boxcar"):
            for length in lengths:
                picked = [(start, row) for start, rows in results if start.samples_per_symbol == sps
                          for row in rows if row["source"] == source and row["length"] == length]
                if not picked:
                    continue
                best = []
                second = []
                loose = []
                looser = []
                for start, row in picked:
                    d = row["decision"]
                    timing, parity = judged(row, d.slip, d.flip)
                    best.append((timing and parity, timing, parity, start.timing_offset >= 0))
                    timing2, parity2 = judged(row, (d.runner_up + ARTM_EST_SLIP_OFFSET) % 4, d.runner_up_flip)
                    second.append(timing2 and parity2)
                    loose.append(abs(row["errors"][d.slip]) <= 0.1875 and parity)
                    looser.append(abs(row["errors"][d.slip]) <= 0.25 and parity)
                best = np.array(best, dtype=bool)
                second = np.array(second, dtype=bool)
                wrong = ~best[:, 0]
                late = best[best[:, 3], 0]
                early = best[~best[:, 3], 0]
                rescue = f"{np.mean(second[wrong]):.2f} of {int(wrong.sum())}" if wrong.any() else "-"
                out(f"{sps:3d} {source:>6} {length:6d} {np.mean(best[:, 0]):10.3f} {np.mean(late):6.3f} "
                    f"{np.mean(early):6.3f} {np.mean(best[:, 1]):6.3f} {np.mean(best[:, 2]):6.3f} {rescue:>16} "
                    f"{np.mean(best[:, 0] | second):10.3f} {np.mean(loose):11.3f} {np.mean(looser):10.3f}")


def calibration(results, rates, length, out=print):
    """Where the nearest phase and the right flip sit against p* and the sign of D."""
    for sps in rates:
        for source in ("raw", "boxcar"):
            slips = np.zeros(4, dtype=int)
            senses = np.zeros(2, dtype=int)
            for start, rows in results:
                if start.samples_per_symbol != sps:
                    continue
                for row in rows:
                    if row["source"] != source or row["length"] != length:
                        continue
                    d = row["decision"]
                    nearest = int(np.argmin(np.abs(row["errors"])))
                    slips[(nearest - d.phase) % 4] += 1
                    right_flip = 0 if row["parity_even"][d.phase] else 1
                    senses[right_flip ^ int(d.differences[d.phase] > 0)] += 1
            out(f"{sps} sps {source}: nearest phase - p* (mod 4) counts {slips.tolist()}, "
                f"right flip xor (D > 0) counts {senses.tolist()}")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m cwmodel.artm_timing_estimate",
                                     description="ARTM timing and parity estimate over random starts")
    parser.add_argument("--starts", type=int, default=200)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--rates", type=int, nargs="+", default=[4, 8])
    parser.add_argument("--lengths", type=int, nargs="+", default=list(LENGTHS))
    parser.add_argument("--ebn0", type=float, default=12.0)
    parser.add_argument("--no-noise", action="store_true", help="leave the noise out")
    parser.add_argument("--ppm", type=float, default=100.0, help="size of the symbol-rate error, either sign")
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--fll-time-constant", type=float, default=0.0,
                        help="symbols; moves the NCO towards the carrier during the sum (0 freezes it)")
    parser.add_argument("--bit-exact", action="store_true", help="sums from ArtmTimingEstimate, not floating point")
    parser.add_argument("--contrast", action="store_true", help="also the contrast against the window timing")
    args = parser.parse_args(argv)

    began = time.time()
    seeds = range(args.first_seed, args.first_seed + args.starts)
    ebn0 = None if args.no_noise else args.ebn0
    results = study(seeds, args.rates, args.lengths, ebn0, args.processes, args.fll_time_constant, args.bit_exact,
                    args.ppm)
    calibration(results, args.rates, max(args.lengths))
    summarize(results, args.rates, args.lengths)
    if args.contrast:
        for sps in args.rates:
            for source in ("raw", "boxcar"):
                table = contrast_table([r for r in results if r[0].samples_per_symbol == sps], source,
                                       max(args.lengths))
                text = "  ".join(f"{key / 8:+.3f}: {value:.3f}" for key, (value, count) in table.items())
                print(f"{sps} sps {source} contrast against window timing (symbols): {text}")
    print(f"{time.time() - began:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
