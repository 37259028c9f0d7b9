"""Multicast part of the reference model, its checks at quiet points, and multicast traffic."""
from collections import Counter, deque
from dataclasses import dataclass, field, replace

from . import regs
from .model import LOSSLESS_DROP, ModelError, Packet, RefModel, alpha_limit
from .egress import FRAME_OVERHEAD_BYTES
from .env import LtmEnv
from .params import (MAX_PKT_BYTES, NUM_PORTS, Event, Tag, cells_of_len, group_of,
                     line_rate_bytes_per_cycle, queue_of)
from .scoreboard import ScoreboardError
from .sources import CATCH_UP, PacedSource

# Cycles the replicator may take past the unicast append slot of a packet's last beat before
# its first replica is appended. Only used to decide when a FIFO entry is certainly free again.
REPLICATOR_SLACK = 16

# Cycles after a packet's last release before its replica ids are taken as returned
ID_RETURN_SLACK = 16

# Admission's append comes this many cycles after the beat is accepted
APPEND_LATENCY = 4


def port_list(mask):
    return [port for port in range(NUM_PORTS) if (mask >> port) & 1]


def num_replicas(num_cells):
    """Replica descriptors of the build: 4,096 with 16,384 cells, 512 with 2,048."""
    return num_cells // 4


@dataclass
class McastPacket:
    """An admitted packet of R >= 2 replicas, charged once to its group and once per queue."""
    pid: int
    src_port: int
    pri: int
    tc: int
    length: int
    queues: list
    lossless: bool
    headroom: bool
    decision_cycle: int
    cells: list = field(default_factory=list)
    replicas: list = field(default_factory=list)
    serial: int = None
    eop_cycle: int = None
    # Admission may have dropped it for lack of ids or of a FIFO entry
    maybe_dropped: bool = False
    releases: list = field(default_factory=list)
    at_egress: list = field(default_factory=list)
    pending_drop: str = None
    ecn_pending: tuple = None
    dropped: bool = False

    @property
    def ncells(self):
        return cells_of_len(self.length)

    @property
    def rcount(self):
        return len(self.queues)

    @property
    def group(self):
        return group_of(self.src_port, self.pri)

    @property
    def ports(self):
        return [queue // 8 for queue in self.queues]

    @property
    def queue(self):
        return self.queues[0]

    @property
    def port(self):
        return self.queues[0] // 8

    def tag(self, index=0):
        return Tag(mcast=1, rcount_m1=self.rcount - 1, src_port=self.src_port, pri=self.pri, resv=0)


class Replica:
    """One replica in its queue. It leaves like a unicast packet of its packet's cells."""

    def __init__(self, packet, queue):
        self.packet = packet
        self.queue = queue
        self.emitted = 0
        self.popped = False
        self.flushed = False
        # Cells of this replica released inside the block (flush, port down)
        self.released_inside = set()
        self.ce = 0
        self.pending_drop = None
        self.ecn_pending = None
        self.pid = (packet.pid, queue)

    @property
    def cells(self):
        return self.packet.cells

    @property
    def length(self):
        return self.packet.length

    @property
    def ncells(self):
        return self.packet.ncells

    @property
    def serial(self):
        return self.packet.serial

    @property
    def port(self):
        return self.queue // 8

    @property
    def tc(self):
        return self.queue % 8

    @property
    def group(self):
        return self.packet.group

    @property
    def src_port(self):
        return self.packet.src_port

    @property
    def pri(self):
        return self.packet.pri

    @property
    def resv_cells(self):
        return 0

    def tag(self, index):
        return self.packet.tag(index)

    def unsent(self):
        """Indices of cells this replica still holds inside the block."""
        return [index for index in range(self.emitted, self.ncells) if index not in self.released_inside]


@dataclass
class McastVerdict:
    decision: object
    queues: list = field(default_factory=list)
    lossless: bool = False
    headroom: bool = False
    maybe_dropped: bool = False


class McastModel(RefModel):
    """The reference model with the multicast rules of the interface document.

    Replicas are placed in their queues at the packet's last beat. Queue order is append
    order, and a replica can be appended after unicast packets that ended later, so a
    replica may leave after them but never before a unicast packet of its queue that ended
    before it. Admission may drop a packet of R >= 2 replicas for lack of ids or of a FIFO
    entry whenever that cannot be ruled out. Such a packet is charged as admitted and
    settled by what the ports show: a replica leaving, its cells handed out again, a later
    multicast packet of one of its queues leaving first, or the end of a drained run.
    """

    def __init__(self, num_cells, clock=None):
        self.clock = clock or (lambda: 0)
        self.num_replicas = num_replicas(num_cells)
        super().__init__(num_cells)

    def reset(self):
        super().reset()
        self.mcast = {}
        self.mverdict = None
        self.start_cell = None
        self.fifo = []
        self.fifo_finish = None
        self.unicast_appends = set()
        self.freed_recently = deque()
        self.decisions = []
        self.mcast_stats = Counter()

    # Decision

    def _multi_mask(self, beat):
        return bin(beat.port_mask).count("1") > 1

    def _up_ports(self, mask):
        return [port for port in port_list(mask) if self.config.port_up(port)]

    def on_beat(self, beat, serial=None):
        # A multicast packet with one port left is handled as a unicast packet to it
        if beat.sop and 0 < beat.length <= MAX_PKT_BYTES and self._multi_mask(beat):
            ports = self._up_ports(beat.port_mask)
            if len(ports) == 1:
                beat = replace(beat, port_mask=1 << ports[0])
                self.mcast_stats["one_port_left"] += 1
        return super().on_beat(beat, serial)

    def decide(self, beat):
        self.mverdict = None
        if beat.length == 0 or beat.length > MAX_PKT_BYTES or not self._multi_mask(beat):
            return super().decide(beat)
        ports = self._up_ports(beat.port_mask)
        if not ports:
            return Event.PORT_DOWN
        if beat.discard:
            return Event.DISCARD
        self.mverdict = self.mcast_admission(beat, ports)
        return self.mverdict.decision

    def mcast_admission(self, beat, ports):
        """Group check once with every cell shared, then a queue check per replica."""
        config = self.config
        occ = self.occ
        cells = cells_of_len(beat.length)
        group = group_of(beat.src_port, beat.pri)
        lossless = config.is_lossless(beat.src_port, beat.pri)
        verdict = McastVerdict(decision=Event.ADMIT, lossless=lossless)
        egress_free, ingress_free = self.pool_free()
        group_limit = alpha_limit(config.group_alpha[group], ingress_free)
        group_ok = ((group_limit is None or occ.group_shared[group] + cells <= group_limit)
                    and cells <= ingress_free)
        if not group_ok:
            if not lossless:
                verdict.decision = Event.THRESHOLD
                return verdict
            if occ.group_headroom[group] + cells > config.headroom[group]:
                verdict.decision = LOSSLESS_DROP
                return verdict
            verdict.headroom = True
        for port in ports:
            queue = queue_of(port, beat.tc)
            if not lossless:
                queue_limit = alpha_limit(config.queue_alpha[queue], egress_free)
                if (queue_limit is not None and occ.queue_shared[queue] + cells > queue_limit) \
                        or cells > egress_free:
                    continue
            verdict.queues.append(queue)
        if not verdict.queues:
            verdict.decision = Event.THRESHOLD
        elif len(verdict.queues) >= 2:
            verdict.maybe_dropped = not self.room_certain(len(verdict.queues))
        return verdict

    # Replica ids and the replica FIFO

    def ids_in_use_bound(self):
        """Ids that may still be held: every replica of a packet not yet freed, and of a
        packet freed in the last few cycles."""
        now = self.clock()
        while self.freed_recently and now - self.freed_recently[0][0] >= ID_RETURN_SLACK:
            self.freed_recently.popleft()
        return (sum(packet.rcount for packet in self.mcast.values())
                + sum(rcount for _, rcount in self.freed_recently))

    def _fifo_finish(self, packet, start):
        """Latest cycle the replicator can append a packet's last replica, one replica per
        cycle without a unicast append, from start on."""
        cycle = start
        left = packet.rcount
        while True:
            if cycle not in self.unicast_appends:
                left -= 1
                if not left:
                    return cycle
            cycle += 1

    def fifo_busy(self):
        """True while an entry may still be held. Entries proven free leave the list, and
        the last one's finish bounds the start of the next."""
        now = self.clock()
        while self.fifo:
            packet = self.fifo[0]
            if packet.pid in self.mcast:
                if packet.eop_cycle is None:
                    return True
                start = packet.eop_cycle + APPEND_LATENCY + REPLICATOR_SLACK
                if self.fifo_finish is not None:
                    start = max(start, self.fifo_finish + 1)
                finish = self._fifo_finish(packet, start)
                if finish >= now:
                    return True
                self.fifo_finish = finish
            self.fifo.pop(0)
        return False

    def spare_cycles(self, first, last):
        """Cycles from first to last without a unicast append."""
        return sum(1 for cycle in range(first, last + 1) if cycle not in self.unicast_appends)

    def room_certain(self, rcount):
        """A replica FIFO has at least one entry, so room is certain only with every entry
        free. Its depth is not given, so a fuller FIFO may or may not have room."""
        if self.fifo_busy():
            return False
        return self.ids_in_use_bound() + rcount <= self.num_replicas

    # Admission of a multicast packet

    def _admit(self, beat):
        verdict = self.mverdict
        self.mverdict = None
        if verdict is None:
            return super()._admit(beat)
        cells = cells_of_len(beat.length)
        occ = self.occ
        ingress_free = self.pool_free()[1]
        if len(verdict.queues) == 1:
            # R = 1: a unicast packet with all its cells shared and mcast clear
            packet = Packet(pid=self.next_pid, queue=verdict.queues[0], src_port=beat.src_port,
                            pri=beat.pri, length=beat.length, ect=beat.ect)
            self.next_pid += 1
            self.packets[packet.pid] = packet
            packet.lossless = verdict.lossless
            packet.queue_shared = cells
            occ.queue_shared[packet.queue] += cells
            self._charge_group(packet.group, cells, verdict.headroom, packet)
            self._xoff_admitted(packet.group, ingress_free)
            self.mcast_stats["single_replica"] += 1
            return packet
        packet = McastPacket(pid=self.next_pid, src_port=beat.src_port, pri=beat.pri, tc=beat.tc,
                             length=beat.length, queues=list(verdict.queues), lossless=verdict.lossless,
                             headroom=verdict.headroom, decision_cycle=self.clock(),
                             maybe_dropped=verdict.maybe_dropped)
        self.next_pid += 1
        packet.releases = [0] * cells
        packet.at_egress = [0] * cells
        packet.replicas = [Replica(packet, queue) for queue in packet.queues]
        self.mcast[packet.pid] = packet
        self.decisions.append(packet)
        self.fifo.append(packet)
        for queue in packet.queues:
            occ.queue_shared[queue] += cells
        self._charge_group(packet.group, cells, verdict.headroom, None)
        self._xoff_admitted(packet.group, ingress_free)
        self.mcast_stats["admitted"] += 1
        if verdict.maybe_dropped:
            self.mcast_stats["maybe_dropped"] += 1
        return packet

    def _charge_group(self, group, cells, headroom, packet):
        occ = self.occ
        if headroom:
            occ.group_headroom[group] += cells
            self.peak_headroom[group] = max(self.peak_headroom[group], occ.group_headroom[group])
            if packet is not None:
                packet.group_headroom = cells
        else:
            occ.group_shared[group] += cells
            if packet is not None:
                packet.group_shared = cells

    def _packet_beat(self, beat):
        open_packet = self.open
        packet = open_packet.packet if open_packet is not None else None
        if not isinstance(packet, McastPacket) or open_packet.decision != Event.ADMIT:
            events = super()._packet_beat(beat)
            if packet is not None and beat.eop and open_packet.decision == Event.ADMIT \
                    and packet in self.pending[packet.queue]:
                packet.eop_cycle = self.clock()
                self.unicast_appends.add(packet.eop_cycle + APPEND_LATENCY)
            return events
        open_packet.beats += 1
        count = open_packet.beats
        packet.cells.append(beat.cell)
        self._take(beat.cell, "ingress", ("packet", packet.pid))
        if (beat.eop and count < open_packet.expected) or (count == open_packet.expected and not beat.eop):
            self._fail(open_packet)
            self.open = None
            return [Event.CELL_COUNT]
        if beat.eop:
            packet.eop_cycle = self.clock()
            for replica in packet.replicas:
                self.pending[replica.queue].append(replica)
            self.open = None
        return []

    def _fail(self, open_packet):
        """A multicast packet failing in its beats: the whole charge reversed at once, its
        cells freed uncharged with a unicast tag, no replica appended."""
        packet = open_packet.packet
        if not isinstance(packet, McastPacket):
            return super()._fail(open_packet)
        self._unadmit(packet)
        self.mcast_stats["failed"] += 1
        self._xoff_changed()

    def _unadmit(self, packet):
        cells = packet.ncells
        for replica in packet.replicas:
            if not replica.popped:
                self.occ.queue_depart(replica.queue, cells)
        self.occ.group_depart(packet.group, 0, cells)
        for cell in packet.cells:
            self._take(cell, ("packet", packet.pid), None)
        for replica in packet.replicas:
            if replica in self.pending[replica.queue]:
                self.pending[replica.queue].remove(replica)
        del self.mcast[packet.pid]

    # Packets admission may have dropped

    def resolve(self, packet, dropped):
        if not packet.maybe_dropped:
            return
        packet.maybe_dropped = False
        if not dropped:
            return
        packet.dropped = True
        self.events[Event.ADMIT] -= 1
        self._event(Event.MCAST)
        self.mcast_stats["dropped"] += 1
        self.mcast_stats["admitted"] -= 1
        self._unadmit(packet)
        if self.open is not None and self.open.packet is packet:
            # The rest of its beats were dropped beats
            self.open.decision = Event.MCAST
            self.open.packet = None
        self._xoff_changed()

    def unresolved(self):
        return super().unresolved() + [packet for packet in self.mcast.values() if packet.maybe_dropped]

    def drop_unresolved(self):
        """Once every queue has drained, a packet still in doubt was dropped."""
        doubtful = [packet for packet in self.mcast.values() if packet.maybe_dropped]
        for packet in doubtful:
            self.resolve(packet, True)
        return len(doubtful)

    # Ownership

    def on_alloc(self, cell):
        holder = self.owner.get(cell)
        if isinstance(holder, tuple) and holder[1] in self.mcast:
            packet = self.mcast[holder[1]]
            sent = any(replica.emitted for replica in packet.replicas)
            if packet.maybe_dropped and not sent:
                self.resolve(packet, True)
            elif not sent and not any(self._removed(replica) for replica in packet.replicas):
                raise ModelError(f"cell {cell} of multicast packet {packet.serial} handed out again before any "
                                 f"replica left: the block dropped or lost a packet that finds room for its "
                                 f"{packet.rcount} replicas")
            else:
                self._freed_inside_early(packet, packet.cells.index(cell))
        super().on_alloc(cell)

    def _freed_inside_early(self, packet, index):
        """A cell handed out again had all its releases: the replicas flushed or on a down
        port released it inside."""
        for replica in packet.replicas:
            if index in replica.unsent() and self._removed(replica):
                self._release_inside(replica, index)

    def _removed(self, replica):
        return replica.flushed or not self.config.port_up(replica.port)

    # Dequeue

    def _eligible_replica(self, replica):
        """No unicast packet that ended before the replica's packet is still ahead of it."""
        for entry in self.pending[replica.queue]:
            if entry is replica:
                return True
            ended = getattr(entry, "eop_cycle", None)
            if not isinstance(entry, Replica) and ended is not None and ended < replica.packet.eop_cycle:
                return False
        return True

    def start_packet(self, port, tc):
        """The packet starting on a port is found by its first cell among the heads the
        append order allows: the oldest unicast packet or the oldest replica."""
        cell, self.start_cell = self.start_cell, None
        queue = queue_of(port, tc)
        pending = self.pending[queue]
        if cell is None or not any(isinstance(entry, Replica) for entry in pending):
            return super().start_packet(port, tc)
        if self.in_progress[port] is not None:
            raise ModelError(f"port {port} starts a packet inside packet {self.in_progress[port].pid}")
        unicast = next((entry for entry in pending if not isinstance(entry, Replica)), None)
        chosen = None
        if unicast is not None and unicast.cells and unicast.cells[0] == cell:
            chosen = unicast
            if isinstance(pending[0], Replica):
                self.mcast_stats["unicast_ahead_of_replica"] += 1
        else:
            doubtful = []
            for entry in [entry for entry in pending if isinstance(entry, Replica)]:
                if entry.cells[0] == cell:
                    chosen = entry
                    break
                if not entry.packet.maybe_dropped:
                    break
                doubtful.append(entry.packet)
            if chosen is None:
                heads = [entry.cells[0] for entry in (unicast,) if entry is not None]
                heads += [entry.cells[0] for entry in pending if isinstance(entry, Replica)][:1]
                raise ModelError(f"port {port} starts a packet at cell {cell} in queue {queue}, "
                                 f"the heads allowed start at {heads}")
            if not self._eligible_replica(chosen):
                raise ModelError(f"port {port} starts the replica of packet {chosen.serial} in queue "
                                 f"{queue} ahead of a unicast packet that ended before it")
            for packet in doubtful:
                self.resolve(packet, True)
            self.resolve(chosen.packet, False)
        pending.remove(chosen)
        if not chosen.popped:
            chosen.popped = True
            self.occ.queue_depart(queue, chosen.ncells)
        self.in_progress[port] = chosen
        return chosen

    def emit_cell(self, port, cell):
        replica = self.in_progress[port]
        if not isinstance(replica, Replica):
            return super().emit_cell(port, cell)
        index = replica.emitted
        packet = replica.packet
        if packet.cells[index] != cell or self.owner.get(cell) != ("packet", packet.pid):
            raise ModelError(f"port {port} emits cell {cell} of multicast packet {packet.serial}, held by "
                             f"{self.owner.get(cell)}")
        replica.emitted += 1
        packet.at_egress[index] += 1
        if replica.emitted == replica.ncells:
            self.in_progress[port] = None
            self.delivered_bytes[replica.queue] += packet.length
            self.mcast_stats["replicas_delivered"] += 1
        return replica, index

    def on_release(self, cell, tag):
        if isinstance(tag, int):
            tag = Tag.unpack(tag)
        if not tag.mcast:
            return super().on_release(cell, tag)
        holder = self.owner.get(cell)
        packet = self.mcast.get(holder[1]) if isinstance(holder, tuple) else None
        if packet is None:
            raise ModelError(f"multicast release of cell {cell}, held by {holder}")
        index = packet.cells.index(cell)
        if packet.at_egress[index] == 0:
            raise ModelError(f"multicast release of cell {cell} of packet {packet.serial}, which the egress "
                             f"side does not hold")
        if tag != packet.tag(index):
            raise ModelError(f"cell {cell} released with tag {tag}, sent with {packet.tag(index)}")
        packet.at_egress[index] -= 1
        self._count_release(packet, index)

    def _count_release(self, packet, index):
        """One release of a multicast cell; the R-th frees it and takes it off its group."""
        packet.releases[index] += 1
        if packet.releases[index] > packet.rcount:
            raise ModelError(f"cell {packet.cells[index]} released {packet.releases[index]} times, "
                             f"R = {packet.rcount}")
        if packet.releases[index] == packet.rcount:
            self._take(packet.cells[index], ("packet", packet.pid), None)
            self.occ.group_depart(packet.group, 0, 1)
            self._xoff_changed()
            if all(count == packet.rcount for count in packet.releases):
                self.freed_recently.append((self.clock(), packet.rcount))
                self.mcast_stats["freed"] += 1
                del self.mcast[packet.pid]

    def _release_inside(self, replica, index):
        replica.released_inside.add(index)
        self._count_release(replica.packet, index)

    # Queue flush and port down

    def _free_inside(self, packet, first):
        if not isinstance(packet, Replica):
            return super()._free_inside(packet, first)
        if not packet.popped:
            packet.popped = True
            self.occ.queue_depart(packet.queue, packet.ncells)
        unsent = packet.unsent()
        for index in unsent:
            self._release_inside(packet, index)
        self.mcast_stats["replicas_removed"] += 1
        return len(unsent)

    # Expected observations

    def port_receiving(self, port):
        open_packet = self.open
        if open_packet is None or open_packet.packet is None:
            return False
        packet = open_packet.packet
        if isinstance(packet, McastPacket):
            return port in packet.ports
        return packet.port == port

    def replicas_waiting(self):
        return sum(1 for queue in self.pending for entry in queue if isinstance(entry, Replica))


class Multicast:
    """Installs the multicast model in an environment and keeps the scoreboard in step.

    Install before the first reset, and before any wrapper of the model or scoreboard.
    """

    def __init__(self, env):
        self.env = env
        env.model = McastModel(env.num_cells, clock=lambda: env.cycle)
        self.model = env.model
        scoreboard = env.scoreboard
        on_emit = scoreboard.on_emit
        on_beat = scoreboard.on_beat

        def emitting(cycle, port, cell, sop, eop, length, tc, ce, tag):
            if sop:
                env.model.start_cell = cell
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        def beating(cycle, plan, cell, events):
            on_beat(cycle, plan, cell, events)
            if plan.sop and bin(plan.port_mask).count("1") > 1:
                for port in port_list(plan.port_mask):
                    scoreboard.touched_queues.add(queue_of(port, plan.tc))

        scoreboard.on_emit = emitting
        scoreboard.on_beat = beating
        scoreboard.expected_drained = self.expected_drained

    def expected_drained(self):
        env = self.env
        mask = 0
        for port in range(NUM_PORTS):
            if (env.model.port_idle(port) and env.egress.ports[port].outstanding == 0
                    and not env.model.port_receiving(port)):
                mask |= 1 << port
        return mask

    async def settle(self, limit=40_000, quiet_cycles=512):
        """Wait until nothing moves but packets in doubt, which were then dropped."""
        env = self.env
        model = env.model

        def only_doubtful():
            waiting = [entry for queue in model.pending for entry in queue]
            return (env.ingress.idle() and env.egress.idle()
                    and all(packet is None for packet in model.in_progress)
                    and all(isinstance(entry, Replica) and entry.packet.maybe_dropped for entry in waiting)
                    and env.cycle - env.egress.last_emit_cycle > quiet_cycles)

        await env.wait_until(only_doubtful, limit, "egress drained up to the packets in doubt")
        return model.drop_unresolved()

    async def resolve_by_counter(self):
        """Settle the packets in doubt from CNT_MCAST when the count leaves one answer."""
        model = self.env.model
        doubtful = [packet for packet in model.mcast.values() if packet.maybe_dropped]
        if not doubtful:
            return
        dropped = await self.env.apb.read_ok(regs.counter(Event.MCAST)) - model.events[Event.MCAST]
        if dropped == 0:
            for packet in doubtful:
                model.resolve(packet, False)
        elif dropped == len(doubtful):
            for packet in doubtful:
                model.resolve(packet, True)
        elif 0 < dropped < len(doubtful):
            raise ScoreboardError(f"{dropped} of the {len(doubtful)} multicast packets in doubt were dropped, "
                                  f"and the ports do not show which")

    async def held(self, queues="certain", groups="all", admission=None, limit=20_000):
        """Quiet point with traffic stopped and the queues left as they are, with the
        ownership check. queues "certain" takes the queues whose order is settled."""
        env = self.env
        await env.wait_until(env.ingress.idle, limit, "end of enqueue")
        await env.wait_until(lambda: env.cycle - env.egress.last_emit_cycle > 64 and not env.egress.releases,
                             limit, "no emission for 64 cycles")
        await self.resolve_by_counter()
        if queues == "certain":
            queues = certain_queues(env.model)
        await (admission or env).quiet(drain=False, limit=limit, queues=queues, groups=groups)
        await check_ownership(env)

    async def quiet(self, limit=40_000, queues="all", groups="all", admission=None):
        """Drained quiet point with the ownership check."""
        await self.settle(limit)
        if admission is not None:
            await admission.quiet(drain=True, limit=limit, queues=queues, groups=groups)
        else:
            await self.env.quiet(drain=True, limit=limit, queues=queues, groups=groups)
        await check_ownership(self.env)

    def stats(self):
        return dict(self.model.mcast_stats)


def certain_queues(model):
    """Queues whose packet order is settled: no unicast packet waits behind a replica."""
    queues = []
    for queue, entries in enumerate(model.pending):
        replica_seen = False
        settled = True
        for entry in entries:
            if isinstance(entry, Replica):
                replica_seen = True
            elif replica_seen:
                settled = False
                break
        if settled:
            queues.append(queue)
    return queues


# Ownership invariant


def ownership_problems(env):
    """Every cell in exactly one place, a multicast cell counted by its references.

    Places: the ingress side (held pointers and the beat being offered), the packet being
    received, a queue or a port's packet in progress (unsent cells), and the egress side
    (its FIFOs and the releases it has yet to make). For a multicast cell the references
    (replicas that still hold it, copies at the egress side) plus its releases equal R.
    """
    model = env.model
    problems = []
    places = Counter()
    refs = Counter()
    ingress = list(env.ingress.held)
    if env.ingress.current is not None:
        ingress.append(env.ingress.current[1])
    for cell in ingress:
        places[cell] += 1
    egress = Counter(cell for port in env.egress.ports for cell, _, _, _ in port.fifo)
    egress.update(cell for _, _, cell, _ in env.egress.releases)
    if model.open is not None and model.open.packet is not None:
        for cell in model.open.packet.cells:
            places[cell] += 1
    seen_packets = set()
    for entries in list(model.pending) + [[entry] for entry in model.in_progress if entry is not None]:
        for entry in entries:
            if isinstance(entry, Replica):
                seen_packets.add(entry.packet.pid)
                for index in entry.unsent():
                    refs[entry.cells[index]] += 1
            else:
                first = entry.emitted if model.in_progress[entry.port] is entry else 0
                for cell in entry.cells[first:]:
                    places[cell] += 1
    for pid, packet in model.mcast.items():
        if model.open is not None and model.open.packet is packet:
            continue
        for index, cell in enumerate(packet.cells):
            total = refs[cell] + egress[cell] + packet.releases[index]
            if total != packet.rcount:
                problems.append(f"multicast cell {cell} of packet {packet.serial}: {refs[cell]} replicas hold it, "
                                f"{egress[cell]} copies at egress, {packet.releases[index]} releases, "
                                f"R = {packet.rcount}")
            if refs[cell] or egress[cell]:
                places[cell] += 1
            elif packet.releases[index] < packet.rcount:
                problems.append(f"multicast cell {cell} is held by no one with {packet.releases[index]} of "
                                f"{packet.rcount} releases")
    mcast_cells = {cell for packet in model.mcast.values() for cell in packet.cells}
    for cell, count in egress.items():
        if cell not in mcast_cells:
            places[cell] += count
    doubled = {cell: count for cell, count in places.items() if count > 1}
    if doubled:
        problems.append(f"cells in more than one place: {dict(list(doubled.items())[:8])}")
    held = set(places)
    owned = set(model.owner)
    if held != owned:
        problems.append(f"cells held but free in the model {sorted(held - owned)[:8]}, free in no place "
                        f"but held in the model {sorted(owned - held)[:8]}")
    return problems, len(held)


async def check_ownership(env):
    """At a quiet point: the ownership invariant, and FREE_CELLS equal to NUM_CELLS less the
    cells held anywhere, a multicast cell once."""
    ingress = env.ingress
    alloc_enabled = ingress.alloc_enabled
    ingress.alloc_enabled = False
    await env.cycles(8)
    problems, held = ownership_problems(env)
    free = await env.apb.read_ok(regs.FREE_CELLS)
    ingress.alloc_enabled = alloc_enabled
    if free != env.num_cells - held:
        problems.append(f"FREE_CELLS {free}, expected {env.num_cells - held}: {held} cells held at "
                        f"ingress, in queues and at egress")
    if problems:
        raise ScoreboardError(f"ownership at cycle {env.cycle}:\n  " + "\n  ".join(problems))
    env.log.info("ownership at cycle %d: %d cells held, %d free", env.cycle, held, free)


# Traffic


class McastSource(PacedSource):
    """A paced source whose flows may have several ports.

    A flow with a fixed mask sends every packet to it; a flow with fanout draws a mask of
    that many ports (a range) from mask_ports for each packet. The cap holds a flow back
    while any queue of its ports is at it.
    """

    def add_mask(self, mask, tc, rate, cap, lengths, src_port=0, pri=0, fanout=None, mask_ports=None):
        flow = self.add(port_list(mask)[0] if mask else 0, tc, rate, cap, lengths, src_port=src_port, pri=pri)
        flow.mask = mask
        flow.fanout = fanout
        flow.mask_ports = list(mask_ports) if mask_ports is not None else list(range(NUM_PORTS))
        return flow

    def _mask(self, flow):
        if getattr(flow, "fanout", None) is None:
            return getattr(flow, "mask", 1 << flow.port)
        count = self.rng.randint(*flow.fanout)
        mask = 0
        for port in self.rng.sample(flow.mask_ports, count):
            mask |= 1 << port
        return mask

    def _capped(self, flow):
        mask = getattr(flow, "mask", None)
        ports = flow.mask_ports if getattr(flow, "fanout", None) else port_list(mask) if mask else [flow.port]
        return any(self.occupancy(queue_of(port, flow.tc)) >= flow.cap for port in ports)

    def __next__(self):
        if self.stopped:
            raise StopIteration
        now = self.env.cycle
        best = None
        for flow in self.flows:
            if not flow.enabled:
                continue
            if self._capped(flow):
                flow.next_time = max(flow.next_time, now)
                flow.capped_calls += 1
                continue
            if best is None or flow.next_time < best.next_time:
                best = flow
        if best is None or best.next_time > now:
            return []
        length = self.rng.randint(*best.lengths)
        best.next_time = max(best.next_time, now - CATCH_UP) + cells_of_len(length) / best.rate
        best.offered_packets += 1
        best.offered_bytes += length
        return self.factory.packet(length, port_mask=self._mask(best), tc=best.tc, src_port=best.src_port,
                                   pri=best.pri)


def line_rate_cells(mode, length):
    """Cells per cycle of one egress port at line rate with packets of one length."""
    packets = line_rate_bytes_per_cycle(mode) / (length + FRAME_OVERHEAD_BYTES)
    return packets * cells_of_len(length)


def check_no_ready_low(env, what):
    ready_low = env.ingress.stats.ready_low
    if ready_low:
        raise ScoreboardError(f"{what}: enq_ready low in {ready_low} of {env.ingress.stats.cycles} cycles")


class Saturating:
    """Back-to-back single-cell unicast packets, one per call, so that every cycle carries a
    unicast append and the replicator finds no spare cycle. Plans put in front go first."""

    def __init__(self, factory, ports, tc=0):
        self.factory = factory
        self.ports = list(ports)
        self.tc = tc
        self.count = 0
        self.front = deque()
        self.running = True

    def __iter__(self):
        return self

    def __next__(self):
        if self.front:
            return self.front.popleft()
        if not self.running:
            raise StopIteration
        port = self.ports[self.count % len(self.ports)]
        self.count += 1
        return self.factory.packet(64, port=port, tc=self.tc, src_port=port, pri=0)


async def start_multicast(dut, seed, mode, max_cycles=150_000):
    """Environment with the multicast model, initialised, every port of a mode enabled."""
    env = LtmEnv(dut, seed=seed, max_cycles=max_cycles)
    multicast = Multicast(env)
    await env.start_and_init()
    await env.bring_up(mode)
    return env, multicast
