import os

import cocotb
import numpy as np

import scoreboard
import stimulus
from cwmodel import fixed_channel, lock_sweep
from cwmodel.fixed_common import MODE_SOQPSK_MIL, SEQ_FREQ_ACQ, SEQ_NAMES, SEQ_PHASE_ACQ
from env import TopEnv, recorded
from meter_margin import SymbolWatch
from top_artm_tests import (AFTER_LOCK, LOCK_TARGET, TRUE_LOCK_BER, bring_up, check_status, first_locked_symbol,
                             lock_run)
from top_flush_tests import SYMBOL_MASK, FlushBench
from top_power_state_tests import flush_symbols

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
SAMPLES_PER_SYMBOL = 4
CELL_POLL_CYCLES = 1000
# An epoch's BUSY falls once its first symbol has left the trellis, D + 8 symbols on
EPOCH_SPACING = 80


def log(dut, message):
    dut._log.info(message)


# Cells of the model run


def used_cells(result):
    """(entry, phase, flip) of every cell entry. After a total slip of 4j + p since FREQ_ACQ the labels sit j
    symbols off the grid of the estimate, so the flips so far xor j mod 2 give the flip of the estimate at the
    phase in use."""
    rows = []
    total = flips = 0
    for entry in scoreboard.artm_cells(result):
        if entry.cell == 0:
            total = flips = 0
        total += entry.slip
        flips ^= int(entry.flip)
        rows.append((entry, total % 4, flips ^ ((total // 4) & 1)))
    return rows


def describe_cells(result):
    return ", ".join(f"cell {entry.cell} at symbol {entry.symbol} (slip {entry.slip}, flip {int(entry.flip)}, "
                     f"phase {phase}, flip of the phase {flip})" for entry, phase, flip in used_cells(result))


def locking_row(result):
    """The used_cells row of the cell that went to TRACK first, and the TRACK symbol."""
    cell, track = scoreboard.locking_cell(result)
    if cell is None:
        return None, track
    return next(row for row in used_cells(result) if row[0] == cell), track


def lock_figures(result, sent):
    lock = result.first_locked_symbol()
    return lock, lock_sweep.error_rate_after(result, sent, lock)


def cut_after_lock(signal, result):
    """The words up to AFTER_LOCK symbols past the model's lock."""
    lock = result.first_locked_symbol()
    assert lock is not None, "the model does not lock on the planned frame"
    return signal.words[: (lock + AFTER_LOCK) * signal.samples_per_symbol]


def state_at(result, symbol):
    return result.trace.states[symbol]


def epochs_of(plan):
    return [fixed_channel.Epoch(symbol, config) for symbol, config in plan]


# Registers


async def check_estimate(env, result, label=""):
    """ARTM_EST_RESULT against the model's latest decision, read once the input has been drained. CELL is that
    of the latest symbol, so it is compared only when the model ends outside PHASE_ACQ, where it reads 0."""
    decision = scoreboard.artm_latest_estimate(result)
    assert decision is not None, f"{label}the model made no estimate"
    word = await env.read("ARTM_EST_RESULT")
    seen = {name: env.regs.read_field("ARTM_EST_RESULT", name, word) for name in scoreboard.ESTIMATE_FIELDS}
    expected = dict(zip(scoreboard.ESTIMATE_FIELDS, decision))
    if result.state == SEQ_PHASE_ACQ:
        del seen["CELL"], expected["CELL"]
    assert seen == expected, f"{label}ARTM_EST_RESULT {seen}, model {expected}"


class CellPoller:
    """Reads ARTM_EST_RESULT.CELL every CELL_POLL_CYCLES cycles until stopped."""

    def __init__(self, env):
        self.env = env
        self.seen = set()
        self.running = True
        self.task = cocotb.start_soon(self._poll())

    async def stop(self):
        self.running = False
        await self.task

    async def _poll(self):
        while self.running:
            word = await self.env.read("ARTM_EST_RESULT")
            self.seen.add(self.env.regs.read_field("ARTM_EST_RESULT", "CELL", word))
            await self.env.bench.cycles(CELL_POLL_CYCLES)


async def apply_at(env, strobes, symbol, config):
    """Writes every shadow of config, then APPLY after the strobe of symbol - 1, so that the epoch starts at
    symbol. Returns the model's epoch once BUSY has fallen."""
    for register, value in env.regs.configuration_writes(config):
        await env.write(register, value)
    target = (symbol - 1) & SYMBOL_MASK
    assert strobes.count is None or strobes.count < target, \
        f"symbol {strobes.count} has passed before the APPLY aimed at symbol {symbol}"
    await env.bench.wait_for(lambda: strobes.count == target, 2_000_000, f"the strobe of symbol {symbol - 1}")
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    return fixed_channel.Epoch(await env.wait_epoch_done(polls=2000, spacing=20), config)


# Late starts through the slip at 4 samples per symbol

# name, timing offset (symbols late), carrier offset, symbol-rate error (ppm), seed offset
LATE_STARTS = (
    ("0.45 symbol late", 0.45, 0.02, 100, 0),
    ("0.25 symbol late", 0.25, -0.02, -100, 5),
)


def late_signal(trial, seed):
    _, late, offset, ppm, seed_offset = LATE_STARTS[trial]
    return stimulus.artm_signal(LOCK_TARGET + 200, seed + seed_offset, SAMPLES_PER_SYMBOL, ebn0_db=12,
                                frequency_offset=offset, rate_error_ppm=ppm, timing_offset=late)


def late_start_claims(trial, result, sent):
    """Lock within the target on the right parity and timing, in a cell that slipped. Returns the figures."""
    name = LATE_STARTS[trial][0]
    lock, rate = lock_figures(result, sent)
    row, track = locking_row(result)
    figures = (f"{name}: model lock at symbol {lock}, TRACK at {track}, BER after lock {rate}, "
               f"{describe_cells(result)}, {result.reacquisitions} reacquisitions")
    assert lock is not None and lock <= LOCK_TARGET, f"{figures}: no lock within {LOCK_TARGET} symbols"
    assert rate < TRUE_LOCK_BER, f"{figures}: locked on a false trellis"
    assert row is not None and row[1] != 0, f"{figures}: the cell that locked took no slip"
    return figures


@cocotb.test()
@recorded
async def artm_late_starts_4_sps(dut):
    env = TopEnv(dut, SEED, gap_max=0, stall_probability=0.1)
    config = stimulus.artm_config(SAMPLES_PER_SYMBOL)
    await env.start()
    await bring_up(env, config)

    for trial in range(len(LATE_STARTS)):
        signal = late_signal(trial, SEED)
        result, beats = await lock_run(env, signal, config, trial, f"{LATE_STARTS[trial][0]}: ")
        log(dut, f"lock at symbol {first_locked_symbol(beats)}, {late_start_claims(trial, result, signal.bits)}")
        await check_estimate(env, result, f"{LATE_STARTS[trial][0]}: ")


# An estimate forced wrong by a sum over one symbol (EST_LENGTH_LOG2 = 0), so that cell 0 lands on the wrong
# parity and cell 3, the timing of cell 0 on the other parity, locks

FORCED_OFFSET = 0.01
FORCED_PPM = -100
LAST_CELL = 3


def forced_config():
    return stimulus.artm_config(SAMPLES_PER_SYMBOL, artm_est_length_log2=0)


def forced_signal(seed):
    return stimulus.artm_signal(LOCK_TARGET + 200, seed, SAMPLES_PER_SYMBOL, ebn0_db=12,
                                frequency_offset=FORCED_OFFSET, rate_error_ppm=FORCED_PPM)


def forced_claims(result, sent):
    lock, rate = lock_figures(result, sent)
    row, track = locking_row(result)
    rows = used_cells(result)
    figures = (f"model lock at symbol {lock}, TRACK at {track}, BER after lock {rate}, {describe_cells(result)}, "
               f"{result.reacquisitions} reacquisitions")
    assert lock is not None and lock <= LOCK_TARGET, f"{figures}: no lock within {LOCK_TARGET} symbols"
    assert rate < TRUE_LOCK_BER, f"{figures}: locked on a false trellis"
    assert result.reacquisitions == 0, f"{figures}: the model reacquired before the lock"
    assert row[0].cell == LAST_CELL and row[1] == rows[0][1], \
        f"{figures}: the lock is not in cell {LAST_CELL}, so cell 0 need not have had the wrong parity"
    return figures


@cocotb.test()
@recorded
async def artm_wrong_estimate_later_cell(dut):
    env = TopEnv(dut, SEED, gap_max=0, stall_probability=0.1)
    config = forced_config()
    signal = forced_signal(SEED)
    await env.start()
    await bring_up(env, config)
    poller = CellPoller(env)
    result, beats = await lock_run(env, signal, config, 0)
    await poller.stop()
    log(dut, f"lock at symbol {first_locked_symbol(beats)}, {forced_claims(result, signal.bits)}, CELL read as "
             f"{sorted(poller.seen)}")

    cells = {entry.cell for entry in scoreboard.artm_cells(result)}
    row, _ = locking_row(result)
    assert poller.seen <= cells | {0}, f"ARTM_EST_RESULT.CELL read as {sorted(poller.seen)}, model cells {cells}"
    assert row[0].cell in poller.seen, f"ARTM_EST_RESULT.CELL never read as {row[0].cell}, the cell that locked"
    await check_estimate(env, result)
    await check_status(env, result)


# Live epochs in FREQ_ACQ and in a cell, bit-identical across them

EPOCH_OFFSET = 0.005
EPOCH_FREQ_DWELL = 300
EPOCH_EST_LENGTH_LOG2 = 8


def epoch_configs():
    config = stimulus.artm_config(SAMPLES_PER_SYMBOL, freq_dwell=EPOCH_FREQ_DWELL,
                                  artm_est_length_log2=EPOCH_EST_LENGTH_LOG2)
    shallow = config.copy(traceback_depth=40)
    mil = stimulus.quick_lock_config(MODE_SOQPSK_MIL, traceback_depth=16)
    return config, shallow, mil


def epoch_signal(seed):
    return stimulus.artm_signal(LOCK_TARGET + 200, seed, SAMPLES_PER_SYMBOL, ebn0_db=12,
                                frequency_offset=EPOCH_OFFSET)


def next_entry(signal, config, plan):
    """The first entry of cell 0 after the last epoch of plan, in the model with those epochs."""
    symbols = plan[-1][0] + config.freq_dwell + EPOCH_SPACING
    planned = stimulus.artm_model(signal.words[: symbols * signal.samples_per_symbol], config, epochs_of(plan))
    return next(entry.symbol for entry in scoreboard.artm_cells(planned)
                if entry.symbol > plan[-1][0] and entry.cell == 0)


def epoch_plan(signal):
    """(symbol, config) of every epoch, placed by the model."""
    config, shallow, mil = epoch_configs()

    # In FREQ_ACQ, inside the estimate's sums: depth 48 to 40, then SOQPSK-MIL and back to ARTM
    depth_at = EPOCH_FREQ_DWELL // 3
    plan = [(depth_at, shallow), (depth_at + EPOCH_SPACING, mil), (depth_at + 2 * EPOCH_SPACING, config)]

    # In cell 0, two symbols after its entry, so that its slip and flush land in the SOQPSK-MIL epoch, and back
    entry = next_entry(signal, config, plan)
    plan += [(entry + 2, mil), (entry + 2 + EPOCH_SPACING, config)]

    # Four symbols into the next cell 0, depth 48 to 40 with the slip and flush in flight
    plan.append((next_entry(signal, config, plan) + 4, shallow))
    return plan


def epoch_claims(result, sent, plan):
    lock = result.first_locked_symbol()
    rate = scoreboard.artm_error_rate_after(result, sent, lock)
    states = [SEQ_NAMES[state_at(result, symbol - 1)] for symbol, _ in plan]
    cells = [scoreboard.artm_cell_at(result, symbol - 1) for symbol, _ in plan]
    figures = (f"epochs at symbols {[symbol for symbol, _ in plan]}, states before them {states}, cells "
               f"{cells}, new trellises at {flush_symbols(result)}, model lock at symbol {lock}, BER after lock "
               f"{rate}, {describe_cells(result)}")
    assert [state_at(result, symbol - 1) for symbol, _ in plan[:2]] == [SEQ_FREQ_ACQ] * 2, \
        f"{figures}: the first two epochs do not fall in FREQ_ACQ"
    assert [cells[3], cells[5]] == [0, 0] and states[3] == states[5] == "PHASE_ACQ", \
        f"{figures}: an epoch does not fall in cell 0"
    assert {symbol for symbol, _ in plan} <= set(flush_symbols(result)), f"{figures}: an epoch did not flush"

    # The entry of the first cell 0 flushes inside the SOQPSK-MIL epoch that follows it, and its slip is dropped
    # there. That of the second slips after the depth change.
    slipped = [int(np.searchsorted(result.trace.basepoints, basepoint)) for basepoint, _ in result.trace.discarded]
    away = range(plan[3][0] + 1, plan[4][0])
    assert not any(symbol in away for symbol in slipped) and any(symbol in away for symbol in flush_symbols(result)), \
        f"{figures}: a slip of cell 0 in the SOQPSK-MIL epoch, or no flush there (slips at symbols {slipped})"
    assert any(plan[5][0] < symbol < plan[5][0] + EPOCH_SPACING for symbol in slipped), \
        f"{figures}: no slip of the second cell 0 after the last depth change (slips at symbols {slipped})"
    assert lock is not None and lock > plan[-1][0] and rate is not None and rate < TRUE_LOCK_BER, \
        f"{figures}: no true lock"
    return figures


async def run_epoch_plan(dut, plan_of, claims):
    """Sends the epoch signal, applies each epoch of plan_of(signal) at its symbol and compares every bit with
    the model. claims(result, bits, plan) checks the run and gives its figures for the log."""
    env = TopEnv(dut, SEED, gap_max=2, stall_probability=0.1)
    strobes = env.bench.add(SymbolWatch(dut, env.channel))
    config, _, _ = epoch_configs()
    signal = epoch_signal(SEED)
    plan = plan_of(signal)
    signal.words = cut_after_lock(signal, stimulus.artm_model(signal.words, config, epochs_of(plan)))
    await env.start(config, stimulus.artm_coefficient_image())
    env.source.send(signal.words)

    epochs = [await apply_at(env, strobes, symbol, changed) for symbol, changed in plan]
    outcome, result = await env.drain_and_compare(lambda words: stimulus.artm_model(words, config, epochs))
    log(dut, f"{outcome.matched} bits identical, {claims(result, signal.bits, plan)}")
    assert [epoch.symbol for epoch in epochs] == [symbol for symbol, _ in plan], \
        "an epoch did not start at the aimed symbol"
    return env, result


@cocotb.test()
@recorded
async def artm_acq_epochs_live(dut):
    env, result = await run_epoch_plan(dut, epoch_plan, epoch_claims)
    assert any(beat.locked for beat in env.sink.beats)
    await check_estimate(env, result)
    await check_status(env, result)


# Cell flushes from a real-time source at 80 Msample/s, ARTM at 10 Msym/s

REAL_TIME_SYMBOLS = 700
REAL_TIME_DWELL = 64


def real_time_config():
    """A cell threshold never reached, so every cell fails after REAL_TIME_DWELL symbols and the fourth
    reacquires, each entry with the slip of a one-symbol estimate."""
    return stimulus.artm_config(freq_dwell=REAL_TIME_DWELL, cell_dwell=REAL_TIME_DWELL,
                                phase_dwell=2 * REAL_TIME_DWELL, artm_est_length_log2=0,
                                cell_threshold=(1 << 20) - 1)


def real_time_signal(seed):
    return stimulus.artm_signal(REAL_TIME_SYMBOLS, seed, ebn0_db=12, frequency_offset=0.005)


def real_time_epoch(result):
    """The symbol two before the first one of the trellis of cell 1."""
    entry = next(e.symbol for e in scoreboard.artm_cells(result) if e.cell == 1)
    return next(symbol for symbol in flush_symbols(result) if symbol > entry) - 2


def real_time_claims(result, epoch_symbol):
    entries = scoreboard.artm_cells(result)
    slips = [entry.slip for entry in entries]
    figures = (f"depth epoch at symbol {epoch_symbol}, new trellises at symbols {flush_symbols(result)}, "
               f"{describe_cells(result)}, {result.reacquisitions} reacquisitions")
    assert {epoch_symbol, epoch_symbol + 2} <= set(flush_symbols(result)), \
        f"{figures}: no flush at the epoch and at the cell two symbols later"
    assert len(entries) >= 5 and sum(1 for slip in slips if slip) >= 2, f"{figures}: too few cells or slips"
    assert result.reacquisitions >= 1, f"{figures}: cell 3 never failed"
    return figures


@cocotb.test()
@recorded
async def artm_cell_flushes_real_time(dut):
    flush = FlushBench(dut)
    env = flush.env
    config = real_time_config()
    shallow = config.copy(traceback_depth=40)
    signal = real_time_signal(SEED)
    target = real_time_epoch(stimulus.artm_model(signal.words, config))
    await env.start(config, stimulus.artm_coefficient_image())
    flush.source.send(signal.words)

    epoch = fixed_channel.Epoch(await flush.apply_at(target, flush.depth_writes(40)), shallow)
    result = await flush.finish(dut, lambda accepted: stimulus.artm_model(accepted, config, [epoch]))
    log(dut, real_time_claims(result, epoch.symbol))
    assert epoch.symbol == target, "the epoch did not start at the aimed symbol"
    assert flush.holds.longest_flush_wait() > 1, \
        "no flush waited for the trellis closed before it, so the case was not reached"
    await check_estimate(env, result)
    await check_status(env, result)


# Restarting epochs in cell 0: ARTM_ACQ.ENABLE 1 to 0, back to 1, and a change of counter_step between two
# ARTM epochs with the acquisition on. Each epoch's first three records carry the gear of the epoch before.

RESTART_SPACING = 80
GEARED_RECORDS = 3


def restart_configs():
    config, _, _ = epoch_configs()
    plain = config.copy(artm_acq_enable=0)
    nudged = config.copy(counter_step=config.counter_step + 1)
    return config, plain, nudged


def first_cell_entry(signal, config, plan, after):
    """The first entry of cell 0 after symbol `after`, in the model with the epochs of plan."""
    planned = stimulus.artm_model(signal.words, config, epochs_of(plan))
    return next(entry.symbol for entry in scoreboard.artm_cells(planned) if entry.symbol > after and entry.cell == 0)


def restart_plan(signal):
    config, plain, nudged = restart_configs()
    entry = first_cell_entry(signal, config, [], 0)
    plan = [(entry + GEARED_RECORDS, plain), (entry + GEARED_RECORDS + RESTART_SPACING, config)]
    plan.append((first_cell_entry(signal, config, plan, plan[-1][0]) + GEARED_RECORDS, nudged))
    return plan


def restart_claims(result, sent, plan):
    lock = result.first_locked_symbol()
    rate = scoreboard.artm_error_rate_after(result, sent, lock)
    cells = [scoreboard.artm_cell_at(result, symbol - 1) for symbol, _ in plan]
    gears = [[gear[0] for gear in result.trace.gears[symbol - GEARED_RECORDS : symbol]] for symbol, _ in plan]
    figures = (f"epochs at symbols {[symbol for symbol, _ in plan]}, cells before them {cells}, gears of their "
               f"first records {gears}, new trellises at {flush_symbols(result)}, model lock at symbol {lock}, "
               f"BER after lock {rate}, {describe_cells(result)}")
    assert cells[0] == 0 and cells[2] == 0, f"{figures}: the ENABLE 1 to 0 or the counter step epoch is not in cell 0"
    assert {symbol for symbol, _ in plan} <= set(flush_symbols(result)), f"{figures}: an epoch did not flush"
    assert gears[0] == [1] * GEARED_RECORDS and gears[2] == [1] * GEARED_RECORDS, \
        f"{figures}: the first records of a restart in a cell do not carry the gear of the cell"
    assert lock is not None and lock > plan[-1][0] and rate is not None and rate < TRUE_LOCK_BER, \
        f"{figures}: no true lock after the last epoch"
    return figures


@cocotb.test()
@recorded
async def artm_acq_restarts_in_cell(dut):
    env, result = await run_epoch_plan(dut, restart_plan, restart_claims)
    await check_estimate(env, result)
    await check_status(env, result)
