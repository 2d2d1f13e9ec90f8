"""Probes of the ingress meter and the survivor memory of one channel: the cycle margin of each loop event
against the release of its sample, the cycles in which the survivor memory refuses the ACS, and how far a new
trellis runs ahead of the closed one."""

from collections import deque

from bench import FOREVER

# doc/numerics.rst, "Feedback timing": the correction must be queued 12 cycles before its sample can go, for
# 99 % of the symbols
MARGIN_CYCLES = 12
MARGIN_SHARE = 0.99

SYMBOL_COUNT_SHIFT = 17
SYMBOL_COUNT_MASK = 0xFFFF

# Count fields of the pass tag (above parity, epoch and flush) and of a traced symbol (above state, decision,
# margin, locked, trellis_first and mode)
TAG_COUNT_SHIFT = 3
TRACED_COUNT_SHIFT = 16

# doc/architecture.rst, "Memories": a pass of the new trellis waits once its symbol count is this far past the
# oldest symbol of the closed trellis still to be handed out
SURVIVOR_LEAD_LIMIT = 64


def channel_scope(dut, channel):
    return dut.g_channel[channel].u_channel


class MeterMargin:
    """Takes the edge at which each loop event enters the meter's queue and the edge at which the meter
    releases the sample that carries it. Events are queued and taken in order, and an event passed over where
    the loop delay shrinks leaves the queue without a release."""

    def __init__(self, dut, channel):
        ingress = channel_scope(dut, channel).u_ingress
        self.push = ingress.loops_ingress_valid
        self.release = ingress.meter_release
        self.attach = ingress.meter_attach
        self.drop = ingress.meter_drop
        self.queued = deque()
        self.margins = []
        self.dropped = 0

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        # A pop and a push in one cycle: the popped event is the older one, or the pushed one on an empty queue
        if int(self.push.value):
            self.queued.append(snapshot.edge)
        if int(self.release.value) and int(self.attach.value):
            if not self.queued:
                raise AssertionError(f"meter attached an event at edge {snapshot.edge} with none queued")
            self.margins.append(snapshot.edge - self.queued.popleft())
        elif int(self.drop.value):
            if not self.queued:
                raise AssertionError(f"meter dropped an event at edge {snapshot.edge} with none queued")
            self.queued.popleft()
            self.dropped += 1

    def quiet_edges(self, bench):
        return 0

    def skip(self, edges):
        raise AssertionError("the meter probe cannot follow skipped edges")

    def short(self):
        return [margin for margin in self.margins if margin < MARGIN_CYCLES]

    def summary(self):
        if not self.margins:
            return "no event attached"
        ordered = sorted(self.margins)
        return (f"{len(ordered)} events attached, {len(self.short())} below {MARGIN_CYCLES} cycles, least "
                f"{ordered[0]}, 1st percentile {ordered[len(ordered) // 100]}, median {ordered[len(ordered) // 2]}"
                f" cycles, {self.dropped} dropped")

    def check(self, label=""):
        """The rule of "Feedback timing" over every attached event."""
        if not self.margins:
            raise AssertionError(f"{label}no loop event reached the meter")
        share = 1.0 - len(self.short()) / len(self.margins)
        if share < MARGIN_SHARE:
            raise AssertionError(f"{label}only {share:.2%} of the loop events were queued {MARGIN_CYCLES} cycles "
                                 f"before their sample could go, the rule asks for {MARGIN_SHARE:.0%}: "
                                 f"{self.summary()}")
        return share


class SurvivorHolds:
    """Counts the cycles in which the ACS offers a symbol that the survivor memory refuses, for a flush (the
    closed trellis is still traced out) and for room (a pass of the new trellis would overwrite a word of the
    closed one)."""

    def __init__(self, dut, channel):
        scope = channel_scope(dut, channel)
        self.valid = scope.acs_surv_start_valid
        self.tag = scope.acs_surv_start_tag
        survivor = scope.u_survivor
        self.ready = survivor.surv_acs_start_ready
        self.room = survivor.room
        self.flush_cycles = 0
        self.room_cycles = 0
        self.flush_edges = []
        self.room_edges = []

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        if not int(self.valid.value) or int(self.ready.value):
            return
        if not int(self.room.value):
            self.room_cycles += 1
            self.room_edges.append(snapshot.edge)
        elif int(self.tag.value) & 1:
            self.flush_cycles += 1
            self.flush_edges.append(snapshot.edge)

    def quiet_edges(self, bench):
        return 0

    def skip(self, edges):
        raise AssertionError("the survivor probe cannot follow skipped edges")

    @staticmethod
    def spans(edges):
        """(first edge, cycles) of every run of consecutive edges."""
        runs = []
        for edge in edges:
            if runs and edge == runs[-1][1] + 1:
                runs[-1][1] = edge
            else:
                runs.append([edge, edge])
        return [(first, last - first + 1) for first, last in runs]

    def longest_flush_wait(self):
        """Cycles of the longest wait of a flush. Every flush waits one cycle, in which the old trellis
        closes, so only a longer wait is a hold for the trellis closed before."""
        return max([cycles for _, cycles in self.spans(self.flush_edges)], default=0)

    def summary(self):
        return (f"survivor refused the ACS for {self.flush_cycles} cycles on a flush "
                f"{self.spans(self.flush_edges)[:6]} and {self.room_cycles} for room {self.spans(self.room_edges)[:6]} "
                f"(first edge, cycles)")


class SurvivorLead:
    """For every pass that starts while a closed trellis still has symbols to hand out, how far its symbol
    count is past the oldest of them. A pass is taken before a hand-out of the same edge, because the survivor
    memory decides on its room from the state before that edge. Symbol counts are compared without their
    wrap, so runs must stay below 65,536 symbols."""

    def __init__(self, dut, channel):
        scope = channel_scope(dut, channel)
        self.valid = scope.acs_surv_start_valid
        self.tag = scope.acs_surv_start_tag
        self.ready = scope.u_survivor.surv_acs_start_ready
        self.out_valid = scope.surv_bitout_valid
        self.out_ready = scope.surv_bitout_ready
        self.out_symbol = scope.surv_bitout_symbol
        self.waiting = set()
        self.trellis_start = None
        self.leads = []
        self.handed_out = {}

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        if int(self.valid.value) and int(self.ready.value):
            tag = int(self.tag.value)
            count = (tag >> TAG_COUNT_SHIFT) & SYMBOL_COUNT_MASK
            if tag & 1:
                self.trellis_start = count
            closed = [symbol for symbol in self.waiting
                      if self.trellis_start is not None and symbol < self.trellis_start]
            if closed:
                self.leads.append((snapshot.edge, count, min(closed)))
            self.waiting.add(count)
        if int(self.out_valid.value) and int(self.out_ready.value):
            count = (int(self.out_symbol.value) >> TRACED_COUNT_SHIFT) & SYMBOL_COUNT_MASK
            self.waiting.discard(count)
            self.handed_out[count] = snapshot.edge

    def quiet_edges(self, bench):
        return 0

    def skip(self, edges):
        raise AssertionError("the survivor lead probe cannot follow skipped edges")

    def closest(self):
        """(edge, symbol, oldest symbol still to be handed out) of the pass with the largest lead."""
        return max(self.leads, key=lambda lead: lead[1] - lead[2], default=None)

    def summary(self):
        closest = self.closest()
        if closest is None:
            return "no pass started beside a closed trellis"
        edge, symbol, oldest = closest
        later = [lead for lead in self.leads if lead[0] > edge]
        following = f", the next pass at edge {later[0][0]} (symbol {later[0][1]})" if later else ""
        return (f"{len(self.leads)} passes beside a closed trellis, the closest symbol {symbol} at edge {edge}, "
                f"{symbol - oldest} past symbol {oldest}, which was handed out at edge "
                f"{self.handed_out.get(oldest)}{following}")


class SymbolWatch:
    """The count of the latest symbol strobe of the interpolator."""

    def __init__(self, dut, channel):
        scope = channel_scope(dut, channel)
        self.valid = scope.interp_ingress_symbol_valid
        self.report = scope.interp_ingress_symbol
        self.count = None
        self.edge = None

    def drive(self, bench):
        pass

    def sample(self, bench, snapshot):
        if int(self.valid.value):
            self.count = (int(self.report.value) >> SYMBOL_COUNT_SHIFT) & SYMBOL_COUNT_MASK
            self.edge = snapshot.edge

    def quiet_edges(self, bench):
        return FOREVER

    def skip(self, edges):
        pass
