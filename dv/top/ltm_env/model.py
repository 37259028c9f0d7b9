"""Transaction-level reference model of Ludza-TM buffer accounting and queueing.

The model sees the block through transactions only (allocations, accepted
enqueue beats, emitted cells, releases, register writes). It has no simulator
dependency, so it can be exercised on its own.
"""
from collections import Counter, deque
from contextlib import contextmanager
from dataclasses import dataclass, field, replace

from . import regs
from .partition import reset_ingress_pool
from .params import (MAX_PKT_BYTES, NUM_GROUPS, NUM_PORTS, NUM_PRIS, NUM_QUEUES,
                     RESET_CREDIT_DEPTH, MIN_QUANTUM, Event, Mode, Tag,
                     cells_of_len, group_of, lane_of_port, ports_of_mode, queue_of, reset_mode)


class ModelError(AssertionError):
    pass


# Admission outcomes that have no entry in Event (event counters 12 to 14)
LOSSLESS_DROP = "LOSSLESS_DROP"
ECN_MARK = "ECN_MARK"
ECN_DROP = "ECN_DROP"
# A packet on the enqueue lane of the other parity of its source port (two-lane build)
WRONG_LANE = "WRONG_LANE"
# Decisions made before the pause-storm rule
BEFORE_STORM = (Event.BAD_LEN, Event.EMPTY_MASK, Event.PORT_DOWN, Event.DISCARD, WRONG_LANE)

# Probability units of the ECN ramp, and the value that always marks
ECN_ONE = 65536

# A first beat accepted in cycle t is decided with the releases on rel_valid up to t - 2
RELEASE_SEEN_AFTER = 2


# Status bits of INT_STATUS
STATUS_BIT = {
    "POOL_EXHAUSTED": 0,
    Event.NO_SOP: 1,
    Event.SOP_INSIDE: 2,
    Event.CELL_COUNT: 3,
    Event.BAD_LEN: 4,
    Event.EMPTY_MASK: 5,
    Event.PORT_DOWN: 6,
    Event.MCAST: 7,
    "CREDIT_OVER": 8,
    "REL_EARLY": 9,
    "CREDIT_EARLY": 10,
    "LOSSLESS_DROP": 11,
    "STORM": 12,
}


@dataclass
class Config:
    mode: Mode = Mode.M2X100G
    port_enable: int = 0
    credit_depth: list = field(default_factory=lambda: [RESET_CREDIT_DEPTH] * NUM_PORTS)
    weight: list = field(default_factory=lambda: [1] * NUM_QUEUES)
    quantum: int = MIN_QUANTUM
    # Live admission and PFC settings, as after reset; the pools are sized by the model
    egress_pool: int = None
    ingress_pool: int = None
    queue_min: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    queue_alpha: list = field(default_factory=lambda: [regs.ALPHA_NO_LIMIT] * NUM_QUEUES)
    group_alpha: list = field(default_factory=lambda: [regs.ALPHA_NO_LIMIT] * NUM_GROUPS)
    headroom: list = field(default_factory=lambda: [0] * NUM_GROUPS)
    xon_hyst: list = field(default_factory=lambda: [0] * NUM_GROUPS)
    ecn_kmin: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_kmax: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_pmax: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_slope: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_ctrl: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    lossless: list = field(default_factory=lambda: [0] * NUM_PORTS)
    pfc_quanta: list = field(default_factory=lambda: [regs.RESET_PFC_QUANTA] * NUM_PORTS)
    pfc_refresh: list = field(default_factory=lambda: [regs.RESET_PFC_REFRESH] * NUM_PORTS)

    def port_up(self, port):
        return bool((self.port_enable >> port) & 1) and port < ports_of_mode(self.mode)

    def is_lossless(self, src_port, pri):
        return bool((self.lossless[src_port] >> pri) & 1)


def alpha_limit(code, free):
    """Dynamic shared limit of an alpha code over a pool's free count, None for no limit."""
    if code == regs.ALPHA_NO_LIMIT:
        return None
    return (free << code) >> 7


def fails_at_first_beat(beat):
    """A single beat whose length needs more cells, or a one-cell first beat without eop."""
    cells = cells_of_len(beat.length)
    return bool((beat.eop and cells > 1) or (not beat.eop and cells == 1))


def ecn_probability(occupancy, kmin, kmax, pmax, slope):
    """Marking probability in 1/65536 for a queue count seen by a decision."""
    if occupancy < kmin:
        return 0
    if occupancy < kmax:
        return min((occupancy - kmin) * slope, pmax)
    return ECN_ONE


# Shadowed registers of the admission and PFC settings: Config field and index of each
def _shadow_fields():
    fields = {regs.EGRESS_POOL: ("egress_pool", None), regs.INGRESS_POOL: ("ingress_pool", None)}
    for queue in range(NUM_QUEUES):
        fields[regs.q_min(queue)] = ("queue_min", queue)
        fields[regs.q_alpha(queue)] = ("queue_alpha", queue)
        fields[regs.ecn_kmin(queue)] = ("ecn_kmin", queue)
        fields[regs.ecn_kmax(queue)] = ("ecn_kmax", queue)
        fields[regs.ecn_pmax(queue)] = ("ecn_pmax", queue)
        fields[regs.ecn_slope(queue)] = ("ecn_slope", queue)
        fields[regs.ecn_ctrl(queue)] = ("ecn_ctrl", queue)
    for group in range(NUM_GROUPS):
        fields[regs.g_alpha(group)] = ("group_alpha", group)
        fields[regs.g_headroom(group)] = ("headroom", group)
        fields[regs.g_xon_hyst(group)] = ("xon_hyst", group)
    for port in range(NUM_PORTS):
        fields[regs.lossless(port)] = ("lossless", port)
        fields[regs.pfc_quanta(port)] = ("pfc_quanta", port)
        fields[regs.pfc_refresh(port)] = ("pfc_refresh", port)
    return fields


SHADOW_FIELDS = _shadow_fields()
ALPHA_ADDRS = ({regs.q_alpha(queue) for queue in range(NUM_QUEUES)}
               | {regs.g_alpha(group) for group in range(NUM_GROUPS)})
MASK_WIDTH = {}
for _port in range(NUM_PORTS):
    MASK_WIDTH[regs.lossless(_port)] = 8
    MASK_WIDTH[regs.strict_classes(_port)] = 8
for _queue in range(NUM_QUEUES):
    MASK_WIDTH[regs.ecn_ctrl(_queue)] = 2
LOW_BOUND = {regs.AGE_TICK: 64}
for _port in range(NUM_PORTS):
    LOW_BOUND[regs.pfc_refresh(_port)] = 1
    LOW_BOUND[regs.guar_period(_port)] = 1
    LOW_BOUND[regs.p_shape_burst(_port)] = 1
for _queue in range(NUM_QUEUES):
    LOW_BOUND[regs.q_shape_burst(_queue)] = 1


class ShadowRegisters:
    """Shadow and live copies of every shadowed register, by address, with the write rules."""

    def __init__(self, num_cells, lanes=1):
        self.registers = {reg.addr: reg for reg in regs.register_list(num_cells, lanes) if reg.shadowed}
        self.shadow = {addr: reg.reset for addr, reg in self.registers.items()}
        self.live = dict(self.shadow)

    def stored(self, addr, value):
        """Value a write leaves in the shadow copy, or None when the write is refused."""
        if addr in MASK_WIDTH:
            value &= (1 << MASK_WIDTH[addr]) - 1
            if addr in SHADOW_FIELDS and SHADOW_FIELDS[addr][0] == "lossless":
                if bin(value).count("1") > regs.MAX_LOSSLESS_BITS:
                    return None
            return value
        if addr in ALPHA_ADDRS:
            return value if value <= regs.ALPHA_MAX_CODE or value == regs.ALPHA_NO_LIMIT else None
        register = self.registers[addr]
        if value < LOW_BOUND.get(addr, 0) or value > register.high:
            return None
        return value

    def write(self, addr, value):
        value = self.stored(addr, value)
        if value is None:
            return False
        self.shadow[addr] = value
        return True

    def commit(self):
        self.live = dict(self.shadow)


@dataclass
class Beat:
    cell: int
    sop: int = 1
    eop: int = 1
    length: int = 64
    src_port: int = 0
    pri: int = 0
    tc: int = 0
    port_mask: int = 1
    ect: int = 0
    discard: int = 0


@dataclass
class Packet:
    pid: int
    queue: int
    src_port: int
    pri: int
    length: int
    ect: int = 0
    ce: int = 0
    cells: list = field(default_factory=list)
    # Charge record
    queue_resv: int = 0
    queue_shared: int = 0
    group_resv: int = 0
    group_shared: int = 0
    group_headroom: int = 0
    popped: bool = False
    emitted: int = 0
    serial: int = None
    flushed: bool = False
    lossless: bool = False
    # Outcomes still to be seen at the ports: a mark as (kind, probability), and the
    # drop (ECN or lossless) that the decision may have made instead of the admission
    ecn_pending: tuple = None
    pending_drop: str = None
    # ECN probability seen by the decision, in 1/65536
    probability: int = 0
    # Enqueue lane and acceptance cycle of the first beat
    lane: int = 0
    first_cycle: int = None
    # False for a packet that fails at its own first beat
    charged: bool = True

    @property
    def ncells(self):
        return cells_of_len(self.length)

    @property
    def port(self):
        return self.queue // 8

    @property
    def tc(self):
        return self.queue % 8

    @property
    def group(self):
        return group_of(self.src_port, self.pri)

    @property
    def resv_cells(self):
        return self.group_resv

    def tag(self, index):
        return Tag(src_port=self.src_port, pri=self.pri, resv=int(index < self.resv_cells))


@dataclass
class Verdict:
    """Outcome of the threshold and ECN checks of one packet."""
    decision: object
    resv: int = 0
    shared: int = 0
    headroom: bool = False
    lossless: bool = False
    occupancy: int = 0
    probability: int = 0
    ecn: str = None
    # A drop the block may have made instead, for decisions too close to call
    maybe_drop: str = None
    ecn_near: bool = False


@dataclass
class LaneCounts:
    """The counts both lanes share, as the model holds them."""
    queue_shared: list
    queue_resv: list
    ingress: int
    ids_used: int = 0
    ids_held: int = 0


@dataclass
class LaneOverlay:
    """What lane 1's decision adds to the model's counts for lane 0's beat of its cycle.
    Lane 0's first beat counts at its largest charge in place of the exact one the model
    applied, except for the reserved split and for the limit of the queue lane 0 was admitted
    into while lane 1 takes reserved cells there, and a reversal lane 0 made in that cycle is
    not seen yet."""
    # Shared and reserved cells per queue
    queues: dict = field(default_factory=dict)
    resv: dict = field(default_factory=dict)
    egress: int = 0
    ingress: int = 0
    # Replica ids, in the shared ids of all groups and in every id held
    ids_used: int = 0
    ids_held: int = 0
    # Queue that lane 0 admitted its unicast packet into
    admitted: int = None

    def queue_extra(self, queue):
        return self.queues.get(queue, 0)

    def resv_extra(self, queue):
        return self.resv.get(queue, 0)


@dataclass
class OpenPacket:
    decision: Event
    expected: int
    packet: Packet = None
    beats: int = 0


class Occupancy:
    """Both views of occupancy, in cells."""

    def __init__(self):
        self.queue_resv = [0] * NUM_QUEUES
        self.queue_shared = [0] * NUM_QUEUES
        self.group_resv = [0] * NUM_GROUPS
        self.group_shared = [0] * NUM_GROUPS
        self.group_headroom = [0] * NUM_GROUPS

    def egress_used(self):
        return sum(self.queue_shared)

    def ingress_used(self):
        return sum(self.group_shared)

    def queue_depart(self, queue, cells):
        """Shared first, then reserved."""
        from_shared = min(cells, self.queue_shared[queue])
        self.queue_shared[queue] -= from_shared
        self.queue_resv[queue] -= cells - from_shared
        if self.queue_resv[queue] < 0:
            raise ModelError(f"queue {queue} occupancy below zero")

    def group_depart(self, group, resv, cells):
        """Reserved cells from reserved, the rest from headroom first, then shared."""
        self.group_resv[group] -= resv
        rest = cells - resv
        from_headroom = min(rest, self.group_headroom[group])
        self.group_headroom[group] -= from_headroom
        self.group_shared[group] -= rest - from_headroom
        if self.group_resv[group] < 0 or self.group_shared[group] < 0:
            raise ModelError(f"group {group} occupancy below zero")


class RefModel:
    """Expected state of the block, advanced by observed transactions."""

    def __init__(self, num_cells, lanes=1):
        self.num_cells = num_cells
        self.lanes = lanes
        self.config = Config()
        self.next_pid = 0
        # Optional callable (kind, probability, packet) giving the ECN outcome when the
        # probability is neither 0 nor certain; None leaves it to be resolved from the ports
        self.ecn_outcome = None
        # Groups whose headroom decisions within this many cells of the limit are left to
        # the ports, for traffic where departures land a few cycles apart from the model
        self.lenient = {}
        # Likewise ECN outcomes of counts within this many cells of a ramp edge
        self.ecn_margin = None
        # Cycle of the transaction at hand, set by a testbench that runs the block. Without
        # it every release is seen by the next decision.
        self.release_clock = None
        self.reset()

    def reset(self):
        """State after a reset of the block; register values return to reset."""
        self.config = Config(mode=reset_mode(self.lanes), egress_pool=self.num_cells,
                             ingress_pool=reset_ingress_pool(self.num_cells, self.lanes))
        self.shadow = ShadowRegisters(self.num_cells, self.lanes)
        self.verdict = None
        self.xoff = [{False} for _ in range(NUM_GROUPS)]
        self.peak_headroom = [0] * NUM_GROUPS
        self.owner = {}
        self.pending = [deque() for _ in range(NUM_QUEUES)]
        self.in_progress = [None] * NUM_PORTS
        self.opens = [None] * self.lanes
        self.lane = 0
        self.lane0_first = None
        self.last_decision = None
        # Arriving mask of the first beat at hand, when a hook took ports out of it
        self.first_mask = None
        self.first_fails = False
        # (queue, reserved cells) of the unicast charge made by the beat at hand
        self.lane_resv = None
        self.beat_cycle = None
        self.overlay = None
        self.wrong_lane_status = False
        self.occ = Occupancy()
        # Recent releases on rel_valid as (cycle, group, shared cells, headroom cells)
        self.recent_releases = deque()
        self.events = Counter()
        self.status = 0
        self.rel_early = 0
        self.credit_early = 0
        self.packets = {}
        self.delivered_bytes = [0] * NUM_QUEUES
        self.aged = 0

    @property
    def open(self):
        """Packet being received on the lane of the beat at hand."""
        return self.opens[self.lane]

    @open.setter
    def open(self, value):
        self.opens[self.lane] = value

    def open_packets(self):
        return [entry for entry in self.opens if entry is not None]

    # Event bookkeeping

    def _event(self, event):
        self.events[event] += 1
        if event in STATUS_BIT:
            self.status |= 1 << STATUS_BIT[event]
        if event == WRONG_LANE:
            self.wrong_lane_status = True

    def set_status(self, name):
        self.status |= 1 << STATUS_BIT[name]

    def clear_status(self, mask):
        self.status &= ~mask
        if mask & regs.INT_WRONG_LANE:
            self.wrong_lane_status = False

    def before_init(self, releases, credits):
        """Releases and credit pulses seen before init_done are ignored and counted."""
        self.rel_early += releases
        self.credit_early += credits
        if releases:
            self.set_status("REL_EARLY")
        if credits:
            self.set_status("CREDIT_EARLY")

    # Ownership

    def _take(self, cell, expected, holder):
        seen = self.owner.get(cell)
        if seen != expected:
            raise ModelError(f"cell {cell} is held by {seen}, expected {expected}")
        if holder is None:
            del self.owner[cell]
        else:
            self.owner[cell] = holder

    def on_alloc(self, cell):
        if not 0 <= cell < self.num_cells:
            raise ModelError(f"allocated cell {cell} is out of range")
        holder = self.owner.get(cell)
        if isinstance(holder, tuple) and holder[1] in self.packets:
            packet = self.packets[holder[1]]
            # A cell handed out again shows the block has freed its packet: a flushed one,
            # or one whose decision the model left open and the block dropped
            if packet.pending_drop is not None:
                self.resolve_drop(packet, True)
            else:
                self._freed_early(packet)
        if cell in self.owner:
            raise ModelError(f"allocated cell {cell} is still held by {self.owner[cell]}")
        self.owner[cell] = "ingress"

    def drop_ingress(self, cells):
        """The ingress side forgets pointers it held (after a reset of the block)."""
        for cell in cells:
            self.owner.pop(cell, None)

    # Enqueue stream

    def decide(self, beat):
        if beat.length == 0 or beat.length > MAX_PKT_BYTES:
            return Event.BAD_LEN
        if beat.port_mask == 0:
            return Event.EMPTY_MASK
        if bin(beat.port_mask).count("1") > 1:
            # Ports that are down leave the mask first; this model replicates nothing, so a
            # mask with two ports left needs the multicast model (multicast.McastModel)
            if not any(beat.port_mask >> port & 1 and self.config.port_up(port)
                       for port in range(NUM_PORTS)):
                return Event.PORT_DOWN
            raise ModelError("a multicast mask with two ports up needs the multicast model")
        port = beat.port_mask.bit_length() - 1
        if not self.config.port_up(port):
            return Event.PORT_DOWN
        if beat.discard:
            return Event.DISCARD
        self.verdict = self.admission(beat, queue_of(port, beat.tc))
        return self.verdict.decision

    # Admission thresholds and ECN

    def pool_free(self, overlay=None):
        """Free counts of the egress and the ingress shared pool, never below zero.

        The two-lane block leaves the decision cycle's pops out of its egress free count and
        takes pops off EGRESS_USED one cycle late. The model learns of a pop only when the
        packet's first cell leaves, later than either, so it needs no rule of its own for
        them, and tests keep lossy traffic near the egress pool to held queues."""
        config = self.config
        egress_extra, ingress_extra = (0, 0) if overlay is None else (overlay.egress, overlay.ingress)
        return (max(0, config.egress_pool - self.occ.egress_used() - egress_extra),
                max(0, config.ingress_pool - self.occ.ingress_used() - ingress_extra))

    def group_limit(self, group, ingress_free=None):
        if ingress_free is None:
            ingress_free = self.pool_free()[1]
        return alpha_limit(self.config.group_alpha[group], ingress_free)

    def admission(self, beat, queue):
        """Split, pool checks, headroom and the ECN ramp of a packet reaching them."""
        config = self.config
        occ = self.occ
        group = group_of(beat.src_port, beat.pri)
        cells = cells_of_len(beat.length)
        resv_seen = occ.queue_resv[queue] + (self.overlay.resv_extra(queue) if self.overlay else 0)
        resv = min(cells, max(0, config.queue_min[queue] - resv_seen))
        shared = cells - resv
        lossless = config.is_lossless(beat.src_port, beat.pri)
        verdict = Verdict(decision=Event.ADMIT, resv=resv, shared=shared, lossless=lossless)

        if shared:
            overlay = self.overlay
            egress_free, ingress_free = self.pool_free(overlay)
            queue_limit = alpha_limit(config.queue_alpha[queue], egress_free)
            # Lane 0's packet admitted into this queue counts at its exact charge while this
            # packet still takes reserved cells
            exact = overlay is None or (resv and overlay.admitted == queue)
            queue_seen = occ.queue_shared[queue] + (0 if exact else overlay.queue_extra(queue))
            queue_ok = ((queue_limit is None or queue_seen + shared <= queue_limit)
                        and shared <= egress_free)
            group_limit = alpha_limit(config.group_alpha[group], ingress_free)
            group_ok = ((group_limit is None or occ.group_shared[group] + shared <= group_limit)
                        and shared <= ingress_free)
            if not lossless and not (queue_ok and group_ok):
                verdict.decision = Event.THRESHOLD
                return verdict
            margin = self.lenient.get(group) if lossless else None
            if margin is not None:
                # Close calls either way: the group check and the headroom room
                close_group = (group_ok and ((group_limit is not None
                                              and occ.group_shared[group] + shared > group_limit - margin)
                                             or shared > ingress_free - margin))
                need = occ.group_headroom[group] + shared
                if need > config.headroom[group] + margin:
                    close_room = False
                else:
                    close_room = need > config.headroom[group] - margin
                if not group_ok and need > config.headroom[group] + margin:
                    verdict.decision = LOSSLESS_DROP
                    return verdict
                if (close_group or not group_ok) and close_room:
                    verdict.maybe_drop = LOSSLESS_DROP
            if lossless and not group_ok:
                if verdict.maybe_drop is None and occ.group_headroom[group] + shared > config.headroom[group]:
                    verdict.decision = LOSSLESS_DROP
                    return verdict
                verdict.headroom = True

        # ECN ramp on the queue count without the packet
        verdict.occupancy = occ.queue_resv[queue] + occ.queue_shared[queue]
        verdict.probability = ecn_probability(verdict.occupancy, config.ecn_kmin[queue],
                                              config.ecn_kmax[queue], config.ecn_pmax[queue],
                                              config.ecn_slope[queue])
        ctrl = config.ecn_ctrl[queue]
        if self.ecn_margin is not None:
            verdict.ecn_near = (abs(verdict.occupancy - config.ecn_kmin[queue]) <= self.ecn_margin
                                or abs(verdict.occupancy - config.ecn_kmax[queue]) <= self.ecn_margin)
        if beat.ect and ctrl & regs.ECN_CTRL_ENABLE:
            verdict.ecn = ECN_MARK
        elif not beat.ect and not lossless and ctrl & regs.ECN_CTRL_DROP:
            verdict.ecn = ECN_DROP
            outcome = self._ecn_certain(ECN_DROP, verdict.probability, None, verdict.ecn_near)
            if outcome:
                verdict.decision = ECN_DROP
            elif outcome is None:
                verdict.maybe_drop = ECN_DROP
        return verdict

    def _ecn_certain(self, kind, probability, packet, near=False):
        """True or False when the outcome is known, None when a draw decides it or the
        count is too close to a ramp edge to call."""
        if near:
            return None
        # A draw is 1 to 65535 and marks when below the probability
        if probability <= 1:
            return False
        if probability >= ECN_ONE:
            return True
        if self.ecn_outcome is not None:
            return self.ecn_outcome(kind, probability, packet)
        return None

    def resolve_mark(self, packet, marked):
        """Outcome of a pending mark, as seen on egr_ce."""
        packet.ecn_pending = None
        packet.ce = int(marked)
        if marked:
            self._event(ECN_MARK)

    def resolve_drop(self, packet, dropped):
        """Outcome of a decision that may have dropped the packet, as seen at the ports."""
        kind = packet.pending_drop
        packet.pending_drop = None
        if not dropped:
            return
        # The drop was never admitted: take back the charge and free its cells
        self.events[Event.ADMIT] -= 1
        self._event(kind)
        if packet.ecn_pending is not None:
            packet.ecn_pending = None
        if not packet.popped:
            self.occ.queue_depart(packet.queue, packet.ncells)
        self.occ.group_depart(packet.group, packet.group_resv, packet.ncells)
        arriving = [entry for entry in self.open_packets() if entry.packet is packet]
        if arriving:
            # Still arriving: its later beats are freed like those of any dropped packet
            arriving[0].decision = kind
            arriving[0].packet = None
        else:
            self.pending[packet.queue].remove(packet)
        for cell in packet.cells:
            self._take(cell, ("packet", packet.pid), None)
        del self.packets[packet.pid]
        self._xoff_changed()

    def unresolved(self):
        return [packet for packet in self.packets.values()
                if packet.ecn_pending is not None or packet.pending_drop is not None]

    # XOFF state of the priority groups

    def xoff_rule(self, group, limit):
        """True for XOFF, False for XON, None where the state is kept."""
        headroom = self.occ.group_headroom[group]
        shared = self.occ.group_shared[group]
        if headroom > 0 or (shared > 0 and limit is not None and shared >= limit):
            return True
        if headroom == 0 and (shared == 0 or limit is None
                              or shared + self.config.xon_hyst[group] < limit):
            return False
        return None

    def _xoff_changed(self, skip=None):
        """Counts or settings moved without an evaluation: the scan may or may not have
        seen the new rule yet, so a forced state is added to the possible ones."""
        ingress_free = self.pool_free()[1]
        occ = self.occ
        for group in range(NUM_GROUPS):
            if group == skip:
                continue
            # An empty group is forced to XON, which it usually has already
            if not occ.group_shared[group] and not occ.group_headroom[group]:
                if False not in self.xoff[group]:
                    self.xoff[group] = self.xoff[group] | {False}
                continue
            forced = self.xoff_rule(group, self.group_limit(group, ingress_free))
            if forced is not None and forced not in self.xoff[group]:
                self.xoff[group] = self.xoff[group] | {forced}

    def _xoff_admitted(self, group, ingress_free_before):
        """Evaluation in the decision cycle. The limit may be taken before or after the
        packet's own shared charge, so both are allowed."""
        outcomes = set()
        for free in self._arrival_frees(ingress_free_before):
            forced = self.xoff_rule(group, self.group_limit(group, free))
            outcomes |= self.xoff[group] if forced is None else {forced}
        self.xoff[group] = outcomes
        self._xoff_changed(skip=group)

    def _arrival_frees(self, ingress_free_before):
        """Ingress free counts an arrival's evaluation may take. Lane 1's arrival also counts
        lane 0's packet of its cycle at its largest charge."""
        frees = {ingress_free_before, self.pool_free()[1]}
        if self.overlay is not None and self.overlay.ingress:
            frees |= {max(0, free - self.overlay.ingress) for free in frees}
        return sorted(frees)

    def settle_xoff(self):
        """After the scan has visited every group with no change (72 cycles), a forced
        state is certain."""
        ingress_free = self.pool_free()[1]
        for group in range(NUM_GROUPS):
            forced = self.xoff_rule(group, self.group_limit(group, ingress_free))
            if forced is not None:
                self.xoff[group] = {forced}

    def expected_pfc_xoff(self):
        """(bits that must be set, bits that may be set) of pfc_xoff."""
        must = 0
        may = 0
        for group in range(NUM_GROUPS):
            port, pri = divmod(group, NUM_PRIS)
            if not self.config.is_lossless(port, pri):
                continue
            if True in self.xoff[group]:
                may |= 1 << group
                if False not in self.xoff[group]:
                    must |= 1 << group
        return must, may

    # Shadow registers and commit

    def register_write(self, addr, value):
        """A write to a shadowed register; returns False when it is refused."""
        return self.shadow.write(addr, value)

    def commit(self):
        self.shadow.commit()
        config = self.config
        for addr, (name, index) in SHADOW_FIELDS.items():
            value = self.shadow.live[addr]
            if index is None:
                setattr(config, name, value)
            else:
                getattr(config, name)[index] = value
        self._xoff_changed()

    def on_beat(self, beat, serial=None, lane=0, cycle=None):
        """One accepted enqueue beat; returns the events it caused, in order.

        In the two-lane build the beats of a cycle come lane 0 first, with their cycle, so
        that lane 1's decision sees lane 0's packet of the same cycle at its largest charge.
        """
        if cycle is None and self.release_clock is not None:
            cycle = self.release_clock()
        mask = self.first_mask if self.first_mask is not None else beat.port_mask
        self.first_mask = None
        if self.lanes > 1:
            return self._lane_beat(beat, serial, lane, cycle, mask)
        self.beat_cycle = cycle
        return self._beat(beat, serial)

    def _lane_beat(self, beat, serial, lane, cycle, mask):
        if not 0 <= lane < self.lanes:
            raise ModelError(f"beat on lane {lane}")
        self.lane = lane
        self.beat_cycle = cycle
        self.last_decision = None
        self.verdict = None
        self.lane_resv = None
        same_cycle = self.lane0_first is not None and self.lane0_first[0] == cycle
        if lane == 1 and same_cycle:
            self.overlay = self.lane0_first[1]
        before = self.lane_counts() if lane == 0 else None
        try:
            events = self._beat(beat, serial)
        finally:
            self.overlay = None
            self.lane = 0
        if lane == 0:
            self.lane0_first = (cycle, self._lane_zero_overlay(beat, mask, before))
        return events

    def lane_counts(self):
        occ = self.occ
        return LaneCounts(list(occ.queue_shared), list(occ.queue_resv), occ.ingress_used())

    def _lane_zero_overlay(self, beat, mask, before):
        """Lane 1's view of lane 0's beat, against the counts before and after the model took
        it. Lane 0's exact reserved charge stays, because the block selects the split on lane
        0's outcome."""
        after = self.lane_counts()
        queues, egress, ingress, ids = self._largest_charge(beat, mask)
        overlay = LaneOverlay(egress=egress - (sum(after.queue_shared) - sum(before.queue_shared)),
                              ingress=ingress - (after.ingress - before.ingress),
                              ids_used=ids - (after.ids_used - before.ids_used),
                              ids_held=ids - (after.ids_held - before.ids_held))
        if self.lane_resv is not None:
            overlay.admitted = self.lane_resv[0]
        for queue in range(NUM_QUEUES):
            shared = queues.get(queue, 0) - (after.queue_shared[queue] - before.queue_shared[queue])
            charged = self.lane_resv[1] if self.lane_resv is not None and self.lane_resv[0] == queue else 0
            resv = before.queue_resv[queue] + charged - after.queue_resv[queue]
            if shared:
                overlay.queues[queue] = shared
            if resv:
                overlay.resv[queue] = resv
        return overlay

    def _largest_charge(self, beat, mask):
        """Lane 0's first beat at the largest charge it can take, as (shared cells per queue,
        egress pool cells, ingress pool cells, replica ids). Its ports are those of the
        arriving mask that are up, storm or not. A beat dropped before the storm rule, or
        one that is no first beat, counts nothing."""
        if not beat.sop or self.last_decision in BEFORE_STORM:
            return {}, 0, 0, 0
        ports = [port for port in range(NUM_PORTS) if mask >> port & 1 and self.config.port_up(port)]
        cells = cells_of_len(beat.length)
        queues = {queue_of(port, beat.tc): cells for port in ports}
        ids = len(ports) if len(ports) > 1 else 0
        return queues, cells * len(ports), cells, ids

    def _beat(self, beat, serial):
        events = []
        # A multicast mask left with one port up is a unicast packet to that port
        if beat.sop and 0 < beat.length <= MAX_PKT_BYTES and bin(beat.port_mask).count("1") > 1:
            ports = [port for port in range(NUM_PORTS)
                     if beat.port_mask >> port & 1 and self.config.port_up(port)]
            if len(ports) == 1:
                beat = replace(beat, port_mask=1 << ports[0])
        if beat.sop:
            if self.open is not None:
                if self.open.decision == Event.ADMIT:
                    events.append(Event.SOP_INSIDE)
                    self._fail(self.open)
                self.open = None
            decision = self.lane_check(beat)
            if decision is None:
                with self.decision_counts():
                    decision = self.decide(beat)
            self.last_decision = decision
            events.append(decision)
            self.open = OpenPacket(decision=decision, expected=cells_of_len(beat.length))
            if decision == Event.ADMIT:
                self.first_fails = fails_at_first_beat(beat)
                try:
                    self.open.packet = self._admit(beat)
                finally:
                    self.first_fails = False
                self.open.packet.serial = serial
                self.open.packet.lane = self.lane
                self.open.packet.first_cycle = self.beat_cycle
            events += self._packet_beat(beat)
        elif self.open is None:
            events.append(Event.NO_SOP)
            self.last_decision = Event.NO_SOP
            self._take(beat.cell, "ingress", None)
        else:
            events += self._packet_beat(beat)
        for event in events:
            self._event(event)
        return events

    def lane_check(self, beat):
        """WRONG_LANE for a first beat on the lane its ingress port is not bound to."""
        if self.lanes > 1 and self.lane != lane_of_port(beat.src_port):
            return WRONG_LANE
        return None

    def _packet_beat(self, beat):
        open_packet = self.open
        open_packet.beats += 1
        if open_packet.decision != Event.ADMIT:
            self._take(beat.cell, "ingress", None)
            if beat.eop:
                self.open = None
            return []
        packet = open_packet.packet
        count = open_packet.beats
        packet.cells.append(beat.cell)
        self._take(beat.cell, "ingress", ("packet", packet.pid))
        if (beat.eop and count < open_packet.expected) or (count == open_packet.expected and not beat.eop):
            self._fail(open_packet)
            self.open = None
            return [Event.CELL_COUNT]
        if beat.eop:
            self.pending[packet.queue].append(packet)
            self.open = None
        return []

    def _admit(self, beat):
        port = beat.port_mask.bit_length() - 1
        queue = queue_of(port, beat.tc)
        packet = Packet(pid=self.next_pid, queue=queue, src_port=beat.src_port, pri=beat.pri,
                        length=beat.length, ect=beat.ect)
        self.next_pid += 1
        self.packets[packet.pid] = packet
        verdict = self.verdict
        packet.lossless = verdict.lossless
        ingress_free = self.pool_free()[1]
        if self.first_fails:
            # Failing at its own first beat, it is never charged nor reported to the PFC generator
            packet.charged = False
        else:
            self._charge(packet, verdict)
            self._xoff_admitted(packet.group, ingress_free)
        packet.pending_drop = verdict.maybe_drop
        packet.probability = verdict.probability
        if verdict.ecn == ECN_MARK:
            outcome = self._ecn_certain(verdict.ecn, verdict.probability, packet, verdict.ecn_near)
            if outcome is None:
                packet.ecn_pending = (verdict.ecn, verdict.probability)
                packet.ce = None
            else:
                packet.ce = int(outcome)
                if outcome:
                    self._event(ECN_MARK)
        return packet

    def _charge(self, packet, verdict):
        """Whole packet at its decision: reserved up to the queue minimum, the rest shared
        or, for a lossless packet that failed its group check, headroom."""
        occ = self.occ
        resv = verdict.resv
        shared = verdict.shared
        packet.queue_resv = resv
        packet.queue_shared = shared
        packet.group_resv = resv
        self.lane_resv = (packet.queue, resv)
        occ.queue_resv[packet.queue] += resv
        occ.queue_shared[packet.queue] += shared
        occ.group_resv[packet.group] += resv
        if verdict.headroom:
            packet.group_headroom = shared
            occ.group_headroom[packet.group] += shared
            self.peak_headroom[packet.group] = max(self.peak_headroom[packet.group],
                                                   occ.group_headroom[packet.group])
        else:
            packet.group_shared = shared
            occ.group_shared[packet.group] += shared

    def _fail(self, open_packet):
        """Reverse the whole charge by cell total and free the cells uncharged (DR-6)."""
        packet = open_packet.packet
        if packet.charged:
            self.occ.queue_depart(packet.queue, packet.ncells)
            self.occ.group_depart(packet.group, packet.group_resv, packet.ncells)
        for cell in packet.cells:
            self._take(cell, ("packet", packet.pid), None)
        del self.packets[packet.pid]
        self._xoff_changed()

    # Dequeue

    def unpopped(self, queue):
        return sum(1 for packet in self.pending[queue] if not packet.popped)

    def pop(self, queue):
        """The oldest packet of the queue not yet popped leaves the queue view."""
        for packet in self.pending[queue]:
            if not packet.popped:
                packet.popped = True
                self.occ.queue_depart(queue, packet.ncells)
                return packet
        raise ModelError(f"pop of queue {queue}, which holds no packet")

    def sync_pops(self, queue, dut_packets):
        """Apply the pops implied by the block's packet count of a queue (FIFO order)."""
        waiting = self.unpopped(queue)
        if dut_packets > waiting:
            raise ModelError(f"queue {queue} holds {dut_packets} packets, expected at most {waiting}")
        for _ in range(waiting - dut_packets):
            self.pop(queue)

    def start_packet(self, port, tc):
        """First cell of a packet on a port: the oldest packet of its queue not yet started."""
        if self.in_progress[port] is not None:
            raise ModelError(f"port {port} starts a packet inside packet {self.in_progress[port].pid}")
        queue = queue_of(port, tc)
        if not self.pending[queue]:
            raise ModelError(f"port {port} starts a packet of queue {queue}, which has none waiting")
        packet = self.pending[queue].popleft()
        if not packet.popped:
            packet.popped = True
            self.occ.queue_depart(queue, packet.ncells)
        self.in_progress[port] = packet
        return packet

    def emit_cell(self, port, cell):
        """Next cell of the packet in progress on a port; returns (packet, index)."""
        packet = self.in_progress[port]
        if packet is None:
            raise ModelError(f"port {port} emits cell {cell} outside a packet")
        index = packet.emitted
        packet.emitted += 1
        self._take(packet.cells[index], ("packet", packet.pid), "egress")
        if packet.emitted == packet.ncells:
            self.in_progress[port] = None
            self.delivered_bytes[packet.queue] += packet.length
            del self.packets[packet.pid]
        return packet, index

    def on_release(self, cell, tag):
        """A release on the egress release port, always charged."""
        self._take(cell, "egress", None)
        if isinstance(tag, int):
            tag = Tag.unpack(tag)
        self._released(group_of(tag.src_port, tag.pri), tag.resv)
        self._xoff_changed()

    def _released(self, group, resv):
        """One cell of a release on rel_valid leaves its group. The counts change at once,
        split on the counts before the charges of later decisions, and the decisions of the
        next two cycles still count it as held."""
        occ = self.occ
        shared, headroom = occ.group_shared[group], occ.group_headroom[group]
        occ.group_depart(group, resv, 1)
        if self.release_clock is not None:
            self.recent_releases.append((self.release_clock(), group, shared - occ.group_shared[group],
                                         headroom - occ.group_headroom[group]))

    @contextmanager
    def decision_counts(self):
        """The group counts as a decision of the beat at hand sees them, without the
        releases it cannot see yet."""
        recent = self.recent_releases
        cycle = self.beat_cycle
        if cycle is None or not recent:
            yield
            return
        while recent and recent[0][0] <= cycle - RELEASE_SEEN_AFTER:
            recent.popleft()
        unseen = [entry for entry in recent if entry[0] <= cycle]
        occ = self.occ
        for _, group, shared, headroom in unseen:
            occ.group_shared[group] += shared
            occ.group_headroom[group] += headroom
        try:
            yield
        finally:
            for _, group, shared, headroom in unseen:
                occ.group_shared[group] -= shared
                occ.group_headroom[group] -= headroom

    # Queue flush and port down

    def flush(self, queue):
        """A flush of the queue starts. Its packets may still leave if already scheduled."""
        for packet in self.pending[queue]:
            packet.flushed = True

    def port_down(self, port):
        """The port's queues, scheduled packets and the rest of a half-sent packet go."""
        for tc in range(8):
            self.flush(queue_of(port, tc))
        if self.in_progress[port] is not None:
            self.in_progress[port].flushed = True

    def settle_flushes(self):
        """Once the block reports the flush done or the port drained, every flushed packet
        that has not left, and every packet of a port that is down, was freed inside."""
        freed = 0
        for queue in range(NUM_QUEUES):
            keep = deque()
            for packet in self.pending[queue]:
                if packet.flushed or not self.config.port_up(packet.port):
                    freed += self._free_inside(packet, 0)
                else:
                    keep.append(packet)
            self.pending[queue] = keep
        for port, packet in enumerate(self.in_progress):
            if packet is not None and (packet.flushed or not self.config.port_up(port)):
                freed += self._free_inside(packet, packet.emitted)
                self.in_progress[port] = None
        return freed

    def _freed_early(self, packet):
        if not (packet.flushed or not self.config.port_up(packet.port)):
            return
        if packet in self.pending[packet.queue]:
            self.pending[packet.queue].remove(packet)
            self._free_inside(packet, 0)
        elif self.in_progress[packet.port] is packet:
            self.in_progress[packet.port] = None
            self._free_inside(packet, packet.emitted)

    def _free_inside(self, packet, first):
        """Charged internal release of the unsent cells, with the departure rules."""
        if not packet.popped:
            packet.popped = True
            self.occ.queue_depart(packet.queue, packet.ncells)
        for index in range(first, packet.ncells):
            self._take(packet.cells[index], ("packet", packet.pid), None)
            self.occ.group_depart(packet.group, packet.tag(index).resv, 1)
        del self.packets[packet.pid]
        self._xoff_changed()
        return packet.ncells - first

    # Expected observations

    def expected_free(self):
        return self.num_cells - len(self.owner)

    def queued_cells(self):
        """Cells of admitted packets still inside the block, unsent."""
        total = sum(packet.ncells for queue in self.pending for packet in queue)
        for packet in self.in_progress:
            if packet is not None:
                total += packet.ncells - packet.emitted
        for entry in self.open_packets():
            if entry.packet is not None:
                total += len(entry.packet.cells)
        return total

    def idle(self):
        """No admitted packet is waiting, in emission or being received."""
        return (not self.open_packets() and not any(self.pending)
                and all(packet is None for packet in self.in_progress))

    def port_idle(self, port):
        return (self.in_progress[port] is None
                and not any(self.pending[queue_of(port, tc)] for tc in range(8)))

    def queue_counts(self, queue):
        return self.occ.queue_resv[queue], self.occ.queue_shared[queue]

    def group_counts(self, group):
        return (self.occ.group_resv[group], self.occ.group_shared[group],
                self.occ.group_headroom[group])

    def event_counts(self):
        return ([self.events[event] for event in Event] + [self.rel_early, self.credit_early]
                + [self.events[LOSSLESS_DROP], self.events[ECN_MARK], self.events[ECN_DROP], self.aged])
