# Unit tests of cw_mf_bank and cw_coef_ram against an independent model of the matched-filter numerics

import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import cw_runner
from cw_runner import BUILD_ROOT

HARNESS = Path(__file__).resolve().parent / "cw_mf_bank_tb.sv"
CLOCK_PERIOD_NS = 10

SAMPLE_SPACING = 5
INFLIGHT_MAX = 3
FRONT_LATENCY = 4
FARROW_LATENCY = (11, 13)
APB_WAIT_MAX = 66

MIL, TG, PCMFM, ARTM = range(4)
SLOT_MAP = {MIL: (0, 1, None, 2), TG: (3, 4, None, 5), PCMFM: (6, None, None, 7)}


# Packed structs of cw_pkg, fields listed from the most significant end

class Packed:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


TAG_FIELDS = (("sample_index", 16), ("count", 16), ("parity", 1), ("epoch", 1), ("flush", 1))
INTERPOLANT = Packed(("q", 12), ("i", 12), ("phase", 2), *TAG_FIELDS)
MF_RECORD = Packed(
    *TAG_FIELDS, ("y2_q", 16), ("y2_i", 16), ("y1_q", 16), ("y1_i", 16), ("y0_q", 16), ("y0_i", 16),
    ("el_q", 16), ("el_i", 16),
)
CHAN_CFG = Packed(
    ("mode", 3), ("dc_shift", 4), ("agc_enable", 1), ("agc_gain_init", 16), ("agc_gain_min", 16),
    ("agc_gain_max", 16), ("agc_reference", 24), ("agc_window_log2", 4), ("agc_attack_shift", 5),
    ("agc_decay_shift", 5), ("agc_track_subsample_log2", 3), ("nco_frequency_init", 32),
    ("fll_shift", 5), ("counter_step", 32), ("counter_reciprocal", 16), ("parity_offset", 1),
    ("tap_count", 24), ("tap_start", 16), ("mf_shift", 4), ("traceback_depth", 6),
    ("margin_shift", 4), ("artm_energy_gain", 16), ("pcmfm_feed_forward", 7 * 16),
    ("pcmfm_expected", 8 * 32), ("pcmfm_energy", 8 * 16), ("pcmfm_phase_step", 16),
    *[(f"gain{index}", 13) for index in range(9)], ("freq_dwell", 16),
    ("phase_dwell", 16), ("freq_aid_dwell", 16), ("track_dwell", 16), ("lock_shift", 4),
    ("lock_on_threshold", 20), ("lock_off_threshold", 20), ("ebn0_window_log2", 4),
    ("timing_limit", 31), ("freq_disc_enable", 1), ("freq_disc_mant", 8), ("freq_disc_shift", 5),
    ("phase_slope_limit", 32), ("artm_acq_enable", 1), ("artm_est_length_log2", 4), ("psp_shift", 5),
    ("psp_gear_shift", 4), ("cell_dwell", 16), ("psp_gear_time", 16), ("cell_threshold", 20),
)


class Config:
    def __init__(self, mode, taps, starts, shift, parity_offset=0):
        self.mode = mode
        self.taps = list(taps)
        self.starts = list(starts)
        self.shift = shift
        self.parity_offset = parity_offset

    def pack(self, rng):
        return CHAN_CFG.pack(
            mode=self.mode, mf_shift=self.shift,
            tap_count=sum(count << (6 * index) for index, count in enumerate(self.taps)),
            tap_start=sum(start << (4 * index) for index, start in enumerate(self.starts)),
            counter_step=rng.getrandbits(32), counter_reciprocal=rng.getrandbits(16),
            nco_frequency_init=rng.getrandbits(32), traceback_depth=rng.getrandbits(6),
        )

    def __repr__(self):
        return f"mode {self.mode} taps {self.taps} starts {self.starts} shift {self.shift}"


# Reference model, written from the numerics specification

def rsh(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def pulse_taps(ram, slot, count):
    taps = []
    for word in ram[16 * slot:16 * slot + 16]:
        taps += [signed(word & 0xFFFF, 16), signed(word >> 16, 16)]
    return taps[:count]


def filter_plan(config, parity):
    """Slot, taps and start of y[0], y[1], y[2] and y_el; ARTM pulses hold at most 16 taps in the
    cache, and no pulse more than 32."""
    plan = []
    for index in range(4):
        if config.mode == ARTM:
            slot, limit = 8 + 4 * parity + index, 16
        elif config.mode in SLOT_MAP:
            slot, limit = SLOT_MAP[config.mode][index], 32
        else:
            slot, limit = None, 0
        taps = 0 if slot is None else min(config.taps[index], limit)
        plan.append((slot, taps, config.starts[index]))
    return plan


def window_end(config):
    ends = [start + taps for _, taps, start in filter_plan(config, 0) if taps]
    return max(ends, default=1)


def mf_record(stream, symbol, config, ram, parity):
    outputs = []
    for slot, taps, start in filter_plan(config, parity):
        if taps == 0:
            outputs.append((0, 0))
            continue
        coefficients = pulse_taps(ram, slot, taps)
        base = 4 * symbol + start
        sums = [sum(stream[base + index][component] * coefficients[index] for index in range(taps))
                for component in (0, 1)]
        outputs.append(tuple(saturate(rsh(value, config.shift), 16) for value in sums))
    return outputs


# Bench

class Bench:
    """One loop per cycle at the falling edge: sink, APB port, interpolator stand-in, monitors."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ram = [0] * 256
        self.snapshots = []
        self.cycle = 0
        self.apb_waits = []
        self.apb_queue = []
        self.apb_current = None
        self.apb_release = False
        self.apb_errors = 0
        self.ready_probability = 1.0
        self.ready_stall = 0
        self.settle_records = 0
        self.busy_previous = 0
        self.busy_previous_cycle = 0
        self.pending_change = None
        self.take_cycle = None
        self.hold = False
        self.hold_cycles = 0
        self.room_stalls = 0
        self.issue_beats = 0
        self.new_stream(Config(MIL, [0] * 4, [0] * 4, 0), 4.0)

    def new_stream(self, config, samples_per_symbol, epochs=(), symbols=0, sample_gaps=(0,),
                   flush_probability=0.1):
        """Start the interpolant stream from symbol 0 with the given epoch plan."""
        self.samples_per_symbol = samples_per_symbol
        self.step = 4.0 / samples_per_symbol
        self.eta = 0.0
        self.sample_gaps = sample_gaps
        self.flush_probability = flush_probability
        self.epochs = [{"config": config, "first": 0}]
        self.plan = list(epochs)
        self.plan_ready = False
        self.symbols = symbols
        self.stream = []
        self.tags = []
        self.symbol_epoch = []
        self.strobes = []
        self.records = []
        self.loads = 0
        self.released = 0
        self.taken = 0
        self.release_times = []
        self.next_release = 0
        self.counts = []
        self.deliveries = {}
        self.booked = 0
        self.scheduled = 0
        self.delivered = 0
        self.epoch_bit = 0
        self.dut.ctrl_chan_pending_cfg.value = config.pack(self.rng)
        self.dut.interp_mf_apply_take.value = 0
        self.dut.interp_mf_valid.value = 0
        self.dut.interp_mf_pending.value = 0

    def leave_reset(self):
        """Release the core reset. The first epoch has the taps that the RAM holds now."""
        self.dut.core_rst_n.value = 1
        self.snapshots = [list(self.ram)]

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        dut.mf_bm_ready.value = 0
        dut.ctrl_coef_request.value = 0
        dut.ctrl_coef_write.value = 0
        dut.ctrl_coef_address.value = 0
        dut.ctrl_coef_write_data.value = 0
        assert len(dut.ctrl_chan_pending_cfg) == CHAN_CFG.width
        assert len(dut.interp_mf_interpolant) == INTERPOLANT.width
        assert len(dut.mf_bm_record) == MF_RECORD.width
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # Coefficient RAM port, as the control unit drives it

    def apb_write(self, address, data):
        self.apb_queue.append((1, address, data))

    def apb_read(self, address):
        self.apb_queue.append((0, address, 0))

    def apb_idle(self):
        return self.apb_current is None and not self.apb_queue and not self.apb_release

    def apb_step(self):
        dut = self.dut
        if self.apb_release:
            dut.ctrl_coef_request.value = 0
            self.apb_release = False
            return
        if self.apb_current is not None:
            write, address, data, started = self.apb_current
            if int(dut.coef_ctrl_done.value):
                self.apb_waits.append(self.cycle - started)
                if write:
                    self.ram[address] = data
                else:
                    value = int(dut.coef_ctrl_read_data.value)
                    if value != self.ram[address]:
                        self.apb_errors += 1
                        dut._log.error("read of word %d gave %08x, not %08x", address, value,
                                       self.ram[address])
                self.apb_current = None
                self.apb_release = True
            return
        if self.apb_queue:
            write, address, data = self.apb_queue.pop(0)
            dut.ctrl_coef_request.value = 1
            dut.ctrl_coef_write.value = write
            dut.ctrl_coef_address.value = address
            dut.ctrl_coef_write_data.value = data if write else self.rng.getrandbits(32)
            self.apb_current = (write, address, data, self.cycle)

    # Record sink

    def sink_step(self):
        dut = self.dut
        if self.hold:
            dut.mf_bm_ready.value = 0
            return
        if self.ready_stall:
            self.ready_stall -= 1
            ready = 0
        else:
            ready = int(self.rng.random() < self.ready_probability)
            if self.ready_probability < 1 and self.rng.random() < 0.01:
                self.ready_stall = self.rng.randint(20, 300)
        if ready and int(dut.mf_bm_valid.value):
            self.records.append(MF_RECORD.unpack(int(dut.mf_bm_record.value)))
        dut.mf_bm_ready.value = ready

    # Interpolator stand-in: the meter releases samples against mf_ingress_room, the interpolator
    # books each basepoint when its sample arrives and hands it out two samples later

    def next_count(self):
        difference = self.eta - self.step * (1 + self.rng.uniform(-2e-3, 2e-3))
        count = 0 if difference >= 0 else 1 if difference >= -1 else 2
        self.eta = difference % 1.0
        return count

    def source_step(self, active):
        dut = self.dut
        room = int(dut.mf_ingress_room.value)
        if self.hold:
            # The whole core is stopped, so the interpolator stand-in waits as well
            self.next_release += 1
            self.release_times = [time + 1 for time in self.release_times]
            self.deliveries = {time + 1: base for time, base in self.deliveries.items()}
            dut.interp_mf_valid.value = 0
            return

        # Release
        taking = self.release_times and self.release_times[0] + FRONT_LATENCY == self.cycle
        inflight = self.released - self.taken - int(bool(taking))
        wanted = active and len(self.tags) < self.symbols and self.cycle >= self.next_release and \
            inflight < INFLIGHT_MAX
        if wanted and not room and len(self.records) >= self.settle_records:
            self.room_stalls += 1
        if wanted and room:
            self.release_times.append(self.cycle)
            self.released += 1
            self.next_release = self.cycle + SAMPLE_SPACING + self.rng.choice(self.sample_gaps)

        # Take
        if taking:
            self.release_times.pop(0)
            index = self.taken
            self.taken += 1
            self.counts.append(self.next_count())
            self.booked += self.counts[index]
            if index >= 2:
                for number in range(self.counts[index - 2]):
                    self.schedule(self.cycle + FARROW_LATENCY[number], index - 2)

        # Delivery
        base = self.deliveries.pop(self.cycle, None)
        if base is None:
            dut.interp_mf_valid.value = 0
        else:
            number = len(self.stream)
            sample = (self.rng.randint(-2048, 2047), self.rng.randint(-2048, 2047))
            self.stream.append(sample)
            tag = {}
            if number % 4 == 0:
                symbol = number // 4
                epoch_bit, epoch = self.strobes[symbol]
                tag = {
                    "sample_index": base & 0xFFFF, "count": symbol & 0xFFFF,
                    "parity": (symbol + self.epochs[epoch]["config"].parity_offset) & 1,
                    "epoch": epoch_bit,
                    "flush": int(symbol == 0 or self.rng.random() < self.flush_probability),
                }
                self.tags.append(tag)
                self.symbol_epoch.append(epoch)
            dut.interp_mf_interpolant.value = INTERPOLANT.pack(
                i=sample[0], q=sample[1], phase=number % 4,
                **(tag or {name: self.rng.getrandbits(width) for name, width in TAG_FIELDS}))
            dut.interp_mf_valid.value = 1
            self.delivered += 1
        dut.interp_mf_pending.value = self.booked - self.delivered

    def schedule(self, cycle, base):
        """Book one interpolant for delivery. An on-time one is a symbol strobe, which takes the next
        epoch of the plan once the bench allows it: the interpolator's take goes out at once, and the
        control unit copies the pending set a cycle later. The epoch has the taps that the RAM holds at the
        take."""
        if self.scheduled % 4 == 0:
            symbol = self.scheduled // 4
            if self.plan and self.plan_ready and symbol >= self.plan[0]["first"]:
                epoch = self.plan.pop(0)
                self.plan_ready = False
                self.epoch_bit ^= 1
                self.epochs.append({"config": epoch["config"], "first": symbol})
                self.snapshots.append(list(self.ram))
                self.take_cycle = self.cycle
                self.dut.interp_mf_apply_take.value = 1
                self.pending_change = epoch["config"]
            self.strobes.append((self.epoch_bit, len(self.epochs) - 1))
        self.scheduled += 1
        self.deliveries[cycle] = base

    def epoch_open(self):
        """The record of the last epoch's first symbol is out, so the bank has switched to it and a new
        epoch may start, as BUSY and the wait for record 0 after a start allow in the channel."""
        return len(self.records) > self.epochs[-1]["first"]

    # Cycle loop

    async def run(self, cycles_max, done=None, active=True, on_cycle=None):
        dut = self.dut
        for _ in range(cycles_max):
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.pending_change is not None:
                dut.interp_mf_apply_take.value = 0
                dut.ctrl_chan_pending_cfg.value = self.pending_change.pack(self.rng)
                self.pending_change = None
            busy = int(dut.mf_ctrl_load_busy.value)
            if self.busy_previous and not busy:
                self.loads += 1
            self.busy_previous = busy
            self.issue_beats += int(dut.u_mf_bank.beat_valid.value)
            self.hold_cycles += int(self.hold)
            if on_cycle is not None:
                on_cycle(self)
            dut.core_clock_enable.value = int(not self.hold)
            self.sink_step()
            self.apb_step()
            self.source_step(active)
            if done is not None and done(self):
                return
        raise AssertionError(f"watchdog: no progress after {cycles_max} cycles")

    def complete_symbols(self):
        """Symbols whose longest window is in the stream."""
        count = 0
        for symbol, epoch in enumerate(self.symbol_epoch):
            if 4 * symbol + window_end(self.epochs[epoch]["config"]) <= len(self.stream):
                count = symbol + 1
        return count

    def check(self, prefix=False):
        if not prefix:
            assert self.loads == len(self.epochs), f"{self.loads} cache loads for {len(self.epochs)} epochs"
            expected_count = self.complete_symbols()
            assert len(self.records) == expected_count, \
                f"{len(self.records)} records, model has {expected_count}"
        for symbol, record in enumerate(self.records):
            tag = {name: record[name] for name, _ in TAG_FIELDS}
            assert tag == self.tags[symbol], f"tag of symbol {symbol}: {tag} != {self.tags[symbol]}"
            epoch = self.symbol_epoch[symbol]
            config = self.epochs[epoch]["config"]
            parity = self.tags[symbol]["parity"] if config.mode == ARTM else 0
            expected = mf_record(self.stream, symbol, config, self.snapshots[epoch], parity)
            got = [(signed(record[f"{name}_i"], 16), signed(record[f"{name}_q"], 16))
                   for name in ("y0", "y1", "y2", "el")]
            assert got == expected, f"symbol {symbol} ({config}): {got} != {expected}"
        assert self.apb_errors == 0, f"{self.apb_errors} APB read errors"
        if self.apb_waits:
            assert max(self.apb_waits) <= APB_WAIT_MAX, f"APB waited {max(self.apb_waits)} cycles"


def random_coefficients(bench, slots, scale=32767):
    for slot in slots:
        for word in range(16):
            low = bench.rng.randint(-scale - 1, scale) & 0xFFFF
            high = bench.rng.randint(-scale - 1, scale) & 0xFFFF
            bench.apb_write(16 * slot + word, (high << 16) | low)


async def load_ram(bench, slots, scale=32767):
    random_coefficients(bench, slots, scale)
    await bench.run(30000, done=lambda b: b.apb_idle(), active=False)


async def release_core(bench):
    await FallingEdge(bench.dut.clk)
    bench.leave_reset()


async def run_stream(bench, cycles_max, ram_slots_per_epoch=None, background=None):
    """Run the stream to its end, writing each epoch's coefficients once the epoch before has reached
    the bank."""
    written = [0]

    def on_cycle(b):
        if b.plan and not b.plan_ready and b.epoch_open():
            slots = (ram_slots_per_epoch or {}).get(len(b.epochs), ())
            if not slots:
                b.plan_ready = True
            elif written[0] < len(b.epochs):
                random_coefficients(b, slots)
                written[0] = len(b.epochs)
            elif b.apb_idle():
                b.plan_ready = True
        if background is not None:
            background(b)

    def finished(b):
        return len(b.tags) >= b.symbols and b.released == b.taken and not b.deliveries and \
            len(b.records) >= b.complete_symbols() and b.apb_idle()

    await bench.run(cycles_max, done=finished, on_cycle=on_cycle)
    bench.hold = False
    bench.dut.core_clock_enable.value = 1
    bench.dut.interp_mf_valid.value = 0
    for _ in range(20):
        await FallingEdge(bench.dut.clk)
        bench.sink_step()
    bench.check()


# Tests

@cocotb.test()
async def every_mode(dut):
    """Each mode's pulse set with random coefficients and shifts, ARTM on both parities, each mode
    change reloading the cache, with random back-pressure."""
    bench = Bench(dut, 201)
    await bench.start()
    await load_ram(bench, range(16))
    epochs = [
        {"first": 60, "config": Config(TG, [12, 12, 0, 12], [12, 10, 0, 12], 12, 1)},
        {"first": 130, "config": Config(PCMFM, [24, 5, 7, 20], [0, 0, 0, 2], 13)},
        {"first": 200, "config": Config(ARTM, [16, 12, 8, 16], [0, 2, 4, 0], 14, 0)},
        {"first": 290, "config": Config(ARTM, [16, 12, 8, 16], [0, 2, 4, 0], 3, 1)},
        {"first": 360, "config": Config(MIL, [8, 4, 9, 8], [0, 0, 0, 0], 0)},
    ]
    bench.new_stream(Config(MIL, [8, 4, 0, 8], [0, 0, 0, 0], 11), 4.0, epochs, symbols=430,
                     sample_gaps=(0, 1, 3, 8))
    await release_core(bench)
    bench.ready_probability = 0.7
    await run_stream(bench, 200000, ram_slots_per_epoch={4: range(8, 16), 5: range(0, 3)})
    dut._log.info("%d records, %d loads, %d room stalls", len(bench.records), bench.loads,
                  bench.room_stalls)


@cocotb.test()
async def tap_count_limits(dut):
    """Tap counts of 0, 1 and 32, windows ending at 36, a pulse set with no taps at all, and an ARTM
    tap count above 16."""
    bench = Bench(dut, 202)
    await bench.start()
    await load_ram(bench, range(16))
    epochs = [
        {"first": 40, "config": Config(TG, [0, 0, 0, 0], [3, 0, 0, 0], 5)},
        {"first": 80, "config": Config(PCMFM, [32, 0, 0, 32], [4, 0, 0, 0], 15)},
        {"first": 130, "config": Config(ARTM, [32, 1, 16, 2], [0, 15, 3, 1], 9)},
        {"first": 180, "config": Config(MIL, [1, 32, 0, 1], [15, 0, 0, 0], 0)},
        {"first": 230, "config": Config(TG, [32, 31, 0, 21], [4, 5, 0, 15], 8)},
    ]
    bench.new_stream(Config(MIL, [1, 1, 0, 1], [0, 0, 0, 0], 2), 4.0, epochs, symbols=290,
                     sample_gaps=(0, 2))
    await release_core(bench)
    await run_stream(bench, 200000)


@cocotb.test()
async def apb_collisions(dut):
    """Back-to-back APB reads and writes while frequent epochs reload the cache, some of them raised
    in the first cycle of a full 64-word load. Writes go to slots no epoch uses, reads anywhere, and
    every access must finish within the bound."""
    bench = Bench(dut, 203)
    await bench.start()
    await load_ram(bench, range(16))
    epochs = []
    for index in range(12):
        mode = [TG, ARTM, MIL][index % 3]
        taps = [16, 16, 16, 16] if mode == ARTM else [12, 12, 0, 12]
        epochs.append({"first": 24 * (index + 1),
                       "config": Config(mode, taps, [0, 1, 2, 3], bench.rng.randint(8, 15),
                                        index & 1)})
    bench.new_stream(Config(MIL, [8, 4, 0, 8], [0] * 4, 10), 4.0, epochs, symbols=330,
                     sample_gaps=(0, 1))
    await release_core(bench)

    load_starts = []

    def background(b):
        busy = int(b.dut.mf_ctrl_load_busy.value)
        if busy and not load_starts or busy and load_starts[-1] < b.cycle - 1 and \
                not b.busy_previous_cycle:
            load_starts.append(b.cycle)
        b.busy_previous_cycle = busy
        # An access raised when the load makes its first read waits for the whole load
        if load_starts and b.cycle - load_starts[-1] in (1, 2, 3) and b.apb_current is None and \
                not b.apb_release:
            b.apb_queue.insert(0, (0, b.rng.randrange(256), 0))
            return
        if len(b.apb_queue) < 2 and len(b.tags) < b.symbols:
            if b.rng.random() < 0.5:
                b.apb_write(16 * b.rng.choice([6, 7]) + b.rng.randrange(16), b.rng.getrandbits(32))
            else:
                b.apb_read(b.rng.randrange(256))

    await run_stream(bench, 300000, background=background)
    collided = sum(1 for wait in bench.apb_waits if wait > 3)
    dut._log.info("%d APB accesses, %d delayed by a load, longest wait %d cycles",
                  len(bench.apb_waits), collided, max(bench.apb_waits))
    assert collided >= 10, "too few accesses met a cache load"
    assert max(bench.apb_waits) >= APB_WAIT_MAX - 2, "no access waited for a whole load"


@cocotb.test()
async def backpressure(dut):
    """Long and random stalls on mf_bm_ready fill the ring until mf_ingress_room holds the meter."""
    bench = Bench(dut, 204)
    await bench.start()
    await load_ram(bench, range(8))
    epochs = [{"first": 150, "config": Config(PCMFM, [30, 0, 0, 30], [6, 0, 0, 4], 14)}]
    bench.new_stream(Config(TG, [12, 12, 0, 12], [12, 10, 0, 12], 13), 4.4, epochs, symbols=400,
                     sample_gaps=(0,))
    await release_core(bench)
    bench.ready_probability = 0.4
    await run_stream(bench, 300000)
    assert bench.room_stalls > 100, "the ring never filled"


@cocotb.test()
async def full_rate_budget(dut):
    """Records at the highest rate of each mode: SOQPSK at 4 samples per symbol with 6-cycle samples
    (24 cycles a symbol) and ARTM at 8 samples per symbol (48 cycles), ready always high. Once the
    backlog of the first cache load has drained, the meter must never wait for room."""
    results = {}
    bench = Bench(dut, 205)
    await bench.start()
    await load_ram(bench, range(16))
    for name, config, samples_per_symbol in (
            ("MIL 8/4/8", Config(MIL, [8, 4, 0, 8], [0] * 4, 12), 4.0),
            ("TG 12/12/12", Config(TG, [12, 12, 0, 12], [12, 10, 0, 12], 12), 4.0),
            ("PCM/FM 22/22", Config(PCMFM, [22, 0, 0, 22], [0, 0, 0, 0], 12), 4.0),
            ("ARTM 16/12/8/16", Config(ARTM, [16, 12, 8, 16], [0] * 4, 12), 8.0)):
        dut.core_rst_n.value = 0
        bench.new_stream(config, samples_per_symbol, symbols=300, sample_gaps=(1,))
        bench.room_stalls = 0
        bench.issue_beats = 0
        bench.settle_records = 100
        await release_core(bench)
        await run_stream(bench, 200000)
        beats = bench.issue_beats / len(bench.records)
        results[name] = beats
        dut._log.info("%s: %.1f issue cycles per record, %d room stalls", name, beats,
                      bench.room_stalls)
        assert bench.room_stalls == 0, f"{name}: the meter waited for room"
    budget = {"MIL 8/4/8": 22, "TG 12/12/12": 22, "PCM/FM 22/22": 22, "ARTM 16/12/8/16": 46}
    for name, beats in results.items():
        assert beats <= budget[name], f"{name} takes {beats} cycles a record"


@cocotb.test()
async def resets_in_traffic(dut):
    """A core reset during a cache load with an APB read waiting, a new stream from the first cycle
    after it, then a block reset with an APB read in the first cycle after it."""
    bench = Bench(dut, 206)
    await bench.start()
    await load_ram(bench, range(16))
    epochs = [{"first": 30, "config": Config(ARTM, [16, 12, 8, 16], [0] * 4, 13)}]
    bench.new_stream(Config(MIL, [8, 4, 0, 8], [0] * 4, 12), 4.0, epochs, symbols=200)
    await release_core(bench)
    state = {"reset_cycle": None}

    def reset_in_load(b):
        if state["reset_cycle"] is None and b.loads == 1 and b.busy_previous and \
                int(b.dut.u_mf_bank.load_received_q.value) >= 10:
            b.apb_read(b.rng.randrange(256))
            b.apb_read(b.rng.randrange(256))
            state["reset_cycle"] = b.cycle

    def reset_due(b):
        return state["reset_cycle"] is not None and b.cycle >= state["reset_cycle"] + 2

    def allow_epochs(b):
        b.plan_ready = bool(b.plan) and b.epoch_open()
        reset_in_load(b)

    await bench.run(100000, done=reset_due, on_cycle=allow_epochs)
    bench.check(prefix=True)
    dut.core_rst_n.value = 0
    bench.new_stream(Config(MIL, [8, 4, 0, 8], [0] * 4, 12), 4.0)
    await bench.run(2000, done=lambda b: b.apb_idle(), active=False)
    assert not int(dut.mf_coef_read_request.value), "the core reset left the load reading"

    # New stream, whose first interpolant comes in the first cycle after the core reset ends, while the
    # start load runs
    bench.new_stream(Config(TG, [12, 12, 0, 12], [12, 10, 0, 12], 12), 4.0, symbols=150)
    bench.booked = 1
    bench.schedule(bench.cycle, 0)
    bench.source_step(False)
    bench.leave_reset()
    await run_stream(bench, 100000)

    # Block reset in traffic, then an APB read in the first cycle after it
    dut.core_rst_n.value = 0
    bench.new_stream(Config(MIL, [8, 4, 0, 8], [0] * 4, 11), 4.0, symbols=400)
    await release_core(bench)
    await bench.run(5000, active=True, done=lambda b: len(b.records) > 20 and b.apb_idle())
    bench.check(prefix=True)
    dut.rst_n.value = 0
    dut.core_rst_n.value = 0
    dut.interp_mf_valid.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    address = bench.rng.randrange(256)
    bench.apb_read(address)
    bench.apb_step()
    await bench.run(200, done=lambda b: b.apb_idle(), active=False)
    assert bench.apb_waits[-1] <= 3, f"first access after reset took {bench.apb_waits[-1]} cycles"
    assert bench.apb_errors == 0


@cocotb.test()
async def hold_during_loads(dut):
    """Random HOLD periods, some of them written while a cache load runs. The core clock stops only
    after the load has captured its last word, and every record still matches."""
    bench = Bench(dut, 207)
    await bench.start()
    await load_ram(bench, range(16))
    epochs = [{"first": 20 * (index + 1),
               "config": Config([TG, ARTM, MIL][index % 3],
                                [16, 16, 16, 16] if index % 3 == 1 else [8, 4, 0, 8], [0, 1, 2, 3],
                                10, index & 1)} for index in range(9)]
    bench.new_stream(Config(MIL, [8, 4, 0, 8], [0] * 4, 10), 4.0, epochs, symbols=210,
                     sample_gaps=(0, 1, 2))
    await release_core(bench)
    state = {"left": 0, "in_load": 0}

    def random_hold(b):
        busy = int(b.dut.mf_ctrl_load_busy.value)
        if state["left"]:
            state["left"] -= 1
            state["in_load"] += busy
        elif b.rng.random() < (0.2 if busy else 0.01):
            state["left"] = b.rng.randint(1, 120)
        b.hold = state["left"] > 0

    await run_stream(bench, 300000, background=random_hold)
    dut._log.info("%d hold cycles, %d of them while a load ran", bench.hold_cycles,
                  state["in_load"])
    assert state["in_load"] > 50, "no HOLD met a running load"


@cocotb.test()
async def frozen_load_keeps_apb_bound(dut):
    """The core clock stopped in mid-load against the rules: the load side keeps requesting, yet every
    APB access still ends within the bound. Putting the core in reset clears it."""
    bench = Bench(dut, 208)
    await bench.start()
    await load_ram(bench, range(16))
    epochs = [{"first": 10, "config": Config(ARTM, [16, 16, 16, 16], [0] * 4, 12)}]
    bench.new_stream(Config(MIL, [8, 4, 0, 8], [0] * 4, 12), 4.0, epochs, symbols=60)
    await release_core(bench)

    def mid_load(b):
        b.plan_ready = bool(b.plan) and b.epoch_open()
        return b.loads == 1 and b.busy_previous and int(b.dut.u_mf_bank.load_received_q.value) >= 20

    await bench.run(50000, done=mid_load)
    bench.check(prefix=True)
    dut.core_clock_ignore_busy.value = 1
    bench.hold = True
    bench.apb_waits = []
    for _ in range(40):
        bench.apb_read(bench.rng.randrange(256))
    await bench.run(20000, done=lambda b: b.apb_idle())
    assert int(dut.mf_coef_read_request.value), "the load side should still be requesting"
    dut._log.info("%d APB reads against a frozen load, longest wait %d cycles",
                  len(bench.apb_waits), max(bench.apb_waits))
    assert max(bench.apb_waits) > 60 and bench.apb_errors == 0

    dut.core_rst_n.value = 0
    bench.hold = False
    dut.core_clock_ignore_busy.value = 0
    bench.new_stream(Config(TG, [12, 12, 0, 12], [12, 10, 0, 12], 12), 4.0, symbols=80)
    target = bench.cycle + 10
    await bench.run(20, active=False, done=lambda b: b.cycle >= target)
    await release_core(bench)
    await run_stream(bench, 100000)


@cocotb.test()
async def writes_after_epoch_start(dut):
    """Coefficient words rewritten after an epoch has started reach only the next epoch. Slot 0 is
    rewritten after the core leaves reset and before the first interpolant, slots 1 and 2 after the
    take of epoch 1 while a stalled sink keeps its first symbol away from the head of the queue. The
    first write of each group reaches the RAM port in the first cycle that a write issued after the start
    can, which is also the first cycle of the load."""
    bench = Bench(dut, 209)
    await bench.start()
    await load_ram(bench, range(3))
    epochs = [{"first": 30, "config": Config(MIL, [8, 4, 0, 8], [0] * 4, 12)},
              {"first": 70, "config": Config(MIL, [8, 4, 0, 8], [0] * 4, 10)}]
    bench.new_stream(Config(MIL, [8, 4, 0, 8], [0] * 4, 11), 4.0, epochs, symbols=110)
    await release_core(bench)
    random_coefficients(bench, [0])
    await bench.run(2000, active=False, done=lambda b: b.apb_idle())
    assert bench.snapshots[0][:16] != bench.ram[:16]

    first = epochs[0]["first"]
    state = {"stalled": False, "written": False, "records_at_writes": None}

    def stall_and_rewrite(b):
        if not state["stalled"] and len(b.tags) >= first - 4:
            state["stalled"] = True
            b.ready_stall = 600
        if not state["written"] and len(b.epochs) == 2 and b.cycle >= b.take_cycle + 2:
            state["written"] = True
            random_coefficients(b, [1, 2])
        if state["written"] and state["records_at_writes"] is None and b.apb_idle():
            state["records_at_writes"] = len(b.records)

    await run_stream(bench, 100000, background=stall_and_rewrite)
    # The symbol of the take leaves the queue only after the record three before it has been taken
    assert state["records_at_writes"] <= first - 3, \
        f"the writes ended after record {state['records_at_writes']}, too late for the case"
    assert bench.snapshots[1][16:48] != bench.snapshots[2][16:48]
    dut._log.info("epochs at symbols %s, writes done with %d records out",
                  [epoch["first"] for epoch in bench.epochs], state["records_at_writes"])


# Pytest entry points

TESTCASES = [
    "every_mode",
    "tap_count_limits",
    "apb_collisions",
    "backpressure",
    "full_rate_budget",
    "resets_in_traffic",
    "hold_during_loads",
    "frozen_load_keeps_apb_bound",
    "writes_after_epoch_start",
]


@pytest.fixture(scope="module")
def mf_bank_build():
    build_dir = BUILD_ROOT / "test_mf_bank"
    simulator = cw_runner.build("cw_mf_bank_tb", build_dir, file_lists=["rtl/cw_mf_bank.f"],
                                sources=[HARNESS])
    return simulator, build_dir


@pytest.mark.parametrize("testcase", TESTCASES)
def test_mf_bank(mf_bank_build, testcase):
    simulator, build_dir = mf_bank_build
    cw_runner.run(simulator, "cw_mf_bank_tb", Path(__file__).stem, testcase,
                  2000 + TESTCASES.index(testcase), build_dir,
                  results_xml=build_dir / f"results_{testcase}.xml")
