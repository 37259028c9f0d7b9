"""Transaction-level reference model of Ludza-TM buffer accounting and queueing.

The model sees the block through transactions only (allocations, accepted
enqueue beats, emitted cells, releases, register writes). It has no simulator
dependency, so it can be exercised on its own.
"""
from collections import Counter, deque
from dataclasses import dataclass, field

from .params import (MAX_PKT_BYTES, NUM_GROUPS, NUM_PORTS, NUM_QUEUES,
                     RESET_CREDIT_DEPTH, MIN_QUANTUM, Event, Mode, Tag,
                     cells_of_len, group_of, ports_of_mode, queue_of)


class ModelError(AssertionError):
    pass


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
}


@dataclass
class Config:
    mode: Mode = Mode.M2X100G
    port_enable: int = 0
    credit_depth: list = field(default_factory=lambda: [RESET_CREDIT_DEPTH] * NUM_PORTS)
    weight: list = field(default_factory=lambda: [1] * NUM_QUEUES)
    quantum: int = MIN_QUANTUM
    # Admission thresholds are not built yet; zero keeps every cell shared
    queue_min: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    headroom: list = field(default_factory=lambda: [0] * NUM_GROUPS)

    def port_up(self, port):
        return bool((self.port_enable >> port) & 1) and port < ports_of_mode(self.mode)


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

    def __init__(self, num_cells):
        self.num_cells = num_cells
        self.config = Config()
        self.next_pid = 0
        self.reset()

    def reset(self):
        """State after a reset of the block; register values return to reset."""
        self.config = Config()
        self.owner = {}
        self.pending = [deque() for _ in range(NUM_QUEUES)]
        self.in_progress = [None] * NUM_PORTS
        self.open = None
        self.occ = Occupancy()
        self.events = Counter()
        self.status = 0
        self.rel_early = 0
        self.credit_early = 0
        self.packets = {}
        self.delivered_bytes = [0] * NUM_QUEUES

    # Event bookkeeping

    def _event(self, event):
        self.events[event] += 1
        if event in STATUS_BIT:
            self.status |= 1 << STATUS_BIT[event]

    def set_status(self, name):
        self.status |= 1 << STATUS_BIT[name]

    def clear_status(self, mask):
        self.status &= ~mask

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
            # A cell of a flushed packet handed out again shows the block has freed that packet
            self._freed_early(self.packets[holder[1]])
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
            return Event.MCAST
        port = beat.port_mask.bit_length() - 1
        if not self.config.port_up(port):
            return Event.PORT_DOWN
        if beat.discard:
            return Event.DISCARD
        if self.threshold_drop(beat):
            return Event.THRESHOLD
        return Event.ADMIT

    def threshold_drop(self, beat):
        """Admission thresholds are not built yet."""
        return False

    def on_beat(self, beat, serial=None):
        """One accepted enqueue beat; returns the events it caused, in order."""
        events = []
        if beat.sop:
            if self.open is not None:
                if self.open.decision == Event.ADMIT:
                    events.append(Event.SOP_INSIDE)
                    self._fail(self.open)
                self.open = None
            decision = self.decide(beat)
            events.append(decision)
            self.open = OpenPacket(decision=decision, expected=cells_of_len(beat.length))
            if decision == Event.ADMIT:
                self.open.packet = self._admit(beat)
                self.open.packet.serial = serial
            events += self._packet_beat(beat)
        elif self.open is None:
            events.append(Event.NO_SOP)
            self._take(beat.cell, "ingress", None)
        else:
            events += self._packet_beat(beat)
        for event in events:
            self._event(event)
        return events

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
        self._charge(packet)
        return packet

    def _charge(self, packet):
        """Whole packet at its decision: reserved up to the queue minimum, the rest shared."""
        occ = self.occ
        cells = packet.ncells
        room = max(0, self.config.queue_min[packet.queue] - occ.queue_resv[packet.queue])
        resv = min(cells, room)
        packet.queue_resv = resv
        packet.queue_shared = cells - resv
        packet.group_resv = resv
        packet.group_shared = cells - resv
        occ.queue_resv[packet.queue] += resv
        occ.queue_shared[packet.queue] += cells - resv
        occ.group_resv[packet.group] += resv
        occ.group_shared[packet.group] += cells - resv

    def _fail(self, open_packet):
        """Reverse the whole charge by cell total and free the cells uncharged (DR-6)."""
        packet = open_packet.packet
        self.occ.queue_depart(packet.queue, packet.ncells)
        self.occ.group_depart(packet.group, packet.group_resv, packet.ncells)
        for cell in packet.cells:
            self._take(cell, ("packet", packet.pid), None)
        del self.packets[packet.pid]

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
        group = group_of(tag.src_port, tag.pri)
        self.occ.group_depart(group, tag.resv, 1)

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
        if self.open is not None and self.open.packet is not None:
            total += len(self.open.packet.cells)
        return total

    def idle(self):
        """No admitted packet is waiting, in emission or being received."""
        return (self.open is None and not any(self.pending)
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
        return [self.events[event] for event in Event] + [self.rel_early, self.credit_early]
