"""Per-queue counters, watermarks and the pause-storm watchdog in the reference model."""
from bisect import bisect_right
from collections import Counter
from dataclasses import replace

from . import regs
from .hooks import CycleHooks, DirectApb
from .model import BEFORE_STORM, ECN_DROP, ECN_MARK, LOSSLESS_DROP, WRONG_LANE
from .params import MAX_PKT_BYTES, NUM_CLASSES, NUM_GROUPS, NUM_PORTS, NUM_QUEUES, Event, queue_of
from .regs import (CNT_WD_DROP, INT_STORM, QUEUE_COUNTER_NAMES, WD_MAX, WD_RESTORE, WD_STATUS_HI, WD_STATUS_LO,
                   WD_TIMEOUT, g_watermark, q_watermark, queue_counter)
from .scoreboard import ScoreboardError

# Counter index in a queue's slot
(Q_ENQ_PKTS, Q_ENQ_BYTES, Q_MARK_PKTS, Q_MARK_BYTES, Q_DROP_BYTES, Q_DROP_THRESHOLD, Q_DROP_LOSSLESS,
 Q_DROP_STREAM, Q_DROP_PORT_DOWN, Q_DROP_AGED, Q_DROP_STORM) = range(11)
NUM_QUEUE_COUNTERS = len(QUEUE_COUNTER_NAMES)
QUEUE_COUNTER_MASK = (1 << 48) - 1
# Offsets +0x58 to +0x7C of a counter slot
QUEUE_COUNTER_UNMAPPED = tuple(range(0x58, 0x80, 4))

# A read whose setup phase is four cycles after a first beat was accepted counts its packet
EVENT_LAG = 4
# Wait states of a low word read; a high word read takes none
LOW_WAIT_STATES = 3
# A counter that counts up to this is read with a zero high half
LOW_WORD = 1 << 32


def wd_bit(port, tc):
    return port * NUM_CLASSES + tc


def mask_ports(mask):
    return [port for port in range(NUM_PORTS) if (mask >> port) & 1]


# Counter of each drop outcome on a queue whose port is up and not in a storm
WD_DROP = "WD_DROP"
CAUSE = {
    Event.THRESHOLD: Q_DROP_THRESHOLD,
    ECN_DROP: Q_DROP_THRESHOLD,
    Event.MCAST: Q_DROP_THRESHOLD,
    LOSSLESS_DROP: Q_DROP_LOSSLESS,
    Event.BAD_LEN: Q_DROP_STREAM,
    Event.DISCARD: Q_DROP_STREAM,
    WRONG_LANE: Q_DROP_STREAM,
    Event.PORT_DOWN: Q_DROP_PORT_DOWN,
    WD_DROP: Q_DROP_STORM,
}


class QueueCounters:
    """Eleven counters per queue, the watchdog drop counter and the storm state, kept by
    wrapping the model's beats, decisions, admissions, failures and resolutions.

    Install after any replacement of the model (multicast) and before the first packet.
    Removals that the ports do not show are counted when the test reports them: aging
    through count_aging(), a storm drain through storm_begins(), and the drain of a port
    when the environment takes it down. Packets already scheduled toward that port are not
    counted, and only Q_PACKETS tells them apart, so a port is taken down right after a
    quiet point with nothing picked since (its classes paused or its credits used up).
    """

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.reset()
        self._install()

    def reset(self):
        """Counters after a reset of the block."""
        self.counts = [[0] * NUM_QUEUE_COUNTERS for _ in range(NUM_QUEUES)]
        self.history = [[([-1], [0]) for _ in range(NUM_QUEUE_COUNTERS)] for _ in range(NUM_QUEUES)]
        self.wd_drops = 0
        self.bad_lengths_up = 0
        self.bad_lengths_down = 0
        self.wrong_lanes_up = 0
        self.wrong_lanes_down = 0
        self.port_drained = 0
        self.storm_flushed = 0
        self.storm = set()
        self.first = None
        self.shadow = {WD_TIMEOUT: 0, WD_RESTORE: 0}

    # Counting

    def add(self, queue, index, amount):
        value = (self.counts[queue][index] + amount) & QUEUE_COUNTER_MASK
        self.counts[queue][index] = value
        cycles, values = self.history[queue][index]
        cycle = self.env.cycle
        if cycles[-1] == cycle:
            values[-1] = value
        else:
            cycles.append(cycle)
            values.append(value)

    def drop(self, queue, cause, length):
        self.add(queue, cause, 1)
        self.add(queue, Q_DROP_BYTES, length)

    def _admitted(self, queues, length, sign=1):
        for queue in queues:
            self.add(queue, Q_ENQ_PKTS, sign)
            self.add(queue, Q_ENQ_BYTES, sign * length)

    def _marked(self, queue, length):
        self.add(queue, Q_MARK_PKTS, 1)
        self.add(queue, Q_MARK_BYTES, length)

    def value_at(self, queue, index, cycle):
        """The model's count after every event of beats accepted up to a cycle."""
        cycles, values = self.history[queue][index]
        return values[bisect_right(cycles, cycle) - 1]

    # Decisions

    def _storm_ports(self, beat):
        """Ports of the mask that are up and whose queue is in a storm, for a packet that
        reaches the storm rule."""
        if (not self.storm or beat.length == 0 or beat.length > MAX_PKT_BYTES or not beat.port_mask
                or beat.discard):
            return []
        config = self.model.config
        return [port for port in mask_ports(beat.port_mask)
                if config.port_up(port) and queue_of(port, beat.tc) in self.storm]

    def _without_storm_ports(self, beat):
        """A multicast mask loses its ports in a storm before the threshold rules. A mask
        whose ports up are all in a storm is left whole and dropped by the storm rule."""
        storm_ports = self._storm_ports(beat)
        if not storm_ports or len(mask_ports(beat.port_mask)) < 2:
            return beat
        config = self.model.config
        up = [port for port in mask_ports(beat.port_mask) if config.port_up(port)]
        if len(storm_ports) == len(up):
            return beat
        mask = beat.port_mask
        for port in storm_ports:
            mask &= ~(1 << port)
        return replace(beat, port_mask=mask)

    def _port_cause(self, port, queue, decision):
        if not self.model.config.port_up(port):
            return Q_DROP_PORT_DOWN
        if decision in (Event.BAD_LEN, Event.DISCARD, WRONG_LANE):
            return Q_DROP_STREAM
        if queue in self.storm:
            return Q_DROP_STORM
        if decision == Event.ADMIT:
            # A replica dropped by its queue check
            return Q_DROP_THRESHOLD
        return CAUSE[decision]

    def _kept(self, beat):
        """Queues an admitted packet went to, from the model's verdict."""
        verdict = getattr(self.model, "mverdict", None)
        if verdict is not None:
            return set(verdict.queues)
        return {queue_of(beat.port_mask.bit_length() - 1, beat.tc)}

    def _decided(self, first, beat, decision):
        """Every queue of the packet's mask counts a drop under one cause, except the ones
        it was admitted to."""
        if decision == Event.EMPTY_MASK:
            return
        kept = self._kept(beat) if decision == Event.ADMIT else set()
        config = self.model.config
        for port in mask_ports(first.port_mask):
            queue = queue_of(port, first.tc)
            if queue in kept:
                continue
            if decision == Event.BAD_LEN:
                if config.port_up(port):
                    self.bad_lengths_up += 1
                else:
                    self.bad_lengths_down += 1
            if decision == WRONG_LANE:
                if config.port_up(port):
                    self.wrong_lanes_up += 1
                else:
                    self.wrong_lanes_down += 1
            self.drop(queue, self._port_cause(port, queue, decision), first.length)

    # Hooks into the model

    def _install(self):
        model = self.model
        on_beat = model.on_beat
        decide = model.decide
        admit = model._admit
        fail = model._fail
        resolve_mark = model.resolve_mark
        resolve_drop = model.resolve_drop
        port_down = model.port_down
        lane_check = model.lane_check

        def beating(beat, serial=None, **lane_and_cycle):
            if beat.sop:
                self.first = beat
                model.first_mask = beat.port_mask
                beat = self._without_storm_ports(beat)
            return on_beat(beat, serial, **lane_and_cycle)

        def lane_checking(beat):
            decision = lane_check(beat)
            if decision is not None:
                first = self.first if self.first is not None else beat
                self.first = None
                self._decided(first, beat, decision)
            return decision

        def deciding(beat):
            first = self.first if self.first is not None else beat
            self.first = None
            storm_ports = self._storm_ports(first)
            config = model.config
            up = [port for port in mask_ports(first.port_mask) if config.port_up(port)]
            if storm_ports and len(storm_ports) == len(up):
                decision = WD_DROP
            else:
                decision = decide(beat)
            if storm_ports and decision not in BEFORE_STORM:
                self.wd_drops += 1
            self._decided(first, beat, decision)
            return decision

        def admitting(beat):
            packet = admit(beat)
            self._admitted(getattr(packet, "queues", None) or [packet.queue], packet.length)
            if getattr(packet, "ce", 0) == 1:
                self._marked(packet.queue, packet.length)
            return packet

        def failing(open_packet):
            packet = open_packet.packet
            queues = list(getattr(packet, "queues", None) or [packet.queue])
            fail(open_packet)
            for queue in queues:
                self.drop(queue, Q_DROP_STREAM, packet.length)

        def marking(packet, marked):
            resolve_mark(packet, marked)
            if marked:
                self._marked(packet.queue, packet.length)

        def dropping(packet, dropped):
            kind = packet.pending_drop
            resolve_drop(packet, dropped)
            if dropped and kind is not None:
                self._admitted([packet.queue], packet.length, -1)
                self.drop(packet.queue, CAUSE[kind], packet.length)

        def going_down(port):
            # Packets not yet scheduled are removed by the port's drain
            for tc in range(NUM_CLASSES):
                queue = queue_of(port, tc)
                for packet in model.pending[queue]:
                    if not packet.popped:
                        self.port_drained += 1
                        self.drop(queue, Q_DROP_PORT_DOWN, packet.length)
            port_down(port)

        model.on_beat = beating
        model.lane_check = lane_checking
        model.decide = deciding
        model._admit = admitting
        model._fail = failing
        model.resolve_mark = marking
        model.resolve_drop = dropping
        model.port_down = going_down

        resolve = getattr(model, "resolve", None)
        if resolve is not None:
            def resolving(packet, dropped, *args, **kwargs):
                doubtful = packet.maybe_dropped
                before = Counter(model.events)
                resolve(packet, dropped, *args, **kwargs)
                if doubtful and dropped:
                    # The event the multicast model settled on gives the cause
                    kind = next((kind for kind in (LOSSLESS_DROP, Event.MCAST, Event.THRESHOLD)
                                 if model.events[kind] > before[kind]), Event.MCAST)
                    self._admitted(packet.queues, packet.length, -1)
                    for queue in packet.queues:
                        self.drop(queue, CAUSE[kind], packet.length)

            model.resolve = resolving

    def count_aging(self, aged_heads):
        """Every packet an AgedHeads finds removed counts as aged."""
        remove = aged_heads.remove

        def removing(packet, cycle):
            remove(packet, cycle)
            self.drop(packet.queue, Q_DROP_AGED, packet.length)

        aged_heads.remove = removing

    # Watchdog

    def write_allowed(self, addr, value):
        return addr in self.shadow and 0 <= value <= WD_MAX

    async def wd_write(self, addr, value):
        """A watchdog setting into its shadow copy; out of range is refused."""
        allowed = self.write_allowed(addr, value)
        await self.env.apb.write_expect(addr, value, not allowed)
        if allowed:
            self.shadow[addr] = value

    def storm_begins(self, queue):
        """The class is in storm: every packet of the queue not yet scheduled is removed
        and counted, and later arrivals are dropped."""
        self.storm.add(queue)
        self.model.status |= INT_STORM
        for packet in self.model.pending[queue]:
            if not packet.popped:
                self.storm_flushed += 1
                self.drop(queue, Q_DROP_STORM, packet.length)

    def storm_ends(self, queue):
        self.storm.discard(queue)

    def wd_status(self):
        mask = 0
        for queue in self.storm:
            mask |= 1 << queue
        return mask

    # Checks over APB

    async def read(self, queue, index):
        """Low word, then the high word the low read latched."""
        apb = self.env.apb
        low_addr, high_addr = queue_counter(queue, index)
        low = await apb.read_ok(low_addr)
        high = await apb.read_ok(high_addr)
        return high << 32 | low

    async def check(self, problems, queues=range(NUM_QUEUES), skip=()):
        """Every counter of the queues, CNT_WD_DROP and WD_STATUS against the model.
        skip holds (queue, index) pairs that the model cannot tell yet."""
        for queue in queues:
            seen = [await self.read(queue, index) for index in range(NUM_QUEUE_COUNTERS)]
            expected = self.counts[queue]
            wrong = [index for index in range(NUM_QUEUE_COUNTERS)
                     if seen[index] != expected[index] and (queue, index) not in skip]
            if wrong:
                problems.append(f"queue {queue}: " + ", ".join(
                    f"{QUEUE_COUNTER_NAMES[index]} {seen[index]} (expected {expected[index]})" for index in wrong))
        apb = self.env.apb
        wd_drops = await apb.read_ok(regs.counter(CNT_WD_DROP))
        if wd_drops != self.wd_drops:
            problems.append(f"CNT_WD_DROP: read {wd_drops}, expected {self.wd_drops}")
        status = await apb.read_ok(WD_STATUS_LO) | (await apb.read_ok(WD_STATUS_HI) << 32)
        if status != self.wd_status():
            problems.append(f"WD_STATUS: read 0x{status:016x}, expected 0x{self.wd_status():016x}")

    async def check_all(self, what, queues=range(NUM_QUEUES), skip=()):
        problems = []
        await self.check(problems, queues, skip)
        if problems:
            raise ScoreboardError(f"{what}, cycle {self.env.cycle}:\n  " + "\n  ".join(problems))

    def cross_check(self):
        """For unicast traffic, the sums over the queues against the model's event counts."""
        events = self.model.events
        totals = self.totals()
        expected = {
            Q_ENQ_PKTS: events[Event.ADMIT],
            Q_MARK_PKTS: events[ECN_MARK],
            Q_DROP_THRESHOLD: events[Event.THRESHOLD] + events[ECN_DROP],
            Q_DROP_LOSSLESS: events[LOSSLESS_DROP],
            Q_DROP_STREAM: (events[Event.DISCARD] + self.bad_lengths_up + self.wrong_lanes_up + events[Event.CELL_COUNT]
                            + events[Event.SOP_INSIDE]),
            Q_DROP_PORT_DOWN: (events[Event.PORT_DOWN] + self.bad_lengths_down + self.wrong_lanes_down
                               + self.port_drained),
            Q_DROP_AGED: self.model.aged,
            Q_DROP_STORM: self.wd_drops + self.storm_flushed,
        }
        return [f"model: {QUEUE_COUNTER_NAMES[index]} sums to {totals[index]} over the queues, the "
                f"events give {value}" for index, value in expected.items() if totals[index] != value]

    def totals(self):
        return [sum(self.counts[queue][index] for queue in range(NUM_QUEUES))
                for index in range(NUM_QUEUE_COUNTERS)]


class Watermarks:
    """Highest count since the last read, per queue (reserved plus shared) and per group
    (reserved, shared and headroom).

    The test calls note() at the end of every stretch in which the counts of the watched
    queues and groups only rose or only fell, where the model's counts are exact. A read
    returns the mark and sets it to the count of that moment.
    """

    def __init__(self, env):
        self.env = env
        self.queue_mark = [0] * NUM_QUEUES
        self.group_mark = [0] * NUM_GROUPS

    def queue_count(self, queue):
        return sum(self.env.model.queue_counts(queue))

    def group_count(self, group):
        return sum(self.env.model.group_counts(group))

    def note(self):
        for queue in range(NUM_QUEUES):
            self.queue_mark[queue] = max(self.queue_mark[queue], self.queue_count(queue))
        for group in range(NUM_GROUPS):
            self.group_mark[group] = max(self.group_mark[group], self.group_count(group))

    async def check(self, problems, queues=(), groups=()):
        """Reads the marks, which sets each to its count now."""
        self.note()
        apb = self.env.apb
        for queue in queues:
            seen = await apb.read_ok(q_watermark(queue))
            if seen != self.queue_mark[queue]:
                problems.append(f"Q_WATERMARK{queue}: read {seen}, expected {self.queue_mark[queue]}")
            self.queue_mark[queue] = self.queue_count(queue)
        for group in groups:
            seen = await apb.read_ok(g_watermark(group))
            if seen != self.group_mark[group]:
                problems.append(f"G_WATERMARK{group}: read {seen}, expected {self.group_mark[group]}")
            self.group_mark[group] = self.group_count(group)


class DirectReads:
    """APB reads whose setup phase is known, for reads that race the traffic."""

    def __init__(self, env, hooks=None):
        self.env = env
        self.hooks = hooks or CycleHooks(env)
        self.direct = DirectApb(env, self.hooks)
        self.stalls = []
        self.hooks.samplers.append(self._sample)

    def _sample(self, cycle):
        if self.env.ingress.current is not None and not int(self.env.dut.enq_ready.value):
            self.stalls.append(cycle)
        return False

    def stalled(self, first, last):
        """Cycles in which a beat waited on enq_ready low."""
        return sum(1 for cycle in self.stalls[-64:] if first <= cycle <= last)

    async def transfer(self, addr, data=None):
        """One transfer, its setup phase as soon as the bus is free."""
        env = self.env
        await env.wait_until(lambda: not self.direct.busy(), 64, "direct APB idle")
        self.direct.start(addr, data)
        await env.wait_until(lambda: self.direct.result is not None, 64, f"APB transfer to 0x{addr:04x}")
        return self.direct.result

    async def transfer_at(self, addr, cycle, data=None):
        """One transfer whose setup phase is exactly in a cycle still ahead."""
        env = self.env
        await env.wait_until(lambda: not self.direct.busy(), 64, "direct APB idle")
        if cycle <= env.cycle:
            raise ScoreboardError(f"transfer to 0x{addr:04x} planned for cycle {cycle}, already cycle {env.cycle}")

        def launch(now):
            if now < cycle:
                return False
            self.direct.start(addr, data, cycle=now)
            return True

        self.hooks.drivers.append(launch)
        await env.wait_until(lambda: self.direct.result is not None and self.direct.result["setup"] >= cycle,
                             cycle - env.cycle + 64, f"APB transfer to 0x{addr:04x} in cycle {cycle}")
        return self.direct.result

    async def racing(self, counters, queue, index, problems):
        """Low word within the counts before and after its setup phase, and the latched
        high half after it. Returns the value read."""
        low_addr, high_addr = queue_counter(queue, index)
        low = await self.transfer(low_addr)
        high = await self.transfer(high_addr)
        name = f"{QUEUE_COUNTER_NAMES[index]}{queue}"
        if low["error"] or high["error"]:
            problems.append(f"{name}: pslverr on a read")
            return None
        if (low["wait_states"], high["wait_states"]) != (LOW_WAIT_STATES, 0):
            problems.append(f"{name}: {low['wait_states']} and {high['wait_states']} wait states for the low "
                            f"and high word, expected {LOW_WAIT_STATES} and 0")
        # A stall of admission delays the count by as many cycles
        setup = low["setup"]
        lag = EVENT_LAG + self.stalled(setup - 4 * EVENT_LAG, setup)
        lowest, highest = counters.value_at(queue, index, setup - lag), counters.value_at(queue, index, setup)
        value = high["data"] << 32 | low["data"]
        if not lowest <= value <= highest:
            problems.append(f"{name} read with setup in cycle {low['setup']}: {value}, expected "
                            f"{lowest} to {highest}")
        if highest < LOW_WORD and high["data"]:
            problems.append(f"{name}: high word 0x{high['data']:x} after a low word below 2^32")
        return value
