"""Multicast part of the reference model, its checks at quiet points, and multicast traffic."""
from collections import Counter, deque
from dataclasses import dataclass, field, replace

from . import regs
from .model import (ECN_DROP, ECN_MARK, ECN_ONE, LOSSLESS_DROP, ModelError, Packet, RefModel, ShadowRegisters,
                    alpha_limit, ecn_probability)
from .egress import FRAME_OVERHEAD_BYTES
from .env import LtmEnv
from .params import (MAX_PKT_BYTES, NUM_CLASSES, NUM_GROUPS, NUM_PORTS, Event, Tag, cells_of_len,
                     group_of, line_rate_bytes_per_cycle, queue_of)
from .pfc import combined_xoff_rule, id_xoff_rule
from .scoreboard import ScoreboardError
from .sources import PacedSource

# Admission's append comes this many cycles after the beat is accepted
APPEND_LATENCY = 4

# Cycles the replicator may take past the unicast append slot of a packet's last beat before
# its first replica is appended. Only used to wait until every replica is in its queue.
REPLICATOR_SLACK = 16

# A decision may still count as held the ids of pops in the last three cycles. The model
# learns of a pop no earlier than the block makes it, so one more cycle covers the sampling.
POP_SEEN_CYCLES = 4

# Cycles a class must have been paused by rx_pause before its queue is taken as holding its
# replicas: a replica picked just before the pause has started to leave by then
FROZEN_CYCLES = 64

# Where an admitted packet's replica ids are charged
SHARED_IDS = "shared"
HEADROOM_IDS = "headroom"


def port_list(mask):
    return [port for port in range(NUM_PORTS) if (mask >> port) & 1]


def num_replicas(num_cells):
    """Replica ids of the build: 8,192 with 16,384 cells, 1,024 with 2,048."""
    return num_cells // 2


G_MC_IDS_ADDRS = {regs.g_mc_ids(group): group for group in range(NUM_GROUPS)}
MC_IDS_WORD_MASK = regs.MC_IDS_FIELD_MASK | (regs.MC_IDS_FIELD_MASK << regs.MC_IDS_HEADROOM_SHIFT)


def split_ids_word(value):
    """(LIMIT or SHARED, HEADROOM) of a G_MC_IDS or G_MC_IDS_USED word."""
    return value & regs.MC_IDS_FIELD_MASK, (value >> regs.MC_IDS_HEADROOM_SHIFT) & regs.MC_IDS_FIELD_MASK


def return_ids(shared, headroom, count):
    """Counts after count ids come back, headroom first."""
    from_headroom = min(count, headroom)
    return shared - (count - from_headroom), headroom - from_headroom


class McastShadow(ShadowRegisters):
    """Shadow registers with the replica id settings, MC_ID_POOL and G_MC_IDS."""

    def __init__(self, num_cells, num_replicas, lanes=1):
        super().__init__(num_cells, lanes)
        self.num_replicas = num_replicas
        for addr in [regs.MC_ID_POOL] + list(G_MC_IDS_ADDRS):
            self.shadow[addr] = num_replicas
        self.live = dict(self.shadow)

    def stored(self, addr, value):
        if addr == regs.MC_ID_POOL:
            return value if value <= self.num_replicas else None
        if addr in G_MC_IDS_ADDRS:
            limit, headroom = split_ids_word(value)
            if value & ~MC_IDS_WORD_MASK or limit > self.num_replicas or headroom > self.num_replicas:
                return None
            return value
        return super().stored(addr, value)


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
    # Enqueue lane, whose replicator appends its replicas
    lane: int = 0
    # Where its ids went, shared or headroom, and the ids still held
    id_charge: str = None
    ids_held: int = 0
    # Admission may have dropped it for lack of ids, with this event
    maybe_dropped: bool = False
    drop_kind: object = None
    releases: list = field(default_factory=list)
    at_egress: list = field(default_factory=list)
    pending_drop: str = None
    ecn_pending: tuple = None
    dropped: bool = False
    mark_counted: bool = False
    # False for a packet that fails at its own first beat
    charged: bool = True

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
        self.probability = 0
        self.pid = (packet.pid, queue)
        self.id_held = True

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
    id_charge: str = None
    drop_kind: object = None
    # Both id charges were possible
    id_split_unsure: bool = False
    # ECN of the kept replicas: queue -> mark probability, and the queues dropped on their ramp
    marks: dict = field(default_factory=dict)
    ecn_dropped: list = field(default_factory=list)


@dataclass
class IdState:
    """One view of a group's id counts: shared, headroom, the shared ids of all groups and
    every id held in the block."""
    shared: int
    headroom: int
    used: int
    held: int


class McastModel(RefModel):
    """The reference model with the multicast rules of the interface document.

    Replicas are placed in their queues at the packet's last beat. Queue order is append
    order, and a replica can be appended after unicast packets that ended later, so a
    replica may leave after them but never before a unicast packet of its queue that ended
    before it.

    Replica ids are counted per group as shared and headroom. The model learns of a pop only
    when the replica starts to leave or at a quiet point, and the block may count the ids
    of its last three cycles of pops as held, so each decision is judged on the highest and
    the lowest counts the block can hold. An id decision that differs between them is left
    open: a packet that may have been dropped is charged as admitted and settled by what the
    ports show (a replica leaving, its cells handed out again, a later multicast packet of
    one of its queues leaving first, the event counters, or the end of a drained run), and a
    group whose split between shared and headroom is open is settled at the next quiet
    point that leaves one answer.
    """

    def __init__(self, num_cells, clock=None, lanes=1):
        self.clock = clock or (lambda: 0)
        self.num_replicas = num_replicas(num_cells)
        # queue -> True when none of its replicas can have been popped unseen
        self.queue_frozen = lambda queue: False
        super().__init__(num_cells, lanes)

    def reset(self):
        super().reset()
        self.shadow = McastShadow(self.num_cells, self.num_replicas, self.lanes)
        self._apply_id_settings()
        self.mcast = {}
        self.mverdict = None
        self.start_cell = None
        # Cycles with a unicast append, per enqueue lane
        self.unicast_appends = [set() for _ in range(self.lanes)]
        self.decisions = []
        self.mcast_stats = Counter()
        self.id_shared = [0] * NUM_GROUPS
        self.id_headroom = [0] * NUM_GROUPS
        self.peak_id_headroom = [0] * NUM_GROUPS
        # Replicas in queues not known to be popped, per group and queue
        self.unpopped_replicas = [Counter() for _ in range(NUM_GROUPS)]
        # Pops the block may not have counted yet: (cycle learned, group, from shared, from headroom)
        self.recent_returns = deque()
        self.id_split_unsure = set()
        self._bounds_cache = None
        self.flushing = set()
        self.replica_ecn_outcome = None

    # Replica id settings and counts

    def _apply_id_settings(self):
        live = self.shadow.live
        config = self.config
        config.mc_id_pool = live[regs.MC_ID_POOL]
        config.mc_id_limit = [0] * NUM_GROUPS
        config.mc_id_headroom = [0] * NUM_GROUPS
        for addr, group in G_MC_IDS_ADDRS.items():
            config.mc_id_limit[group], config.mc_id_headroom[group] = split_ids_word(live[addr])

    def commit(self):
        self.shadow.commit()
        self._apply_id_settings()
        super().commit()

    def ids_used(self):
        """MC_IDS_USED: the shared ids of all groups."""
        return sum(self.id_shared)

    def ids_held(self):
        return sum(self.id_shared) + sum(self.id_headroom)

    def id_counts(self, group):
        """G_MC_IDS_USED as (SHARED, HEADROOM)."""
        return self.id_shared[group], self.id_headroom[group]

    def id_room(self, group, shared, used):
        config = self.config
        return max(0, min(config.mc_id_limit[group] - shared, config.mc_id_pool - used))

    def _ids_changed(self):
        self._bounds_cache = None

    def _charge_ids(self, group, count, kind):
        if kind == SHARED_IDS:
            self.id_shared[group] += count
        else:
            self.id_headroom[group] += count
            self.peak_id_headroom[group] = max(self.peak_id_headroom[group], self.id_headroom[group])
        self._ids_changed()

    def _return_ids(self, group, count, seen_late):
        """Ids back, headroom first. seen_late: a pop the block may count a few cycles later."""
        shared, headroom = return_ids(self.id_shared[group], self.id_headroom[group], count)
        if shared < 0:
            raise ModelError(f"group {group} gives back more replica ids than it holds")
        if seen_late:
            self.recent_returns.append((self.clock(), group, self.id_shared[group] - shared,
                                        self.id_headroom[group] - headroom))
        self.id_shared[group], self.id_headroom[group] = shared, headroom
        self._ids_changed()
        self._xoff_changed()

    def _replica_popped(self, replica):
        """A replica leaves its queue by a pick, a flush, aging or port down: its id comes back."""
        if not replica.id_held:
            return
        replica.id_held = False
        packet = replica.packet
        packet.ids_held -= 1
        self.unpopped_replicas[packet.group][replica.queue] -= 1
        self._return_ids(packet.group, 1, seen_late=True)

    def _id_bounds(self):
        """Per group with ids, the range of its shared and headroom counts the block can hold
        now, and the block-wide ranges of the shared ids and of every id held. A pop the
        model has seen may not be counted yet, a replica not seen to leave may have been
        popped, and an open split puts anything from none to all of a group's ids in
        shared."""
        now = self.clock()
        if self._bounds_cache is not None and self._bounds_cache[0] == now:
            return self._bounds_cache[1]
        while self.recent_returns and now - self.recent_returns[0][0] > POP_SEEN_CYCLES:
            self.recent_returns.popleft()
        late_shared = [0] * NUM_GROUPS
        late_headroom = [0] * NUM_GROUPS
        for _, group, shared, headroom in self.recent_returns:
            late_shared[group] += shared
            late_headroom[group] += headroom
        # A packet still arriving has no replica in a queue yet, and may have been dropped
        arriving = [entry.packet for entry in self.open_packets()
                    if isinstance(entry.packet, McastPacket) and entry.packet.maybe_dropped]
        ranges = {}
        totals = dict(used_low=0, used_high=0, held_low=0, held_high=0)
        for group in range(NUM_GROUPS):
            shared, headroom = self.id_shared[group], self.id_headroom[group]
            late = late_shared[group] + late_headroom[group]
            if not (shared or headroom or late):
                continue
            unseen = sum(packet.ids_held for packet in arriving if packet.group == group)
            if self.unpopped_replicas[group]:
                unseen += sum(count for queue, count in self.unpopped_replicas[group].items()
                              if count and not self.queue_frozen(queue))
            shared_low, headroom_low = return_ids(shared, headroom, unseen)
            shared_high, headroom_high = shared + late_shared[group], headroom + late_headroom[group]
            held_low, held_high = shared + headroom - unseen, shared + headroom + late
            if group in self.id_split_unsure:
                shared_low = headroom_low = 0
                shared_high = headroom_high = held_high
            ranges[group] = (shared_low, shared_high, headroom_low, headroom_high)
            totals["used_low"] += shared_low
            totals["used_high"] += shared_high
            totals["held_low"] += held_low
            totals["held_high"] += held_high
        bounds = (ranges, totals)
        self._bounds_cache = (now, bounds)
        return bounds

    def id_states(self, group):
        """IdStates of a group the block may hold: the model's own, the one with the most
        room, the one with the least, and the one that fails the shared room with the most
        headroom left. Each side of a range is taken together with the same side of the
        block-wide counts, which covers every state in between."""
        ranges, totals = self._id_bounds()
        # Lane 1 counts lane 0's multicast packet of its cycle at the ports of its mask
        overlay = self.overlay
        used, held = (overlay.ids_used, overlay.ids_held) if overlay is not None else (0, 0)
        states = [IdState(self.id_shared[group], self.id_headroom[group], self.ids_used() + used,
                          self.ids_held() + held)]
        if group in ranges:
            shared_low, shared_high, headroom_low, headroom_high = ranges[group]
            states.append(IdState(shared_low, headroom_low, totals["used_low"] + used, totals["held_low"] + held))
            states.append(IdState(shared_high, headroom_high, totals["used_high"] + used,
                                  totals["held_high"] + held))
            states.append(IdState(shared_high, headroom_low, totals["used_high"] + used,
                                  totals["held_low"] + held))
        return states

    def id_outcome(self, group, rcount, lossless, state):
        """Charge or drop of a packet needing rcount ids, on one IdState."""
        room = self.id_room(group, state.shared, state.used)
        if rcount <= room:
            kind = SHARED_IDS
        elif lossless and state.headroom + rcount <= self.config.mc_id_headroom[group]:
            kind = HEADROOM_IDS
        else:
            return LOSSLESS_DROP if lossless else Event.MCAST
        if self.num_replicas - state.held < rcount:
            return Event.MCAST
        return kind

    def id_decision(self, group, rcount, lossless, verdict):
        """Fills in the verdict's id charge, or its drop, from every state the block may hold."""
        states = self.id_states(group)
        nominal = self.id_outcome(group, rcount, lossless, states[0])
        outcomes = {self.id_outcome(group, rcount, lossless, state) for state in states}
        admits = outcomes & {SHARED_IDS, HEADROOM_IDS}
        if lossless and SHARED_IDS in outcomes and outcomes - admits:
            # Between the extremes the shared room can be short while the headroom is not
            lowest = min(state.headroom for state in states)
            if lowest + rcount <= self.config.mc_id_headroom[group]:
                admits.add(HEADROOM_IDS)
        drops = outcomes - admits
        if not admits:
            verdict.decision = nominal
            if len(drops) > 1:
                self.mcast_stats["id_drop_kind_unsure"] += 1
            return
        verdict.id_charge = nominal if nominal in admits else (SHARED_IDS if SHARED_IDS in admits else HEADROOM_IDS)
        verdict.id_split_unsure = len(admits) > 1
        if drops:
            verdict.maybe_dropped = True
            verdict.drop_kind = nominal if nominal in drops else sorted(drops, key=str)[0]

    # Decision

    def _multi_mask(self, beat):
        return bin(beat.port_mask).count("1") > 1

    def _up_ports(self, mask):
        return [port for port in port_list(mask) if self.config.port_up(port)]

    def on_beat(self, beat, serial=None, lane=0, cycle=None):
        # A multicast packet with one port left is handled as a unicast packet to it
        if beat.sop and 0 < beat.length <= MAX_PKT_BYTES and self._multi_mask(beat):
            ports = self._up_ports(beat.port_mask)
            if len(ports) == 1:
                beat = replace(beat, port_mask=1 << ports[0])
                self.mcast_stats["one_port_left"] += 1
        return super().on_beat(beat, serial, lane, cycle)

    def lane_counts(self):
        counts = super().lane_counts()
        counts.ids_used, counts.ids_held = self.ids_used(), self.ids_held()
        return counts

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
        overlay = self.overlay
        egress_free, ingress_free = self.pool_free(overlay)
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
        # Queue checks, each on its own counts, then each replica's ramp, then the egress pool
        for port in ports:
            queue = queue_of(port, beat.tc)
            if not lossless:
                queue_limit = alpha_limit(config.queue_alpha[queue], egress_free)
                queue_seen = occ.queue_shared[queue] + (overlay.queue_extra(queue) if overlay else 0)
                if (queue_limit is not None and queue_seen + cells > queue_limit) or cells > egress_free:
                    continue
            verdict.queues.append(queue)
        passed = bool(verdict.queues)
        self._replica_ecn(beat, lossless, verdict)
        if not lossless:
            # Lowest port first, as many as fit in the egress free count together
            verdict.queues = verdict.queues[:egress_free // cells]
        if not verdict.queues:
            verdict.decision = ECN_DROP if passed else Event.THRESHOLD
        elif len(verdict.queues) >= 2:
            self.id_decision(group, len(verdict.queues), lossless, verdict)
        return verdict

    def _replica_ecn(self, beat, lossless, verdict):
        """Each kept replica on its own queue's ramp: an ECN-capable one may be marked, and a
        lossy one that is not leaves the packet when its draw falls below the ramp."""
        config = self.config
        kept = []
        for queue in verdict.queues:
            ctrl = config.ecn_ctrl[queue]
            probability = ecn_probability(self.occ.queue_resv[queue] + self.occ.queue_shared[queue],
                                          config.ecn_kmin[queue], config.ecn_kmax[queue],
                                          config.ecn_pmax[queue], config.ecn_slope[queue])
            if beat.ect and ctrl & regs.ECN_CTRL_ENABLE:
                verdict.marks[queue] = probability
            elif not beat.ect and not lossless and ctrl & regs.ECN_CTRL_DROP:
                if self._replica_draw(ECN_DROP, probability, queue):
                    verdict.ecn_dropped.append(queue)
                    continue
            kept.append(queue)
        verdict.queues = kept

    def _replica_draw(self, kind, probability, queue):
        """Outcome of a replica's draw: certain at the ends of the ramp, otherwise given by
        replica_ecn_outcome(kind, probability, queue), which a test fills from the ports."""
        if probability <= 1:
            return False
        if probability >= ECN_ONE:
            return True
        outcome = None if self.replica_ecn_outcome is None else self.replica_ecn_outcome(kind, probability, queue)
        if outcome is None:
            raise ModelError(f"replica of queue {queue} on its ramp at probability {probability}: the test "
                             f"gives no outcome")
        return bool(outcome)

    def _replica_mark(self, entry, probability):
        """A kept replica, or the one replica of an R = 1 packet, on its marking ramp. A
        certain mark of an R = 1 packet counts as a unicast packet's does, at its admission."""
        entry.probability = probability
        if probability <= 1:
            entry.ce = 0
        elif probability >= ECN_ONE and not isinstance(entry, Replica):
            entry.ce = 1
            self._event(ECN_MARK)
        elif probability >= ECN_ONE:
            entry.ce = 0
            self.resolve_mark(entry, True)
        else:
            entry.ecn_pending = (ECN_MARK, probability)
            entry.ce = None

    def spare_cycles(self, first, last, lane=0):
        """Cycles from first to last without a unicast append of the lane."""
        appends = self.unicast_appends[lane]
        return sum(1 for cycle in range(first, last + 1) if cycle not in appends)

    def replication_end(self):
        """Latest cycle by which every replica received so far is in its queue, or None
        without multicast packets. Each lane's replicator appends its own packets' replicas,
        one per cycle without a unicast append of that lane."""
        ends = []
        for lane in range(self.lanes):
            appends = self.unicast_appends[lane]
            end = None
            for packet in sorted((packet for packet in self.mcast.values()
                                  if packet.eop_cycle is not None and packet.lane == lane),
                                 key=lambda packet: packet.eop_cycle):
                cycle = packet.eop_cycle + APPEND_LATENCY + REPLICATOR_SLACK
                if end is not None:
                    cycle = max(cycle, end + 1)
                left = packet.rcount
                while True:
                    if cycle not in appends:
                        left -= 1
                        if not left:
                            break
                    cycle += 1
                end = cycle
            if end is not None:
                ends.append(end)
        return max(ends) if ends else None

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
            if self.first_fails:
                packet.charged = False
            else:
                packet.queue_shared = cells
                occ.queue_shared[packet.queue] += cells
                self._charge_group(packet.group, cells, verdict.headroom, packet)
                self._xoff_admitted(packet.group, ingress_free)
            self._count_ecn_drops(verdict)
            if packet.queue in verdict.marks:
                self._replica_mark(packet, verdict.marks[packet.queue])
            self.mcast_stats["single_replica"] += 1
            return packet
        packet = McastPacket(pid=self.next_pid, src_port=beat.src_port, pri=beat.pri, tc=beat.tc,
                             length=beat.length, queues=list(verdict.queues), lossless=verdict.lossless,
                             headroom=verdict.headroom, decision_cycle=self.clock(),
                             maybe_dropped=verdict.maybe_dropped, drop_kind=verdict.drop_kind,
                             id_charge=verdict.id_charge, ids_held=len(verdict.queues))
        self.next_pid += 1
        packet.releases = [0] * cells
        packet.at_egress = [0] * cells
        packet.replicas = [Replica(packet, queue) for queue in packet.queues]
        self.mcast[packet.pid] = packet
        self.decisions.append(packet)
        if self.first_fails:
            # Never charged, and it takes no replica ids
            packet.charged = False
            packet.ids_held = 0
            for replica in packet.replicas:
                replica.id_held = False
        else:
            for queue in packet.queues:
                occ.queue_shared[queue] += cells
            self._charge_group(packet.group, cells, verdict.headroom, None)
            self._charge_ids(packet.group, packet.rcount, verdict.id_charge)
            if verdict.id_split_unsure:
                self.id_split_unsure.add(packet.group)
                self.mcast_stats["id_split_unsure"] += 1
            if verdict.id_charge == HEADROOM_IDS:
                self.mcast_stats["id_headroom"] += 1
            self._xoff_admitted(packet.group, ingress_free)
        self._count_ecn_drops(verdict)
        for replica in packet.replicas:
            if replica.queue in verdict.marks:
                self._replica_mark(replica, verdict.marks[replica.queue])
        self.mcast_stats["admitted"] += 1
        if verdict.maybe_dropped:
            self.mcast_stats["maybe_dropped"] += 1
        return packet

    def _count_ecn_drops(self, verdict):
        """Replicas dropped on their ramp by a packet that keeps others count only in their
        queues' drop counters."""
        self.mcast_stats["replica_ecn_drops"] += len(verdict.ecn_dropped)

    def resolve_mark(self, entry, marked):
        """A replica's mark as egr_ce shows it. CNT_ECN_MARK counts its packet once."""
        if not isinstance(entry, Replica):
            return super().resolve_mark(entry, marked)
        entry.ecn_pending = None
        entry.ce = int(marked)
        if marked and not entry.packet.mark_counted:
            entry.packet.mark_counted = True
            self._event(ECN_MARK)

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
                self.unicast_appends[self.lane].add(packet.eop_cycle + APPEND_LATENCY)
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
            packet.lane = self.lane
            for replica in packet.replicas:
                self.pending[replica.queue].append(replica)
                self.unpopped_replicas[packet.group][replica.queue] += 1
            self._ids_changed()
            self.open = None
        return []

    def _fail(self, open_packet):
        """A multicast packet failing in its beats: the whole charge reversed at once, its
        cells freed uncharged with a unicast tag, no replica appended."""
        packet = open_packet.packet
        if not isinstance(packet, McastPacket):
            return super()._fail(open_packet)
        self._unadmit(packet)
        # Every id at once, by the return rule, and seen by the next decision
        held, packet.ids_held = packet.ids_held, 0
        if held:
            self._return_ids(packet.group, held, seen_late=False)
        self.mcast_stats["failed"] += 1
        self._xoff_changed()

    def _unadmit(self, packet):
        cells = packet.ncells
        if packet.charged:
            for replica in packet.replicas:
                if not replica.popped:
                    self.occ.queue_depart(replica.queue, cells)
            self.occ.group_depart(packet.group, 0, cells)
        for cell in packet.cells:
            self._take(cell, ("packet", packet.pid), None)
        for replica in packet.replicas:
            if replica in self.pending[replica.queue]:
                self.pending[replica.queue].remove(replica)
                if replica.id_held:
                    self.unpopped_replicas[packet.group][replica.queue] -= 1
            replica.id_held = False
        del self.mcast[packet.pid]
        self._ids_changed()

    def _uncharge_ids(self, packet):
        """A packet that was never admitted: its own charge taken back."""
        group = packet.group
        held, packet.ids_held = packet.ids_held, 0
        if packet.id_charge == SHARED_IDS:
            from_shared = min(held, self.id_shared[group])
            self.id_shared[group] -= from_shared
            self.id_headroom[group] -= held - from_shared
        else:
            from_headroom = min(held, self.id_headroom[group])
            self.id_headroom[group] -= from_headroom
            self.id_shared[group] -= held - from_headroom
        if self.id_shared[group] < 0 or self.id_headroom[group] < 0:
            raise ModelError(f"group {group} holds fewer replica ids than a dropped packet took")
        self._ids_changed()

    # Packets admission may have dropped

    def resolve(self, packet, dropped):
        if not packet.maybe_dropped:
            return
        packet.maybe_dropped = False
        if not dropped:
            return
        packet.dropped = True
        self.events[Event.ADMIT] -= 1
        if packet.mark_counted:
            self.events[ECN_MARK] -= 1
        self._event(packet.drop_kind)
        self.mcast_stats["dropped"] += 1
        self.mcast_stats["admitted"] -= 1
        self._unadmit(packet)
        self._uncharge_ids(packet)
        for entry in self.open_packets():
            if entry.packet is packet:
                # The rest of its beats were dropped beats
                entry.decision = Event.MCAST
                entry.packet = None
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
            if isinstance(entry, Replica) or ended is None:
                continue
            # In one cycle lane 0's unicast append comes before any replica of lane 1's packet
            if (ended, entry.lane) < (replica.packet.eop_cycle, replica.packet.lane):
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
            # Each lane's replicator appends in its own order, so each lane has a replica head
            doubtful = []
            heads = [entry.cells[0] for entry in (unicast,) if entry is not None]
            for lane in range(self.lanes):
                lane_doubtful = []
                replicas = [entry for entry in pending if isinstance(entry, Replica) and entry.packet.lane == lane]
                heads += [entry.cells[0] for entry in replicas[:1]]
                for entry in replicas:
                    if entry.cells[0] == cell:
                        chosen = entry
                        break
                    if not entry.packet.maybe_dropped:
                        break
                    lane_doubtful.append(entry.packet)
                if chosen is not None:
                    doubtful = lane_doubtful
                    break
            if chosen is None:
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
        if isinstance(chosen, Replica):
            self._replica_popped(chosen)
        self.in_progress[port] = chosen
        return chosen

    def pop(self, queue):
        packet = super().pop(queue)
        if isinstance(packet, Replica):
            self._replica_popped(packet)
        return packet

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
        self._count_release(packet, index, returned=True)

    def _count_release(self, packet, index, returned=False):
        """One release of a multicast cell; the R-th frees it and takes it off its group.
        returned: the release came on rel_valid."""
        packet.releases[index] += 1
        if packet.releases[index] > packet.rcount:
            raise ModelError(f"cell {packet.cells[index]} released {packet.releases[index]} times, "
                             f"R = {packet.rcount}")
        if packet.releases[index] == packet.rcount:
            self._take(packet.cells[index], ("packet", packet.pid), None)
            if returned:
                self._released(packet.group, 0)
            else:
                self.occ.group_depart(packet.group, 0, 1)
            self._xoff_changed()
            if all(count == packet.rcount for count in packet.releases):
                self.mcast_stats["freed"] += 1
                del self.mcast[packet.pid]

    def _release_inside(self, replica, index):
        replica.released_inside.add(index)
        self._count_release(replica.packet, index)

    # Queue flush and port down

    def flush(self, queue):
        self.flushing.add(queue)
        self._ids_changed()
        super().flush(queue)

    def settle_flushes(self):
        freed = super().settle_flushes()
        self.flushing.clear()
        self._ids_changed()
        return freed

    def _free_inside(self, packet, first):
        if not isinstance(packet, Replica):
            return super()._free_inside(packet, first)
        if not packet.popped:
            packet.popped = True
            self.occ.queue_depart(packet.queue, packet.ncells)
        self._replica_popped(packet)
        unsent = packet.unsent()
        for index in unsent:
            self._release_inside(packet, index)
        self.mcast_stats["replicas_removed"] += 1
        return len(unsent)

    # XOFF state with the id terms

    def xoff_rules(self, group, limit):
        """Every state the XOFF rule can force for a group (None: kept), over the id counts
        the block may hold."""
        cells = RefModel.xoff_rule(self, group, limit)
        if group not in self._id_bounds()[0]:
            return {combined_xoff_rule(cells, False)}
        rules = set()
        for state in self.id_states(group):
            room = self.id_room(group, state.shared, state.used)
            rules.add(combined_xoff_rule(cells, id_xoff_rule(state.shared, state.headroom, room)))
        if True in rules and False in rules:
            rules.add(None)
        return rules

    def xoff_rule(self, group, limit):
        rules = self.xoff_rules(group, limit)
        return rules.pop() if len(rules) == 1 else None

    def _xoff_changed(self, skip=None):
        ingress_free = self.pool_free()[1]
        occ = self.occ
        for group in range(NUM_GROUPS):
            if group == skip:
                continue
            if not occ.group_shared[group] and not occ.group_headroom[group] and group not in self._id_bounds()[0]:
                if False not in self.xoff[group]:
                    self.xoff[group] = self.xoff[group] | {False}
                continue
            forced = self.xoff_rules(group, self.group_limit(group, ingress_free)) - {None}
            if not forced <= self.xoff[group]:
                self.xoff[group] = self.xoff[group] | forced

    def _xoff_admitted(self, group, ingress_free_before):
        outcomes = set()
        for free in self._arrival_frees(ingress_free_before):
            for forced in self.xoff_rules(group, self.group_limit(group, free)):
                outcomes |= self.xoff[group] if forced is None else {forced}
        self.xoff[group] = outcomes
        self._xoff_changed(skip=group)

    def settle_xoff(self):
        ingress_free = self.pool_free()[1]
        for group in range(NUM_GROUPS):
            rules = self.xoff_rules(group, self.group_limit(group, ingress_free))
            if None not in rules:
                self.xoff[group] = set(rules)
            else:
                self.xoff[group] = self.xoff[group] | (rules - {None})

    # Expected observations

    def port_receiving(self, port):
        for entry in self.open_packets():
            packet = entry.packet
            if packet is None:
                continue
            if port in (packet.ports if isinstance(packet, McastPacket) else [packet.port]):
                return True
        return False

    def replicas_waiting(self):
        return sum(1 for queue in self.pending for entry in queue if isinstance(entry, Replica))


class Multicast:
    """Installs the multicast model in an environment and keeps the scoreboard in step.

    Install before the first reset, and before any wrapper of the model or scoreboard.
    """

    def __init__(self, env):
        self.env = env
        env.model = McastModel(env.num_cells, clock=lambda: env.cycle, lanes=env.lanes)
        env.model.release_clock = env.model.clock
        self.model = env.model
        self.model.queue_frozen = self.queue_frozen
        self.pause_changed = {}
        link = env.link
        pause = link.pause

        def pausing(port, tc, on, cycle):
            pause(port, tc, on, cycle)
            self.pause_changed[queue_of(port, tc)] = cycle + link.response_delay

        link.pause = pausing
        scoreboard = env.scoreboard
        on_emit = scoreboard.on_emit
        on_beat = scoreboard.on_beat

        def emitting(cycle, port, cell, sop, eop, length, tc, ce, tag):
            if sop:
                env.model.start_cell = cell
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        def beating(cycle, plan, cell, events, **lane):
            on_beat(cycle, plan, cell, events, **lane)
            if plan.sop and bin(plan.port_mask).count("1") > 1:
                for port in port_list(plan.port_mask):
                    scoreboard.touched_queues.add(queue_of(port, plan.tc))

        scoreboard.on_emit = emitting
        scoreboard.on_beat = beating
        scoreboard.expected_drained = self.expected_drained

    def queue_frozen(self, queue):
        """No replica of the queue can have left unseen: its class has been paused long
        enough for a packet picked before the pause to start leaving, and nothing else pops
        it (flush, port down, aging, a pause storm)."""
        env = self.env
        model = env.model
        port, tc = divmod(queue, NUM_CLASSES)
        since = self.pause_changed.get(queue)
        if since is None or not (env.link.level >> queue) & 1 or env.cycle - since < FROZEN_CYCLES:
            return False
        if not model.config.port_up(port) or env.egress.ports[port].mode != "fast" or queue in model.flushing:
            return False
        live = model.shadow.live
        return live[regs.age_limit(tc)] == 0 and live[regs.WD_TIMEOUT] == 0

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
        """Settle the packets in doubt from CNT_MCAST and CNT_LOSSLESS_DROP when a count
        leaves one answer."""
        model = self.env.model
        for kind, index in ((Event.MCAST, Event.MCAST), (LOSSLESS_DROP, regs.CNT_LOSSLESS_DROP)):
            doubtful = [packet for packet in model.mcast.values() if packet.maybe_dropped and packet.drop_kind == kind]
            if not doubtful:
                continue
            dropped = await self.env.apb.read_ok(regs.counter(index)) - model.events[kind]
            if dropped == 0:
                for packet in doubtful:
                    model.resolve(packet, False)
            elif dropped == len(doubtful):
                for packet in doubtful:
                    model.resolve(packet, True)
            elif 0 < dropped < len(doubtful):
                raise ScoreboardError(f"{dropped} of the {len(doubtful)} multicast packets in doubt were dropped "
                                      f"({kind}), and the ports do not show which")

    async def held(self, queues="certain", groups="all", admission=None, limit=20_000):
        """Quiet point with traffic stopped and the queues left as they are, with the
        ownership check. queues "certain" takes the queues whose order is settled."""
        env = self.env
        await env.wait_until(env.ingress.idle, limit, "end of enqueue")
        # A queue's packet count shows only the replicas appended
        end = env.model.replication_end()
        if end is not None:
            await env.wait_until(lambda: env.cycle > end, limit, "every replica appended")
        await env.wait_until(lambda: env.cycle - env.egress.last_emit_cycle > 64 and not env.egress.releases,
                             limit, "no emission for 64 cycles")
        await self.resolve_by_counter()
        if queues == "certain":
            queues = certain_queues(env.model)
        await (admission or env).quiet(drain=False, limit=limit, queues=queues, groups=groups)
        await check_ownership(env, synced=None if queues == "all" else queues)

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
    """Queues whose packet order is settled: no unicast packet waits behind a replica, and
    the replicas come from one lane."""
    queues = []
    for queue, entries in enumerate(model.pending):
        replica_seen = False
        settled = True
        replica_lanes = set()
        for entry in entries:
            if isinstance(entry, Replica):
                replica_seen = True
                replica_lanes.add(entry.packet.lane)
            elif replica_seen:
                settled = False
                break
        # Replicas of the two lanes' replicators may be appended in either order
        if settled and len(replica_lanes) < 2:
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


async def check_ids(env, synced=None):
    """At a quiet point: G_MC_IDS_USED of every group and MC_IDS_USED against the model.
    synced lists the queues whose pops the quiet point has applied (None for all); a
    replica in another queue may have been popped, giving its id back. A group whose split
    between shared and headroom is open is checked on its total and then takes the split
    read when nothing else is open."""
    model = env.model
    apb = env.apb
    problems = []
    lowest_used = highest_used = 0
    for group in range(NUM_GROUPS):
        shared, headroom = model.id_counts(group)
        open_pops = sum(count for queue, count in model.unpopped_replicas[group].items()
                        if synced is not None and queue not in synced)
        word = await apb.read_ok(regs.g_mc_ids_used(group))
        seen = split_ids_word(word)
        if word & ~MC_IDS_WORD_MASK:
            problems.append(f"G_MC_IDS_USED{group} is 0x{word:08x}, with bits outside SHARED and HEADROOM")
        allowed = [return_ids(shared, headroom, count) for count in range(open_pops + 1)]
        unsure = group in model.id_split_unsure
        if unsure:
            matches = any(sum(seen) == sum(counts) for counts in allowed)
            highest_used += shared + headroom
        else:
            matches = seen in allowed
            lowest_used += allowed[-1][0]
            highest_used += shared
        if not matches:
            problems.append(f"G_MC_IDS_USED{group} (shared, headroom) {seen}, expected {allowed[0]}"
                            + (f" less up to {open_pops} ids of replicas that may have left" if open_pops else "")
                            + (" in any split" if unsure else ""))
        elif unsure and not open_pops:
            env.log.info("group %d: open id split (%d, %d) settled as read, %s", group, shared, headroom, seen)
            model.id_shared[group], model.id_headroom[group] = seen
            model.id_split_unsure.discard(group)
            model._ids_changed()
    used = await apb.read_ok(regs.MC_IDS_USED)
    if synced is None and not model.id_split_unsure:
        if used != model.ids_used():
            problems.append(f"MC_IDS_USED: read {used}, expected {model.ids_used()}")
    elif not lowest_used <= used <= highest_used:
        problems.append(f"MC_IDS_USED: read {used}, expected {lowest_used} to {highest_used}")
    if problems:
        raise ScoreboardError(f"replica ids at cycle {env.cycle}:\n  " + "\n  ".join(problems))
    return used


async def check_ownership(env, synced=None):
    """At a quiet point: the ownership invariant, and FREE_CELLS equal to NUM_CELLS less the
    cells held anywhere, a multicast cell once. With the multicast model, the replica ids
    as well."""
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
    if isinstance(env.model, McastModel):
        used = await check_ids(env, synced)
        env.log.info("replica ids at cycle %d: %d shared in all groups, %d held by the model", env.cycle, used,
                     env.model.ids_held())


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

    def _destination(self, flow):
        return {"port_mask": self._mask(flow)}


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
    unicast append and the replicator finds no spare cycle. Plans put in front go first.

    With two lanes the source ports take turns between even and odd, so each lane gets half
    the packets. Otherwise one lane's backlog stops the pulls while the other lane runs dry."""

    def __init__(self, factory, ports, tc=0, lanes=1):
        self.factory = factory
        self.ports = list(ports)
        self.tc = tc
        self.lanes = lanes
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
        src_port = port if self.lanes == 1 else port - port % self.lanes + self.count % self.lanes
        self.count += 1
        return self.factory.packet(64, port=port, tc=self.tc, src_port=src_port, pri=0)



class EgressPoolGate:
    """Packets in their order, each handed to the ingress agent only while all its replicas
    and those of the packets still waiting for their first beat fit in the egress pool, as
    the model counts it.

    The model learns of a pop only when the replica starts to leave, so at the pool's edge
    a lossy multicast packet can keep more replicas in the block than in the model. Tests
    that are not about that edge use this to stay clear of it on a small build."""

    def __init__(self, env, packets):
        self.env = env
        self.packets = deque(packets)
        self.held_back = 0

    @staticmethod
    def cells(plans):
        first = plans[0]
        return cells_of_len(first.length) * bin(first.port_mask).count("1")

    def _waiting(self):
        ingress = self.env.ingress
        plans = list(ingress.plans)
        plans += [entry[0] for entry in getattr(ingress, "currents", [ingress.current]) if entry is not None]
        return sum(self.cells([plan]) for plan in plans if plan.sop)

    def __iter__(self):
        return self

    def __next__(self):
        if not self.packets:
            raise StopIteration
        model = self.env.model
        if model.occ.egress_used() + self._waiting() + self.cells(self.packets[0]) > model.config.egress_pool:
            self.held_back += 1
            return []
        return self.packets.popleft()


def send_within_egress_pool(env, packets):
    """Packets (each a list of plans) sent at once when all their replicas fit in the
    egress pool beside what it holds, otherwise through an EgressPoolGate, which is
    returned."""
    total = sum(EgressPoolGate.cells(plans) for plans in packets)
    if env.model.occ.egress_used() + total <= env.model.config.egress_pool:
        for plans in packets:
            env.ingress.send(plans)
        return None
    gate = EgressPoolGate(env, packets)
    env.ingress.source = gate
    return gate


async def start_multicast(dut, seed, mode, max_cycles=150_000):
    """Environment with the multicast model, initialised, every port of a mode enabled."""
    env = LtmEnv(dut, seed=seed, max_cycles=max_cycles)
    multicast = Multicast(env)
    await env.start_and_init()
    await env.bring_up(mode)
    return env, multicast
