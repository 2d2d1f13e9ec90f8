import os
from collections import deque
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ValueChange

import scoreboard
import stimulus
from bench import FOREVER, lane
from cwmodel import fixed_channel, fixed_settings, waveforms
from cwmodel.fixed_common import MODE_SOQPSK_MIL, MODE_SOQPSK_TG, build_image
from env import TopEnv, recorded

SEED = int(os.environ.get("CW_TEST_SEED", "1"))

# 480 MHz over 80 Msample/s
REAL_TIME_PERIOD = 6

# Cycles spent in each state with the core clock stopped
STOPPED_CYCLES = 200

# Flops of the channel core that must stay still while its clock is stopped or its core is in reset
CORE_FLOPS = (
    "u_ingress.meter_index_q",
    "u_agc.gain_q",
    "u_freq_acq.phase_q",
    "u_interp.integrator_q",
    "u_interp.symbol_count_q",
    "u_mf_bank.engine_state_q",
    "u_acs.state_s9",
    "u_acs.metric_s9",
    "u_survivor.write_address_q",
    "u_survivor.tb_state_q",
    "u_sync_loops.phase_integral_q",
    "u_acq_seq.state_q",
    "u_bit_out.level_q",
)

# Flops that only ARTM or PCM/FM load, so an SOQPSK channel must leave them alone
ARTM_FLOPS = tuple(f"u_branch_metric.u_artm.{name}" for name in (
    "gain_q", "tilt_q", "parity_q", "step_q", "issuing_q", "record_q", "tilted_q", "first_q", "low_q", "high_q",
    "partial_q"))
PCMFM_FLOPS = tuple(f"u_branch_metric.u_pcmfm.{name}" for name in (
    "issuing_q", "step_q", "filtered_q", "record_q", "early_late_q", "record_line_q", "early_late_line_q",
    "filter_i_q", "filter_q_q", "feed_forward_q", "energy_q", "expected_q"))
# Control flops of the channel core with their reset value 0, and the unpacked arrays among them with their
# lengths
CONTROL_FLOPS = tuple(
    [f"u_survivor.{name}" for name in (
        "closed_done_q", "closed_base_count_q", "closed_base_parity_q", "closed_base_word_q", "closed_mode_q",
        "closed_depth_q", "closed_origin_q", "closed_release_q", "write_address_q", "tb_symbol_q", "tb_count_q",
        "tb_steps_q", "tb_state_q")]
    + [f"u_mf_bank.{name}" for name in (
        "active_artm_q", "active_mask_q", "active_need_q", "active_shift_q", "load_state_q", "load_mode_q",
        "load_total_q", "stage_start_q", "staging_valid_q", "load_issue_q", "load_receive_q",
        "issue_index_q", "issue_base_q", "issue_slot_q", "issue_odd_set_q", "issue_filter_q", "issue_word_q",
        "issue_entry_q")]
    + [f"u_interp.{name}" for name in ("flush_request_q", "flip_request_q", "older_q", "newer_q")])
CONTROL_ARRAYS = {
    "u_mf_bank.active_taps_q": 4,
    "u_mf_bank.active_words_q": 4,
    "u_mf_bank.active_start_q": 4,
    "u_acs.context_q": 2,
}
DECISION_BANK = "u_acs.decision_bank_q"
DECISION_BANKS = 2
DECISION_STATES = 32


def log(dut, message):
    dut._log.info(message)


def channel_scope(dut, channel):
    return dut.g_channel[channel].u_channel


def handle(dut, channel, path):
    scope = channel_scope(dut, channel)
    for name in path.split("."):
        scope = getattr(scope, name)
    return scope


def mode_flops(dut, channel):
    """Named handles of the ARTM and PCM/FM flops and of every entry of the ACS decision bank."""
    named = {path: handle(dut, channel, path) for path in ARTM_FLOPS + PCMFM_FLOPS}
    bank = handle(dut, channel, DECISION_BANK)
    for index in range(DECISION_BANKS):
        for state in range(DECISION_STATES):
            named[f"{DECISION_BANK}[{index}][{state}]"] = bank[index][state]
    return named


class ChangeWatch:
    """Records the edge of every value change of a set of signals from start() on."""

    def __init__(self, bench, label, signals):
        self.bench = bench
        self.label = label
        self.signals = signals
        self.changes = {name: [] for name in signals}
        self.tasks = []

    def start(self):
        self.tasks = [cocotb.start_soon(self._watch(name, signal)) for name, signal in self.signals.items()]
        return self

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def _watch(self, name, signal):
        while True:
            await ValueChange(signal)
            self.changes[name].append(self.bench.edge)

    def changed(self):
        return {name: edges for name, edges in self.changes.items() if edges}

    def check_still(self, what):
        moved = self.changed()
        if moved:
            summary = ", ".join(f"{name} at edges {edges[:3]}" for name, edges in list(moved.items())[:6])
            raise AssertionError(f"{self.label}: {len(moved)} signals changed {what}: {summary}")


def core_watch(env, channel, label):
    dut = env.dut
    signals = {"core_clk": channel_scope(dut, channel).core_clk}
    signals.update({path: handle(dut, channel, path) for path in CORE_FLOPS})
    return ChangeWatch(env.bench, label, signals)


class Recorder:
    """Samples a few signals at every edge while active."""

    def __init__(self, signals):
        self.signals = signals
        self.active = False
        self.rows = []

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        if self.active:
            self.rows.append((snapshot.edge, {name: int(s.value) for name, s in self.signals.items()}))

    def quiet_edges(self, bench):
        return 0 if self.active else FOREVER

    def skip(self, edges):
        pass

    def edges_where(self, name, value):
        return [edge for edge, row in self.rows if row[name] == value]

    def value_at(self, name, edge):
        for seen, row in self.rows:
            if seen == edge:
                return row[name]
        raise AssertionError(f"{name} was not recorded at edge {edge}")


class RealTimeSource:
    """An ADC at a fixed sample rate with a single output register: a sample that arrives while the previous
    one still waits on s_axis is discarded."""

    def __init__(self, channel, period):
        self.channel = channel
        self.period = period
        self.words = deque()
        self.index = 0
        self.current = None
        self.phase = 0
        self.accepted = []
        self.discarded = []

    def send(self, words):
        self.words.extend(words)

    def drive(self, bench):
        if self.words:
            if self.phase == 0:
                word = (self.index, self.words.popleft())
                self.index += 1
                if self.current is None:
                    self.current = word
                else:
                    self.discarded.append((bench.edge + 1, word[0]))
            self.phase = (self.phase + 1) % self.period
        valid = self.current is not None
        bench.s_axis_tvalid.set(self.channel, int(valid))
        bench.s_axis_tdata.set(self.channel, self.current[1] if valid else 0)

    def sample(self, bench, snapshot):
        if self.current is None or not lane(snapshot.s_axis_tready, self.channel, 1):
            return
        self.accepted.append((snapshot.edge, self.current[0], self.current[1]))
        self.current = None
        bench.activity()

    def quiet_edges(self, bench):
        return 0 if self.current is not None or self.words else FOREVER

    def skip(self, edges):
        pass

    @property
    def done(self):
        return self.current is None and not self.words

    def accepted_words(self, after_edge=0, up_to_edge=None):
        return [word for edge, _, word in self.accepted
                if edge > after_edge and (up_to_edge is None or edge <= up_to_edge)]


def taken_between(source, first_edge, last_edge):
    return [edge for edge, _, _ in source.accepted if first_edge <= edge <= last_edge]


def first_taken_after(source, edge):
    later = [e for e, _, _ in source.accepted if e > edge]
    return later[0] if later else None


def power_word(env, states):
    word = 0
    for channel, state in states.items():
        word |= state << env.regs.CW_POWER_CHAN_SHIFT(channel)
    return word


# Power states beside running channels


@cocotb.test()
@recorded
async def power_states_beside_running_channels(dut):
    hold_channel = 2
    off_channel = 3
    running = {0: MODE_SOQPSK_MIL, 1: MODE_SOQPSK_TG}
    env = TopEnv(dut, SEED, channel=hold_channel, channels=[*running, hold_channel])
    assert env.idle.channels == {off_channel}
    image = stimulus.coefficient_image()
    configs = {channel: stimulus.quick_lock_config(mode) for channel, mode in running.items()}
    configs[hold_channel] = stimulus.quick_lock_config()
    deep = configs[hold_channel].copy(traceback_depth=48)
    signals = {}
    for channel, config in configs.items():
        waveform = waveforms.SOQPSK_TG if config.mode == MODE_SOQPSK_TG else waveforms.SOQPSK_MIL
        signals[channel] = stimulus.soqpsk_signal(1500, SEED + channel, mode=waveform, ebn0_db=20,
                                                  frequency_offset=0.001)

    await env.start()
    await env.bench.cycles(20)
    off_watch = core_watch(env, off_channel, f"channel {off_channel} in OFF").start()
    for channel, config in configs.items():
        await env.bring_up(config, image, channel)
    await env.bench.cycles(20)
    mode_watches = {channel: ChangeWatch(env.bench, f"SOQPSK channel {channel}", mode_flops(dut, channel)).start()
                    for channel in running}
    for channel, signal in signals.items():
        env.sources[channel].send(signal.words)

    # HOLD written while the flushing epoch to depth 48 loads the pulse cache
    scope = channel_scope(dut, hold_channel)
    load = scope.mf_ctrl_load_busy
    recorder = env.bench.add(Recorder({"load": load}))
    clock_watch = ChangeWatch(env.bench, "core clock", {"core_clk": scope.core_clk})
    await env.bench.wait_for(lambda: len(env.sinks[hold_channel].beats) > 300, 200_000, "300 bits")
    await env.write("TRACEBACK_DEPTH", env.regs.field("TRACEBACK_DEPTH", "VALUE", 48))
    recorder.active = True
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    await env.bench.wait_for(lambda: int(load.value), 5000, "the cache load of the new epoch")
    load_seen = env.bench.edge
    clock_watch.start()
    states = {channel: env.regs.CW_POWER_RUN for channel in configs}
    states[hold_channel] = env.regs.CW_POWER_HOLD
    hold = await env.apb.write(env.address("POWER"), power_word(env, states))
    hold_edge = hold.completion_edge
    await env.bench.wait_for(lambda: not int(load.value), 2000,
                             "the end of the cache load (a stopped core clock freezes it)")
    await env.bench.cycles(50)
    state = await env.read("STATE")
    recorder.active = False
    clock_watch.stop()
    env.bench.components.remove(recorder)
    load_end = max(recorder.edges_where("load", 1))
    last_clock = max(clock_watch.changes["core_clk"])
    log(dut, f"cache load seen at edge {load_seen}, HOLD from edge {hold_edge - 1}, load ends at edge {load_end}, "
             f"last core clock change at edge {last_clock}")
    assert recorder.value_at("load", hold_edge - 1), "HOLD took effect after the cache load had ended"
    assert not state & env.regs.CW_STATE_CORE_CLOCK_MASK, "core clock still running in HOLD after the load"
    assert hold_edge < last_clock <= load_end + 8, \
        f"the core clock stopped at edge {last_clock}, the load ended at edge {load_end}"

    # Channel in HOLD beside the running ones: no clock, still flops, no input, RAM accesses without waiting
    hold_watch = core_watch(env, hold_channel, f"channel {hold_channel} in HOLD").start()
    control = core_watch(env, 0, "channel 0 in RUN").start()
    window_start = env.bench.edge
    env.coefficient_cycles.clear()
    assert await env.read_coefficients() == image
    hold_reads = max(env.coefficient_cycles)
    await env.bench.cycles(4000)
    assert (await env.read("APPLY")) & env.regs.CW_APPLY_BUSY_MASK, "BUSY fell in HOLD"
    hold_watch.stop()
    control.stop()
    hold_watch.check_still(f"in HOLD between edges {window_start} and {env.bench.edge}")

    # The same probes on a running channel see its clock and most of its flops move
    moving = control.changed()
    assert "core_clk" in moving and len(moving) > len(CORE_FLOPS) // 2, \
        f"only {sorted(moving)} changed in a running channel, the probes do not work"
    late = taken_between(env.sources[hold_channel], hold_edge + 1, env.bench.edge)
    assert not late, f"s_axis of the channel in HOLD took beats at edges {late[:4]}"
    assert hold_reads == 5, f"coefficient reads in HOLD took {hold_reads} cycles, 5 without a load"

    states[hold_channel] = env.regs.CW_POWER_RUN
    resume = await env.apb.write(env.address("POWER"), power_word(env, states))
    await env.bench.cycles(20)
    first = first_taken_after(env.sources[hold_channel], hold_edge)
    assert first == resume.completion_edge + 1, f"first beat after HOLD at edge {first}, expected " \
                                                f"{resume.completion_edge + 1}"
    epoch_symbol = await env.wait_epoch_done(hold_channel)
    await env.run_until_quiet(poll=100)
    for watch in mode_watches.values():
        watch.stop()
    off_watch.stop()

    for channel, config in configs.items():
        epochs = [fixed_channel.Epoch(epoch_symbol, deep)] if channel == hold_channel else []
        outcome, _ = await env.drain_and_compare(lambda words: stimulus.model(words, config, epochs),
                                                 channel=channel, label=f"channel {channel}: ")
        log(dut, f"channel {channel}: {outcome.matched} bits identical")
    off_watch.check_still("in OFF for the whole run")
    for watch in mode_watches.values():
        watch.check_still("in SOQPSK")
    log(dut, f"epoch at symbol {epoch_symbol}, {len(off_watch.signals)} signals still in OFF, "
             f"{len(hold_watch.signals)} in HOLD, {len(mode_watches[0].signals)} ARTM, PCM/FM and decision bank "
             f"signals still in each SOQPSK channel")


# Real-time source


def real_time_source(env):
    source = RealTimeSource(env.channel, REAL_TIME_PERIOD)
    components = env.bench.components
    components[components.index(env.source)] = source
    env.sources[env.channel] = env.source = source
    return source


def symbol_of_sample(result, index):
    return int(np.searchsorted(result.trace.basepoints, index))


def discard_bursts(source, result, spacing=300):
    """(first edge, symbol, discarded samples, last symbol) of every burst of discards, placed by the samples
    taken before it."""
    bursts = []
    last = None
    for edge, _ in source.discarded:
        before = sum(1 for taken, _, _ in source.accepted if taken < edge)
        if last is None or edge - last > spacing:
            bursts.append([edge, symbol_of_sample(result, before), 0, 0])
        bursts[-1][2] += 1
        bursts[-1][3] = symbol_of_sample(result, before)
        last = edge
    return [tuple(burst) for burst in bursts]


def flush_symbols(result):
    return [bit.symbol for bit in result.bits if bit.discontinuity]


@cocotb.test()
@recorded
async def real_time_source_through_holds(dut):
    env = TopEnv(dut, SEED)
    source = real_time_source(env)
    # Short dwells and a lock threshold never reached, so the channel reacquires every 128 symbols
    config = stimulus.quick_lock_config(freq_dwell=64, phase_dwell=64, lock_on_threshold=(1 << 20) - 1)
    deep = config.copy(traceback_depth=48)
    retuned = deep.copy(phase_kp_acq_shift=deep.phase_kp_acq_shift + 1)
    signal = stimulus.soqpsk_signal(2000, SEED, ebn0_db=20, frequency_offset=0.001)
    await env.start(config, stimulus.coefficient_image())
    source.send(signal.words)

    # A flushing change to depth 48 that reloads the cache, then a gain change that does not flush
    await env.bench.wait_for(lambda: len(env.sink.beats) > 500, 200_000, "500 bits")
    await env.write("TRACEBACK_DEPTH", env.regs.field("TRACEBACK_DEPTH", "VALUE", 48))
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    first_epoch = await env.wait_epoch_done()
    await env.bench.wait_for(lambda: len(env.sink.beats) > 1000, 200_000, "1,000 bits")
    await env.write("PHASE_KP_ACQ", env.regs.field("GAIN", "MANT", retuned.phase_kp_acq_mant)
                    | env.regs.field("GAIN", "SHIFT", retuned.phase_kp_acq_shift))
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    second_epoch = await env.wait_epoch_done()

    epochs = [fixed_channel.Epoch(first_epoch, deep), fixed_channel.Epoch(second_epoch, retuned)]
    outcome, result = await env.drain_and_compare(lambda words: stimulus.model(words, config, epochs))
    status = await env.read("STATUS")
    reacquisitions = await env.read("REACQ_COUNT")
    taken = [edge for edge, _, _ in source.accepted]
    gaps = [b - a for a, b in zip(taken, taken[1:])]
    log(dut, f"{outcome.matched} bits identical, epochs at symbols {first_epoch} and {second_epoch}, "
             f"{result.reacquisitions} reacquisitions in the model and {reacquisitions} counted, "
             f"{len(source.discarded)} samples discarded, longest wait {max(gaps) - REAL_TIME_PERIOD} cycles, "
             f"STATUS {status:#x}")
    if source.discarded:
        log(dut, f"discards by symbol: {discard_bursts(source, result)}")
        log(dut, f"flushes at symbols {flush_symbols(result)}")
    assert not source.discarded, f"{len(source.discarded)} samples discarded, first at edges " \
                                 f"{[edge for edge, _ in source.discarded[:4]]}"
    assert result.reacquisitions >= 4, f"only {result.reacquisitions} reacquisitions in the model"
    assert reacquisitions == result.reacquisitions


def scaled_artm_image(scale):
    slots = fixed_settings.coefficient_slots()
    slots.update({slot: tuple(int(round(tap * scale)) for tap in taps)
                  for slot, taps in fixed_settings.artm_coefficient_slots().items()})
    return build_image(slots)


async def apply_traceback_depth(env, config):
    await env.write("TRACEBACK_DEPTH", env.regs.field("TRACEBACK_DEPTH", "VALUE", config.traceback_depth))
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    return fixed_channel.Epoch(await env.wait_epoch_done(), config)


@cocotb.test()
@recorded
async def artm_real_time_source_holds(dut):
    env = TopEnv(dut, SEED)
    source = real_time_source(env)
    # The wrong parity and noise alone over the first PHASE_ACQ force the parity retry
    config = stimulus.artm_config(artm_acq_enable=0, parity_offset=1, fll_shift=31, freq_dwell=100,
                                  phase_dwell=300)
    shallow = config.copy(traceback_depth=40)
    retuned = config.copy(phase_kp_trk_shift=config.phase_kp_trk_shift + 1)
    image = stimulus.artm_coefficient_image()
    # Taps 1/16 smaller change some reliabilities after their epoch, so the comparison sees which taps are in use
    reloaded = scaled_artm_image(15 / 16)
    signal = stimulus.artm_signal(1450, SEED, ebn0_db=12, carrier_phase=0.5, timing_offset=0.05,
                                  frequency_offset=0.001, fade=(0, 420))
    await env.start(config, image)
    source.send(signal.words)

    # Depth 48 to 40 and back, each flushing a running trellis
    epochs = []
    for bits, changed in ((1600, shallow), (1900, config)):
        await env.bench.wait_for(lambda: len(env.sink.beats) > bits, 200_000, f"{bits} bits")
        epochs.append(await apply_traceback_depth(env, changed))

    # New taps written in RUN, loaded into the cache by an epoch that changes no field
    await env.bench.wait_for(lambda: len(env.sink.beats) > 2200, 200_000, "2,200 bits")
    await env.load_coefficients(reloaded)
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    epochs.append(fixed_channel.Epoch(await env.wait_epoch_done(), config, reloaded))

    # A tracking gain, which does not flush
    await env.bench.wait_for(lambda: len(env.sink.beats) > 2500, 200_000, "2,500 bits")
    await env.write("PHASE_KP_TRK", env.regs.field("GAIN", "MANT", retuned.phase_kp_trk_mant)
                    | env.regs.field("GAIN", "SHIFT", retuned.phase_kp_trk_shift))
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    epochs.append(fixed_channel.Epoch(await env.wait_epoch_done(), retuned))

    outcome, result = await env.drain_and_compare(lambda words: stimulus.artm_model(words, config, epochs))
    status = await env.read("STATUS")
    taken = [edge for edge, _, _ in source.accepted]
    gaps = [b - a for a, b in zip(taken, taken[1:])]
    flips = [event.source for event in result.trace.events if event.parity_flip]
    flushes = flush_symbols(result)
    log(dut, f"{outcome.matched} bits identical, parity retry at symbol {flips}, epochs at symbols "
             f"{[epoch.symbol for epoch in epochs]}, new trellises at symbols {flushes}, "
             f"{len(source.discarded)} samples discarded, longest wait {max(gaps) - REAL_TIME_PERIOD} cycles, "
             f"STATUS {status:#x}")

    # Every hold took place in the model
    assert len(flips) == 1 and flips[0] < epochs[0].symbol, f"parity flips at symbols {flips}"
    assert all(epoch.symbol in flushes for epoch in epochs[:2]), "a change of depth did not flush"
    assert not [symbol for symbol in flushes if symbol >= epochs[2].symbol], "a later epoch flushed"
    unchanged = [fixed_channel.Epoch(epoch.symbol, epoch.config) for epoch in epochs]
    former = stimulus.artm_model(source.accepted_words(), config, unchanged)
    same = all((old.bit, old.reliability) == (new.bit, new.reliability) for old, new in zip(former.bits, result.bits))
    assert not same, "the new taps change no bit or reliability"

    waits = [(a, b - a) for a, b in zip(taken, taken[1:]) if b - a > 4 * REAL_TIME_PERIOD]
    assert not source.discarded, f"{len(source.discarded)} samples discarded, bursts (first edge, symbol, " \
                                 f"samples, last symbol) {discard_bursts(source, result)}, gaps of more than " \
                                 f"24 cycles between samples taken (edge, cycles) {waits}"


@cocotb.test()
@recorded
async def tg_real_time_source(dut):
    env = TopEnv(dut, SEED)
    source = real_time_source(env)
    config = stimulus.quick_lock_config(MODE_SOQPSK_TG)
    signal = stimulus.soqpsk_signal(1000, SEED, mode=waveforms.SOQPSK_TG, ebn0_db=20, frequency_offset=0.001)
    await env.start(config, stimulus.coefficient_image())
    outcome, result = await env.drain_and_compare(lambda words: stimulus.model(words, config), signal.words)
    taken = [edge for edge, _, _ in source.accepted]
    gaps = [b - a for a, b in zip(taken, taken[1:])]
    log(dut, f"{outcome.matched} bits identical, {len(source.discarded)} of {len(signal.words)} samples discarded "
             f"{discard_bursts(source, result)}, longest wait {max(gaps) - REAL_TIME_PERIOD} cycles, "
             f"STATUS {await env.read('STATUS'):#x}")
    assert not source.discarded, f"{len(source.discarded)} samples discarded, first at edges " \
                                 f"{[edge for edge, _ in source.discarded[:4]]}"


# Resets in traffic


def split_at_reset(beats, reset_edge):
    """Beats of the old run and of the new one. The beat waiting on m_axis at a channel reset belongs to the
    old run, and the new run starts with a flagged bit."""
    old = [beat for beat in beats if beat.edge <= reset_edge]
    later = [beat for beat in beats if beat.edge > reset_edge]
    starts = [index for index, beat in enumerate(later) if beat.discontinuity]
    assert starts and starts[0] <= 1, f"after the reset at edge {reset_edge} the first flagged beat is beat " \
                                      f"{starts[0] if starts else None} of the new run"
    return old + later[: starts[0]], later[starts[0] :]


async def register_reads(env, transfers, label):
    for transfer in transfers:
        await transfer.done.wait()
        assert not transfer.error and transfer.access_cycles == 2, \
            f"{label}: read at {transfer.address:#06x} took {transfer.access_cycles} cycles, error {transfer.error}"
    return [(transfer.completion_edge, transfer.rdata) for transfer in transfers]


@cocotb.test()
@recorded
async def each_reset_in_traffic(dut):
    target = 1
    neighbour = 0
    env = TopEnv(dut, SEED, channel=target, channels=[target, neighbour])
    source = env.sources[target]
    source.gap_max = 0
    config = stimulus.quick_lock_config()
    image = stimulus.coefficient_image()
    signals = {channel: stimulus.soqpsk_signal(2600, SEED + channel, ebn0_db=20, frequency_offset=0.001)
               for channel in env.channels}
    soft_reset_bit = env.regs.CW_SOFT_RESET_CHAN_MASK(target)
    await env.start()
    for channel in env.channels:
        await env.bring_up(config, image, channel)
    for channel, signal in signals.items():
        env.sources[channel].send(signal.words)
    resets = []

    # Soft reset: s_axis takes nothing from E to E + 3, APB answers at once, the bit clears
    await env.bench.wait_for(lambda: len(env.sink.beats) > 300, 200_000, "300 bits")
    write = env.apb.post(True, env.address("SOFT_RESET"), soft_reset_bit)
    reads = [env.apb.post(False, env.address("SOFT_RESET")) for _ in range(4)]
    await write.done.wait()
    edge = write.completion_edge
    seen = await register_reads(env, reads, "soft reset")
    log(dut, f"soft reset at edge {edge}, SOFT_RESET reads {[(e, v & soft_reset_bit) for e, v in seen]}")
    assert not taken_between(source, edge, edge + 3), "s_axis took a beat while the core was in reset"
    assert first_taken_after(source, edge - 1) == edge + 4, \
        f"first beat after the soft reset at edge {first_taken_after(source, edge - 1)}, expected {edge + 4}"
    assert not [v for e, v in seen if e >= edge + 6 and v & soft_reset_bit], "SOFT_RESET reads 1 after the release"
    resets.append(("soft reset", edge))

    # OFF, then RUN: nothing taken in OFF, the first beat at E + 3
    await env.bench.wait_for(lambda: len(env.sink.beats) > 700, 200_000, "700 bits")
    states = {target: env.regs.CW_POWER_OFF, neighbour: env.regs.CW_POWER_RUN}
    off = await env.apb.write(env.address("POWER"), power_word(env, states))
    await env.bench.cycles(300)
    state = await env.read("STATE")
    assert state == env.regs.CW_STATE_RESET, f"STATE reads {state:#x} in OFF"
    assert await env.read("SOFT_RESET") & soft_reset_bit, "SOFT_RESET reads 0 in OFF"
    states[target] = env.regs.CW_POWER_RUN
    run = env.apb.post(True, env.address("POWER"), power_word(env, states))
    reads = [env.apb.post(False, env.address(name)) for name in ("STATE", "SOFT_RESET", "STATE", "SOFT_RESET")]
    await run.done.wait()
    seen = await register_reads(env, reads, "OFF to RUN")
    run_edge = run.completion_edge
    log(dut, f"OFF at edge {off.completion_edge}, RUN at edge {run_edge}, STATE and SOFT_RESET read {seen}")
    assert not taken_between(source, off.completion_edge, run_edge + 2), "s_axis took a beat in OFF"
    assert first_taken_after(source, off.completion_edge - 1) == run_edge + 3, \
        f"first beat after RUN at edge {first_taken_after(source, off.completion_edge - 1)}, expected {run_edge + 3}"
    resets.append(("OFF", off.completion_edge))

    # rst_n with no beat waiting on m_axis, which it empties
    await env.bench.wait_for(lambda: len(env.sink.beats) > 1100, 200_000, "1,100 bits")
    for sink in env.sinks.values():
        sink.stall_probability = 0.0
    await env.bench.cycles(2)
    env.bench.reset_level = 0
    reset_edge = env.bench.edge + 1
    await env.bench.cycles(4)
    env.bench.reset_level = 1
    release_edge = env.bench.edge + 1

    # A read in setup in the first cycle after the block leaves reset, at the second edge with rst_n high
    await env.bench.cycles(2)
    read = env.apb.post(False, env.address("ID"))
    await read.done.wait()
    log(dut, f"rst_n low from edge {reset_edge}, high from edge {release_edge}, ID read from edge {read.start_edge} "
             f"completes at edge {read.completion_edge}")
    assert read.start_edge == release_edge + 2
    assert read.rdata == env.regs.CW_ID_RESET and not read.error and read.access_cycles == 2
    assert read.completion_edge == release_edge + 4
    for sink in env.sinks.values():
        sink.stall_probability = 0.3
    restart = {}
    for channel in (neighbour, target):
        await env.program(config, channel)
        restart[channel] = await env.set_power(env.regs.CW_POWER_RUN, channel)
        await env.bench.cycles(6)
    assert not taken_between(source, reset_edge, restart[target] + 2), "s_axis took a beat before RUN"
    assert first_taken_after(source, reset_edge) == restart[target] + 3, \
        f"first beat after rst_n at edge {first_taken_after(source, reset_edge)}, expected {restart[target] + 3}"
    await env.run_until_quiet()

    # Every run against the model of a channel started from reset
    starts = [0] + [edge for _, edge in resets]
    remaining = env.sink.beats
    for (name, edge), start in zip(resets + [("rst_n", reset_edge)], starts):
        beats, remaining = split_at_reset(remaining, edge)
        result = stimulus.model(source.accepted_words(after_edge=start - 1, up_to_edge=edge - 1), config)
        outcome = scoreboard.compare(beats, result, label=f"before the {name}: ")
        log(dut, f"{outcome.matched} bits identical before the {name}, model {len(result.bits)}")
        assert outcome.matched > 200
    await env.drain_and_compare(lambda words: stimulus.model(words, config), after_edge=reset_edge,
                                label="after rst_n: ")

    # The neighbour runs through the channel resets undisturbed
    neighbour_beats = env.sinks[neighbour].beats
    result = stimulus.model(env.sources[neighbour].accepted_words(up_to_edge=reset_edge - 1), config)
    before = scoreboard.compare([b for b in neighbour_beats if b.edge <= reset_edge], result,
                                label="neighbour before rst_n: ")
    assert not any(b.discontinuity for b in neighbour_beats[1:] if b.edge <= reset_edge)
    outcome, _ = await env.drain_and_compare(lambda words: stimulus.model(words, config), after_edge=reset_edge,
                                             channel=neighbour, label="neighbour after rst_n: ")
    log(dut, f"neighbour: {before.matched} bits identical before rst_n and {outcome.matched} after")


async def hold_until_stopped(env, polls=20, spacing=20):
    """POWER to HOLD, then STATE polled until the core clock has stopped. Returns the edge of the write."""
    edge = await env.set_power(env.regs.CW_POWER_HOLD)
    for _ in range(polls):
        if not await env.read("STATE") & env.regs.CW_STATE_CORE_CLOCK_MASK:
            return edge
        await env.bench.cycles(spacing)
    raise AssertionError(f"core clock still running {polls * spacing} cycles after HOLD at edge {edge}")


async def soft_reset_in_hold(env):
    hold_edge = await hold_until_stopped(env)
    reset_edge = await env.soft_reset()
    await env.bench.cycles(STOPPED_CYCLES)
    run_edge = await env.set_power(env.regs.CW_POWER_RUN)
    return reset_edge, f"HOLD at edge {hold_edge}, soft reset at edge {reset_edge}, RUN at edge {run_edge}"


async def off_between_holds(env):
    hold_edge = await hold_until_stopped(env)
    off_edge = await env.set_power(env.regs.CW_POWER_OFF)
    await env.bench.cycles(STOPPED_CYCLES)
    second_hold_edge = await env.set_power(env.regs.CW_POWER_HOLD)
    await env.bench.cycles(STOPPED_CYCLES)
    run_edge = await env.set_power(env.regs.CW_POWER_RUN)
    return off_edge, f"HOLD at edge {hold_edge}, OFF at edge {off_edge}, HOLD at edge {second_hold_edge}, " \
                     f"RUN at edge {run_edge}"


@cocotb.test()
@recorded
async def core_resets_with_clock_stopped(dut):
    """A soft reset in HOLD, and OFF between two HOLDs, reset the core while its clock is stopped. From RUN on
    the channel runs as a fresh core. The soft reset is repeated so that the clock stops at different points
    of the pipeline."""
    env = TopEnv(dut, SEED)
    source = env.source
    config = stimulus.quick_lock_config(MODE_SOQPSK_TG)
    signal = stimulus.soqpsk_signal(900, SEED, mode=waveforms.SOQPSK_TG, ebn0_db=20, frequency_offset=0.001)
    await env.start(config, stimulus.coefficient_image())
    source.send(signal.words)

    # Each sequence after 150 bits of the run before it, moved by a few cycles each time
    steps = [("soft reset in HOLD", soft_reset_in_hold)] * 3 + [("OFF between two HOLDs", off_between_holds)]
    resets = []
    run_start = 0
    for delay, (name, step) in enumerate(steps):
        await env.bench.wait_for(lambda: len([b for b in env.sink.beats if b.edge > run_start]) > 150, 200_000,
                                 f"150 bits before the {name}")
        await env.bench.cycles(1 + delay)
        edge, text = await step(env)
        log(dut, text)
        resets.append((name, edge))
        run_start = edge
    await env.run_until_quiet()

    # The runs cut short by a reset, then the last run whole, each against a core started from reset
    starts = [0] + [edge for _, edge in resets]
    remaining = env.sink.beats
    for (name, edge), start in zip(resets, starts):
        beats, remaining = split_at_reset(remaining, edge)
        result = stimulus.model(source.accepted_words(after_edge=start - 1, up_to_edge=edge - 1), config)
        outcome = scoreboard.compare(beats, result, label=f"before the {name} at edge {edge}: ")
        log(dut, f"{outcome.matched} bits identical before the {name} at edge {edge}, model {len(result.bits)}")
        assert outcome.matched > 100, f"only {outcome.matched} bits before the {name} at edge {edge}"
    result = stimulus.model(source.accepted_words(after_edge=starts[-1] - 1), config)
    outcome = scoreboard.compare(remaining, result, label="after the last RUN: ")
    scoreboard.check_count(outcome.matched, 0, result, label="after the last RUN: ")
    log(dut, f"{outcome.matched} bits identical after the last RUN, model {len(result.bits)}")


def control_flops_not_reset(dut, channel):
    values = {path: handle(dut, channel, path).value for path in CONTROL_FLOPS}
    for path, length in CONTROL_ARRAYS.items():
        array = handle(dut, channel, path)
        values.update({f"{path}[{index}]": array[index].value for index in range(length)})
    return {path: str(value) for path, value in values.items() if not value.is_resolvable or int(value) != 0}


@cocotb.test()
@recorded
async def control_flops_reset_in_off(dut):
    """The core is in its reset state in OFF, before any traffic and after it."""
    env = TopEnv(dut, SEED)
    config = stimulus.quick_lock_config()
    signal = stimulus.soqpsk_signal(1200, SEED, ebn0_db=20, frequency_offset=0.001)
    await env.start()
    await env.bench.cycles(20)
    wrong = control_flops_not_reset(dut, env.channel)
    assert not wrong, f"{len(wrong)} control flops not reset after rst_n: {wrong}"

    # A flush in traffic closes a trellis, so the closed bookkeeping holds values too
    await env.bring_up(config, stimulus.coefficient_image())
    env.source.send(signal.words)
    await env.bench.wait_for(lambda: len(env.sink.beats) > 600, 400_000, "600 bits")
    await env.write("TRACEBACK_DEPTH", env.regs.field("TRACEBACK_DEPTH", "VALUE", 48))
    await env.write("APPLY", env.regs.CW_APPLY_BUSY_MASK)
    await env.wait_epoch_done()
    busy = control_flops_not_reset(dut, env.channel)
    assert len(busy) >= 10, f"only {sorted(busy)} hold a value in traffic, the probes do not work"

    off_edge = await env.set_power(env.regs.CW_POWER_OFF)
    await env.bench.cycles(20)
    wrong = control_flops_not_reset(dut, env.channel)
    assert not wrong, f"{len(wrong)} control flops not reset in OFF (from edge {off_edge}): {wrong}"
    log(dut, f"{len(busy)} control flops held a value in traffic, all were 0 in OFF from edge {off_edge}")


class LateClear:
    """Models a core reset tree whose clear reaches the event flops of the core late. In the cycle after the edge
    at which the core reset is requested, those flops are set again, as if their clear had not yet landed. The
    core clock runs through that cycle, so its next edge clears them for good."""

    # Flop and value, each making one event output of the core high
    FLOPS = (
        ("u_ingress.dc_valid_s3", 1),
        ("u_ingress.dc_saturated_s3", 1),
        ("u_ingress.stall_q", 1),
        ("u_agc.valid_s", 0b100),
        ("u_acq_seq.decided_q", 1),
        ("u_acq_seq.lock_loss_q", 1),
        ("u_acq_seq.reacquire_q", 1),
        ("u_acq_seq.locked_q", 1),
        ("u_bit_out.bitout_outbuf_valid", 1),
    )
    OUTPUTS = ("ingress_ctrl_input_saturation", "ingress_ctrl_input_stall", "agc_ctrl_output_saturation",
               "seq_ctrl_lock_loss", "seq_ctrl_reacquire", "seq_ctrl_locked", "bitout_outbuf_valid")

    def __init__(self, dut, channel):
        self.dut = dut
        self.channel = channel
        self.scope = channel_scope(dut, channel)
        self.request_before = 0
        self.edges = []
        self.cleared = []

    def drive(self, bench):
        request = int(self.scope.ctrl_chan_core_reset.value)
        if request and not self.request_before:
            for path, value in self.FLOPS:
                handle(self.dut, self.channel, path).value = value
            # AGC output at full scale
            self.scope.u_agc.output_s3[0].value = 2047
            self.edges.append(bench.edge + 1)
        self.request_before = request

    def sample(self, bench, snapshot):
        if self.edges and self.edges[-1] == snapshot.edge:
            low = [name for name in self.OUTPUTS if not int(getattr(self.scope, name).value)]
            assert not low, f"core outputs {low} not high in the cycle after the reset request"
            assert int(self.scope.core_in_reset.value), "core_in_reset is low in the cycle after the request"
        elif self.edges and self.edges[-1] + 1 == snapshot.edge:
            self.cleared.append([name for name in self.OUTPUTS if int(getattr(self.scope, name).value)])

    def quiet_edges(self, bench):
        return 0

    def skip(self, edges):
        pass


@cocotb.test()
@recorded
async def late_core_clear_not_counted(dut):
    """A soft reset in RUN and a change from RUN to OFF, each with the event outputs of the core still high in the
    cycle after the reset request. The always-on side must take the core's reset values from the request on, so
    no status bit, counter or DROP_COUNT moves."""
    env = TopEnv(dut, SEED)
    await env.start()
    await env.set_power(env.regs.CW_POWER_RUN)
    await env.bench.cycles(20)
    late = env.bench.add(LateClear(dut, env.channel))
    counters = ("INPUT_SAT_COUNT", "AGC_SAT_COUNT", "LOCK_LOSS_COUNT", "REACQ_COUNT", "DROP_COUNT")

    async def check(what):
        await env.bench.cycles(10)
        values = {name: await env.read(name) for name in ("STATUS", *counters)}
        moved = {name: value for name, value in values.items() if value}
        assert not moved, f"{what}: registers moved {moved}"
        state = await env.read("STATE")
        assert env.regs.read_field("STATE", "SEQ", state) == env.regs.CW_SEQ_FREQ_ACQ, f"{what}: STATE {state:#x}"

    await check("before the resets")
    reset_edge = await env.soft_reset()
    await check(f"soft reset written at edge {reset_edge}")
    await env.bench.cycles(10)
    off_edge = await env.set_power(env.regs.CW_POWER_OFF)
    await check(f"OFF written at edge {off_edge}")

    assert len(late.edges) == 2, f"the late clear was applied at edges {late.edges}, expected two"
    assert late.cleared == [[], []], f"core outputs still high after the late clear: {late.cleared}"
    log(dut, f"event outputs held through the cycles to edges {late.edges}, nothing counted")


# Slow configuration


@cocotb.test()
@recorded
async def slow_pulses_stall_input(dut):
    env = TopEnv(dut, SEED, gap_max=0)
    config = stimulus.quick_lock_config(tap_count=[32, 32, 0, 32], tap_start=[0, 0, 0, 0])
    signal = stimulus.soqpsk_signal(800, SEED, ebn0_db=20, frequency_offset=0.001)
    stall = env.regs.CW_STATUS_INPUT_STALL_MASK
    await env.start(config, stimulus.coefficient_image())
    await env.write("STATUS", env.regs.CW_STATUS_MASK)
    assert not await env.read("STATUS") & stall, "INPUT_STALL set before any input"
    outcome, _ = await env.drain_and_compare(lambda words: stimulus.model(words, config), signal.words)
    status = await env.read("STATUS")
    taken = [edge for edge, _, _ in env.source.accepted]
    period = (taken[-1] - taken[0]) / (len(taken) - 1)
    log(dut, f"{outcome.matched} bits identical, one beat per {period:.2f} cycles with the source never idle, "
             f"STATUS {status:#x}")
    assert len(taken) == len(signal.words)
    assert period > REAL_TIME_PERIOD, f"one beat per {period:.2f} cycles, the channel kept up at 80 Msample/s"
    assert status & stall, "the channel held its input back without INPUT_STALL"



# Mode and depth changes on a live channel


@dataclass
class Stage:
    """One waveform of the live channel, its settings, and the symbols sent before the next APPLY."""

    name: str
    config: object
    words: list


def every_mode_image():
    slots = fixed_settings.coefficient_slots()
    slots.update(fixed_settings.artm_coefficient_slots())
    slots.update(fixed_settings.pcmfm_coefficient_slots(short=True))
    return build_image(slots)


def mode_stages(seed):
    impairments = dict(ebn0_db=20, frequency_offset=0.0005, timing_offset=0.05)
    mil = stimulus.quick_lock_config(MODE_SOQPSK_MIL, traceback_depth=48)
    artm = stimulus.artm_quick_config()
    tg = stimulus.quick_lock_config(MODE_SOQPSK_TG, traceback_depth=48)
    pcmfm = stimulus.pcmfm_config(traceback_depth=48)
    return [
        Stage("SOQPSK-MIL", mil, stimulus.soqpsk_signal(500, seed, **impairments).words),
        Stage("ARTM", artm, stimulus.artm_signal(500, seed + 1, **impairments).words),
        Stage("PCM/FM", pcmfm, stimulus.pcmfm_signal(500, seed + 2, **impairments).words),
        Stage("SOQPSK-TG", tg, stimulus.soqpsk_signal(1300, seed + 3, mode=waveforms.SOQPSK_TG,
                                                      **impairments).words),
    ]


# Flop families a mode may load, by stage name
MODE_FAMILIES = {"ARTM": ("artm", "decision bank"), "PCM/FM": ("pcmfm",)}


def family(name):
    if name.startswith(DECISION_BANK):
        return "decision bank"
    return "artm" if ".u_artm." in name else "pcmfm"


def check_mode_windows(watch, windows):
    """No flop of another mode changes between an epoch's end and the next APPLY, and a mode's own flops do."""
    for stage, first_edge, last_edge in windows:
        own = MODE_FAMILIES.get(stage, ())
        moved = {name: [e for e in edges if first_edge < e <= last_edge] for name, edges in watch.changes.items()}
        foreign = {name: edges[:3] for name, edges in moved.items() if edges and family(name) not in own}
        assert not foreign, f"{stage} between edges {first_edge} and {last_edge}: {len(foreign)} flops of other " \
                            f"modes changed, {dict(list(foreign.items())[:4])}"
        for kind in own:
            members = [name for name in moved if family(name) == kind]
            active = [name for name in members if moved[name]]
            assert len(active) * 2 > len(members), f"{stage}: only {len(active)} of {len(members)} {kind} flops " \
                                                   "changed, the probes do not see the mode run"


async def apply_live(env, config):
    await env.program(config)
    return fixed_channel.Epoch(await env.wait_epoch_done(), config)


@cocotb.test()
@recorded
async def mode_and_depth_changes_live(dut):
    env = TopEnv(dut, SEED)
    image = every_mode_image()
    stages = mode_stages(SEED)
    names = [stage.name for stage in stages]
    await env.start(stages[0].config, image)
    watch = ChangeWatch(env.bench, "mode flops", mode_flops(dut, env.channel)).start()
    windows = []
    settled = env.bench.edge
    for stage in stages:
        env.source.send(stage.words)

    # Each APPLY goes in as the source reaches the next waveform, and TG changes depth twice
    epochs = []
    remaining = sum(len(stage.words) for stage in stages)
    for stage, following in zip(stages, stages[1:]):
        remaining -= len(stage.words)
        await env.bench.wait_for(lambda: len(env.source.words) <= remaining, 2_000_000, f"the end of {stage.name}")
        windows.append((stage.name, settled, env.bench.edge))
        epochs.append(await apply_live(env, following.config))
        settled = env.bench.edge
    tg = stages[-1].config
    for depth, fraction in ((16, 0.6), (48, 0.3)):
        await env.bench.wait_for(lambda: len(env.source.words) <= fraction * len(stages[-1].words), 2_000_000,
                                 f"depth {depth}")
        windows.append((stages[-1].name, settled, env.bench.edge))
        epochs.append(await apply_live(env, tg.copy(traceback_depth=depth)))
        settled = env.bench.edge
    await env.run_until_quiet()
    watch.stop()
    windows.append((stages[-1].name, settled, env.bench.edge))

    outcome, _ = await env.drain_and_compare(
        lambda words: fixed_channel.run_channel(words, stages[0].config, image, epochs=epochs))
    flagged = [index for index, beat in enumerate(env.sink.beats) if beat.discontinuity]
    log(dut, f"{' to '.join(names)}, epochs at symbols {[epoch.symbol for epoch in epochs]}, "
             f"{outcome.matched} bits identical, "
             f"new trellises at beats {flagged}, {sum(b.locked for b in env.sink.beats)} locked")
    assert len(flagged) >= len(epochs) + 1, "an APPLY did not start a new trellis"
    check_mode_windows(watch, windows)
