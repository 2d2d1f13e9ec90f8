"""Compares the beats of one channel with the bits of the model."""

from dataclasses import dataclass, field

import numpy as np

from cwmodel.fixed_common import SEQ_NAMES

# A stretch after a gap is accepted once this many beats agree with the model
ALIGN_LENGTH = 24


@dataclass
class Comparison:
    matched: int = 0
    gaps: list = field(default_factory=list)

    @property
    def dropped(self):
        return sum(length for _, length in self.gaps)


def _same(beat, bit, check_discontinuity=True):
    if (beat.bit, beat.reliability, beat.locked) != (bit.bit, bit.reliability, bit.locked):
        return False
    return not check_discontinuity or beat.discontinuity == bit.discontinuity


def describe_bit(bit, result=None):
    text = f"symbol {bit.symbol}: bit {bit.bit} reliability {bit.reliability} locked {bit.locked} " \
           f"discontinuity {bit.discontinuity}"
    if result is not None and bit.symbol < len(result.trace.states):
        text += f" (sequencer {SEQ_NAMES[result.trace.states[bit.symbol]]})"
    return text


def describe_beat(beat):
    return f"edge {beat.edge}: bit {beat.bit} reliability {beat.reliability} locked {beat.locked} " \
           f"discontinuity {beat.discontinuity}"


def compare(beats, result, allow_gaps=False, label=""):
    """Every beat must be the next model bit, except that with allow_gaps a beat carrying the discontinuity
    flag may skip model bits (dropped at a full FIFO). Returns the comparison, raises on the first
    disagreement."""
    bits = result.bits
    outcome = Comparison()
    position = 0
    for index, beat in enumerate(beats):
        if beat.reserved:
            raise AssertionError(f"{label}beat {index} ({describe_beat(beat)}) has reserved tdata bits "
                                 f"{beat.reserved:#x}")
        if position < len(bits) and _same(beat, bits[position]):
            position += 1
            outcome.matched += 1
            continue

        if allow_gaps and beat.discontinuity:
            skip = _find_gap(beats, index, bits, position)
            if skip is not None:
                outcome.gaps.append((index, skip))
                position += skip + 1
                outcome.matched += 1
                continue

        expected = describe_bit(bits[position], result) if position < len(bits) else "no further bit"
        raise AssertionError(f"{label}beat {index} differs from the model: expected {expected}, "
                             f"seen {describe_beat(beat)}")
    return outcome


def _find_gap(beats, index, bits, position):
    stretch = beats[index + 1 : index + ALIGN_LENGTH]
    for skip in range(1, len(bits) - position):
        start = position + skip
        if not _same(beats[index], bits[start], check_discontinuity=False):
            continue
        if all(start + 1 + k < len(bits) and _same(beat, bits[start + 1 + k]) for k, beat in enumerate(stretch)):
            return skip
    return None


def check_count(beats_seen, dropped, result, label=""):
    """All bits the model hands out for the released samples must come out, and no more."""
    total = beats_seen + dropped
    certain = result.certain_bits()
    if not certain <= total <= len(result.bits):
        raise AssertionError(f"{label}{beats_seen} beats and {dropped} dropped bits, the model hands out "
                             f"{len(result.bits)} bits of which {certain} must have come out")


def settled_ebn0(result, config):
    """EBN0 after the whole input, as a register word. The register only changes at a window end, so the read
    is exact when the last report comes from a symbol that a released sample's loop event proves finished and
    the next window would end past the last symbol strobe. Otherwise the test fails here, because the value
    would depend on how far the design has got through the tail."""
    window = 1 << config.ebn0_window_log2
    latest_start = max([0, *result.epoch_starts])
    reports = result.trace.ebn0_reports
    if reports and reports[-1][0] >= latest_start:
        last, value = reports[-1]
        event_symbol = result.trace.events[last].symbol
        applied = result.trace.application_index.get(event_symbol)
        if applied is None or applied >= result.samples:
            raise AssertionError(f"the last Eb/N0 window ends at symbol {last}, too close to the end of the input "
                                 f"for an exact read")
        next_end = last + window
    else:
        value = reports[-1][1] if reports else 0
        next_end = latest_start + window - 1
    if next_end < result.symbols:
        raise AssertionError(f"an Eb/N0 window ends at symbol {next_end}, which has a strobe but is not finished "
                             f"in the model at the end of the input")
    return value & 0xFFFFFFFF


def loop_phase_response(result, step_symbol, step_degrees, fit_symbols=300, average=16):
    """How the loop takes up a carrier phase step: the symbols until its carrier phase (the NCO phase at the
    symbol plus the record turn R), against its trend over the fit_symbols before the step and averaged over
    `average` symbols, first reaches 80 % of the step (None if never), and the largest and the last of those
    averages, in degrees."""
    nco = np.array(result.trace.nco_phase, dtype=np.int64)
    basepoints = np.array(result.trace.basepoints)
    basepoints = basepoints[basepoints < nco.size]
    turns = np.array(result.trace.record_turn, dtype=np.int64)
    count = min(basepoints.size, turns.size)
    words = (nco[basepoints[:count]] + turns[:count]) % (1 << 32)
    degrees = np.degrees(np.unwrap(words * (2 * np.pi / 2**32)))
    symbols = np.arange(degrees.size)
    before = slice(step_symbol - fit_symbols, step_symbol)
    trend = np.polyval(np.polyfit(symbols[before], degrees[before], 1), symbols)
    change = np.convolve(degrees - trend, np.ones(average) / average, mode="valid")[step_symbol:]
    reached = np.nonzero(change >= 0.8 * step_degrees)[0]
    take_up = int(reached[0]) if reached.size else None
    return take_up, float(np.max(change)), float(change[-1])
