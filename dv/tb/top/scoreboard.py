"""Compares the beats of one channel with the bits of the model."""

from dataclasses import dataclass, field

import numpy as np

from cwmodel.fixed_common import SEQ_FREQ_ACQ, SEQ_NAMES, SEQ_PHASE_ACQ, SEQ_TRACK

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


# ARTM cells in the model trace


@dataclass
class CellEntry:
    symbol: int
    cell: int
    slip: int
    flip: bool


def _cell_steps(result):
    """(symbol n, cell of symbol n + 1, entered) for every symbol n with a successor: a symbol that leaves
    FREQ_ACQ with a flush enters cell 0, and a PHASE_ACQ symbol whose event flushes while the state stays
    PHASE_ACQ enters the next cell. Only ARTM with the acquisition on flushes on leaving FREQ_ACQ, so other modes
    and the parity retry give no cells."""
    states = result.trace.states
    events = result.trace.events
    cell = None
    for n in range(len(states) - 1):
        entered = False
        if states[n] == SEQ_FREQ_ACQ and states[n + 1] == SEQ_PHASE_ACQ and events[n].flush:
            cell = 0
            entered = True
        elif states[n] == SEQ_PHASE_ACQ and states[n + 1] == SEQ_PHASE_ACQ and events[n].flush and cell is not None:
            cell += 1
            entered = True
        elif states[n + 1] != SEQ_PHASE_ACQ or states[n] != SEQ_PHASE_ACQ:
            cell = None
        yield n, cell, entered


def artm_cells(result):
    """Every ARTM cell entry of the model run."""
    events = result.trace.events
    return [CellEntry(n, cell, int(events[n].slip), bool(events[n].parity_flip))
            for n, cell, entered in _cell_steps(result) if entered]


def artm_cell_at(result, symbol):
    """The ARTM cell in which symbol `symbol` runs, None outside the cells."""
    for n, cell, _ in _cell_steps(result):
        if n + 1 == symbol:
            return cell
    return None


def first_track_symbol(result, after=0):
    for symbol in range(after, len(result.trace.states)):
        if result.trace.states[symbol] == SEQ_TRACK:
            return symbol
    return None


def locking_cell(result):
    """The cell entry whose cell went to TRACK first, and the symbol of TRACK entry (None, None without)."""
    track = first_track_symbol(result)
    if track is None:
        return None, None
    entries = [entry for entry in artm_cells(result) if entry.symbol < track]
    return (entries[-1] if entries else None), track


def bit_errors_around(result, sent, symbol, span, slip=6):
    """Bit errors of the symbols symbol - span to symbol + span - 1, at the alignment to the sent bits (within
    `slip` symbols) that fits every bit from symbol - span on best. Returns the errors and the bits counted."""
    bits = result.bit_values
    symbols = np.array([bit.symbol for bit in result.bits])
    after = np.nonzero(symbols >= symbol - span)[0]
    window = np.nonzero((symbols >= symbol - span) & (symbols < symbol + span))[0]
    best = None
    for offset in range(-2 * slip, 2 * slip + 1, 2):
        index = after + offset
        inside = (index >= 0) & (index < len(sent))
        if not np.any(inside):
            continue
        errors = np.count_nonzero(bits[after[inside]] != sent[index[inside]])
        if best is None or errors < best[0]:
            best = (errors, offset)
    if best is None:
        raise AssertionError(f"no sent bits for the model bits from symbol {symbol - span}")
    index = window + best[1]
    inside = (index >= 0) & (index < len(sent))
    return int(np.count_nonzero(bits[window[inside]] != sent[index[inside]])), int(np.count_nonzero(inside))


# ARTM_EST_RESULT fields, in the order of artm_latest_estimate
ESTIMATE_FIELDS = ("SLIP", "FLIP", "RUNNER_UP_SLIP", "RUNNER_UP_FLIP", "THIRD_SLIP", "THIRD_FLIP", "CELL")


def artm_latest_estimate(result):
    """The model's latest estimate (p*, f*, p2, f2, p3, f3) and the cell after its last symbol, 0 outside
    PHASE_ACQ, or None before the first estimate."""
    if result.estimate is None:
        return None
    cell = result.trace.cells[-1] if result.state == SEQ_PHASE_ACQ else 0
    return (*(int(value) for value in result.estimate), int(cell))


def artm_error_rate_after(result, sent, symbol, guard=100, slip=12):
    """BER of the ARTM bits from symbol + guard on, placed by their symbol (two bits each) against the sent
    bits at the best offset within `slip` symbols. Unlike lock_sweep.error_rate_after, which counts bits, this
    holds across epochs of a mode with one bit per symbol. None without such bits."""
    if symbol is None:
        return None
    values = []
    places = []
    previous = None
    for bit in result.bits:
        second = bit.symbol == previous
        previous = bit.symbol
        if bit.symbol >= symbol + guard:
            values.append(bit.bit)
            places.append(2 * bit.symbol + int(second))
    if not values:
        return None
    values = np.array(values)
    places = np.array(places)
    best = None
    for offset in range(-2 * slip, 2 * slip + 1, 2):
        index = places + offset
        inside = (index >= 0) & (index < len(sent))
        if np.any(inside):
            rate = np.count_nonzero(values[inside] != sent[index[inside]]) / np.count_nonzero(inside)
            best = rate if best is None else min(best, rate)
    return best
