"""Reference scheduler of one port with its tiers and shapers, expected shares and aging bounds."""
from collections import deque
from dataclasses import dataclass

from . import regs
from .dwrr import takes_part
from .params import CELL_BYTES, MIN_QUANTUM, NUM_CLASSES, SUB_ROUNDS, Mode, cells_of_len, ports_of_mode

CLOCK_HZ = 384e6
RATE_SHIFT = 16
# One RATE unit, 2^-16 bytes per cycle at 384 MHz
RATE_UNIT_BPS = 46_875
RESET_BURST = 18_432
RESET_GUAR_PERIOD = 65_536

# A pick needs fewer committed cells than this, and its first cell leaves this many slots later
COMMIT_LIMIT = {Mode.M2X100G: 4, Mode.M4X50G: 3, Mode.M8X25G: 2}
PICK_TO_CELL_SLOTS = {Mode.M2X100G: 3, Mode.M4X50G: 2, Mode.M8X25G: 1}
# A popped length is charged this many cycles after its slot
CHARGE_DELAY = 3

AGE_REMOVE_CYCLES = 512

TIER_STRICT = "strict"
TIER_GUARANTEED = "guaranteed"
TIER_DWRR = "dwrr"


def rate_code(bits_per_second):
    return round(bits_per_second / RATE_UNIT_BPS)


def rate_bits_per_second(code):
    return code * RATE_UNIT_BPS


def port_line_bps(mode, lanes=1):
    return 200e9 * lanes / ports_of_mode(mode)


def slot_period(mode, lanes=1):
    """Cycles between two slots of one port. In the two-lane build each half runs the
    one-lane sequence of half as many ports over its own ports."""
    return ports_of_mode(mode) // lanes


def half_sequence(mode, half, lanes=2):
    """Ports of one dequeue half in calendar order: half h owns ports h, h + 2, h + 4, h + 6."""
    return [port for port in range(ports_of_mode(mode)) if port % lanes == half]


def shaped_bytes(rate, burst, cycles):
    """Bytes a backlogged shaped queue sends in a number of cycles after its bucket was full."""
    return burst + rate * cycles / (1 << RATE_SHIFT)


def packet_spacing(rate, length):
    """Cycles between pops of packets of one length once the bucket has run dry."""
    return length * (1 << RATE_SHIFT) / rate


# Expected shares

def expected_bytes(total, guarantees, weights, periods):
    """Each backlogged non-strict queue gets its guarantee of every period plus its weighted
    share of what the port delivered beyond all guarantees. guarantees and weights map a
    queue to GUAR_BYTES and its weight."""
    guaranteed = {queue: guarantees.get(queue, 0) * periods for queue in weights}
    excess = total - sum(guaranteed.values())
    weight_sum = sum(weights.values())
    return {queue: guaranteed[queue] + excess * weight / weight_sum for queue, weight in weights.items()}


def share_errors(delivered, expected):
    return {queue: abs(delivered[queue] - value) / value for queue, value in expected.items()}


def dwrr_round_bytes(weights, quantum):
    return sum(weights.values()) * quantum


# Token bucket

class TokenBucket:
    """Level in 2^-16 bytes, filled by RATE per cycle up to BURST bytes, may go negative."""

    def __init__(self, rate=0, burst=RESET_BURST):
        self.rate = rate
        self.burst = burst
        self.level = burst << RATE_SHIFT
        self.cycle = 0

    def refill(self, cycle):
        self.level = self.burst << RATE_SHIFT
        self.cycle = cycle

    def advance(self, cycle):
        if cycle > self.cycle:
            self.level = min(self.level + self.rate * (cycle - self.cycle), self.burst << RATE_SHIFT)
            self.cycle = cycle

    def charge(self, length):
        self.level -= length << RATE_SHIFT

    def holds(self):
        return self.rate != 0 and self.level < 0


# Scheduler of one port

@dataclass
class QueueSetup:
    weight: int = 1
    guar_bytes: int = 0
    rate: int = 0
    burst: int = RESET_BURST


@dataclass
class Pop:
    cycle: int
    tc: int
    length: int
    tier: str


class PortScheduler:
    """One decision per slot of the port over its eight classes, a pop charged by the tier
    that picked it a few cycles later, and one cell per slot on an egress side that always
    has credit. Packet lengths come from backlog[tc], a deque that the caller refills."""

    def __init__(self, mode, port=0, queues=None, strict=0, guar_period=RESET_GUAR_PERIOD,
                 quantum=MIN_QUANTUM, port_rate=0, port_burst=RESET_BURST):
        self.mode = Mode(mode)
        self.ports = ports_of_mode(mode)
        self.port = port
        self.limit = COMMIT_LIMIT[self.mode]
        self.latency = PICK_TO_CELL_SLOTS[self.mode] * self.ports
        self.setup = {tc: QueueSetup() for tc in range(NUM_CLASSES)}
        self.setup.update(queues or {})
        self.strict = strict
        self.guar_period = guar_period
        self.quantum = quantum
        self.port_bucket = TokenBucket(port_rate, port_burst)
        self.buckets = {tc: TokenBucket(setup.rate, setup.burst) for tc, setup in self.setup.items()}
        self.backlog = [deque() for _ in range(NUM_CLASSES)]
        self.paused = 0
        self.deficit = [0] * NUM_CLASSES
        self.sub_round = SUB_ROUNDS - 1
        self.dwrr_pointer = 0
        self.guar_pointer = 0
        self.credit = [0] * NUM_CLASSES
        self.period_start = 0
        self.charges = deque()
        self.fifo = deque()
        self.committed = 0
        self.pops = []
        self.cells = [0] * NUM_CLASSES
        self.bytes = [0] * NUM_CLASSES
        self.cycle = 0
        self.commit(0)

    def commit(self, cycle):
        """A commit refills every bucket and restarts the guarantee period."""
        self.port_bucket.refill(cycle)
        for bucket in self.buckets.values():
            bucket.refill(cycle)
        self.period_start = cycle
        self._new_period()

    def _new_period(self):
        for tc, setup in self.setup.items():
            self.credit[tc] = setup.guar_bytes + min(0, self.credit[tc])

    def _land_charges(self, cycle):
        while self.charges and self.charges[0][0] <= cycle:
            _, tc, length, tier = self.charges.popleft()
            self.buckets[tc].advance(cycle)
            self.buckets[tc].charge(length)
            self.port_bucket.advance(cycle)
            self.port_bucket.charge(length)
            if tier == TIER_GUARANTEED:
                self.credit[tc] -= length
            elif tier == TIER_DWRR:
                self.deficit[tc] -= length

    def _eligible(self, tc):
        return (bool(self.backlog[tc]) and not (self.paused >> tc) & 1
                and not self.buckets[tc].holds())

    def _pick(self):
        if self.port_bucket.holds():
            return None, None
        eligible = [tc for tc in range(NUM_CLASSES) if self._eligible(tc)]
        if not eligible:
            return None, None
        strict = [tc for tc in eligible if (self.strict >> tc) & 1]
        if strict:
            return max(strict), TIER_STRICT
        others = [tc for tc in eligible if not (self.strict >> tc) & 1]
        guaranteed = [tc for tc in others if self.setup[tc].guar_bytes and self.credit[tc] > 0]
        if guaranteed:
            tc = self._round_robin(guaranteed, self.guar_pointer)
            self.guar_pointer = (tc + 1) % NUM_CLASSES
            return tc, TIER_GUARANTEED
        if not others:
            return None, None
        with_credit = [tc for tc in others if self.deficit[tc] > 0]
        if not with_credit:
            self._next_sub_round(others)
            with_credit = [tc for tc in others if self.deficit[tc] > 0] or others
        tc = self._round_robin(with_credit, self.dwrr_pointer)
        self.dwrr_pointer = tc
        return tc, TIER_DWRR

    @staticmethod
    def _round_robin(candidates, pointer):
        return min(candidates, key=lambda tc: (tc - pointer) % NUM_CLASSES)

    def _next_sub_round(self, eligible):
        """Step to the next sub-round that an eligible queue takes part in; only queues
        without credit get the new quantum."""
        for _ in range(SUB_ROUNDS):
            self.sub_round = (self.sub_round + 1) % SUB_ROUNDS
            if any(takes_part(self.sub_round, self.setup[tc].weight) for tc in eligible):
                break
        for tc in range(NUM_CLASSES):
            if (self.backlog[tc] and takes_part(self.sub_round, self.setup[tc].weight)
                    and self.deficit[tc] <= 0):
                self.deficit[tc] += self.quantum

    def run(self, until):
        """Advance cycle by cycle to a cycle, deciding in the port's slots."""
        while self.cycle < until:
            cycle = self.cycle
            if self.guar_period and cycle > self.period_start and (cycle - self.period_start) % self.guar_period == 0:
                self._new_period()
            self._land_charges(cycle)
            if cycle % self.ports == self.port:
                self._slot(cycle)
            self.cycle += 1

    def _slot(self, cycle):
        if self.fifo and self.fifo[0][0] <= cycle:
            ready, tc, length, left = self.fifo[0]
            index = cells_of_len(length) - left
            self.bytes[tc] += min(CELL_BYTES, length - index * CELL_BYTES)
            self.cells[tc] += 1
            self.committed -= 1
            if left == 1:
                self.fifo.popleft()
            else:
                self.fifo[0] = (ready, tc, length, left - 1)
        if self.committed >= self.limit:
            return
        self.port_bucket.advance(cycle)
        for bucket in self.buckets.values():
            bucket.advance(cycle)
        tc, tier = self._pick()
        if tc is None:
            return
        length = self.backlog[tc].popleft()
        cells = cells_of_len(length)
        self.committed += cells
        self.fifo.append((cycle + self.latency, tc, length, cells))
        self.charges.append((cycle + CHARGE_DELAY, tc, length, tier))
        self.pops.append(Pop(cycle, tc, length, tier))
        if not self.backlog[tc] and self.deficit[tc] > 0:
            self.deficit[tc] = 0


def run_overloaded(scheduler, lengths, cycles, rng, start=0):
    """Bytes per class delivered between two cycles, every configured class kept backlogged
    with lengths drawn from lengths[tc] = (low, high)."""
    def refill():
        for tc, (low, high) in lengths.items():
            while len(scheduler.backlog[tc]) < 48:
                scheduler.backlog[tc].append(rng.randint(low, high))

    step = 64
    while scheduler.cycle < start:
        refill()
        scheduler.run(min(start, scheduler.cycle + step))
    before = list(scheduler.bytes)
    end = start + cycles
    while scheduler.cycle < end:
        refill()
        scheduler.run(min(end, scheduler.cycle + step))
    return [scheduler.bytes[tc] - before[tc] for tc in range(NUM_CLASSES)]


# Aging

class AgingBounds:
    """When the head of a queue of class c may and must be removed.

    The timestamp advances once every AGE_TICK cycles from an unseen phase, a packet is
    stamped at its decision, and the head is aged once (now - stamp) mod 65536 exceeds
    AGE_LIMIT[c] ticks."""

    def __init__(self, tick, limits):
        self.tick = tick
        self.limits = dict(limits)

    def enabled(self, tc):
        return self.limits.get(tc, 0) != 0

    def earliest(self, queued_cycle, tc):
        """A packet is never removed before it was queued for AGE_LIMIT x AGE_TICK cycles."""
        return queued_cycle + self.limits[tc] * self.tick

    def aged_by(self, decision_cycle, tc):
        """Latest cycle from which the packet counts as aged."""
        return decision_cycle + (self.limits[tc] + 1) * self.tick

    def removed_by(self, decision_cycle, tc, head_since):
        """Latest removal of a packet that nothing picks, once it is the head."""
        return max(self.aged_by(decision_cycle, tc), head_since) + AGE_REMOVE_CYCLES


def age_out(model, packet):
    """An aged head leaves the model as the block removes it: popped, its cells freed inside
    with the departure rules, and counted."""
    pending = model.pending[packet.queue]
    if not pending or pending[0] is not packet:
        raise AssertionError(f"packet {packet.serial} of queue {packet.queue} aged while not the head")
    pending.popleft()
    if not packet.popped:
        packet.popped = True
        model.occ.queue_depart(packet.queue, packet.ncells)
    for index, cell in enumerate(packet.cells):
        model.occ.group_depart(packet.group, packet.tag(index).resv, 1)
        model._take(cell, ("packet", packet.pid), None)
    model.packets.pop(packet.pid, None)
    model.aged += 1


# Observation and settings through the environment

class QueueBytes:
    """Bytes of every emitted cell per queue, and the start cycle and length of every packet."""

    def __init__(self, env):
        self.env = env
        self.bytes = [0] * (NUM_CLASSES * 8)
        self.starts = {}
        scoreboard = env.scoreboard
        on_emit = scoreboard.on_emit

        def counted(cycle, port, cell, sop, eop, length, tc, ce, tag):
            result = on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)
            queue = port * NUM_CLASSES + tc
            index = result[1]
            self.bytes[queue] += min(CELL_BYTES, length - index * CELL_BYTES)
            if sop:
                self.starts.setdefault(queue, []).append((cycle, length, result[0][0]))
            return result

        scoreboard.on_emit = counted

    def snapshot(self):
        return list(self.bytes)

    def since(self, snapshot):
        return [now - before for now, before in zip(self.bytes, snapshot)]

    def starts_between(self, queue, first, last):
        return [entry for entry in self.starts.get(queue, []) if first <= entry[0] < last]


class SchedSettings:
    """Shadow writes of the scheduler, shaper and aging registers, and COMMIT."""

    def __init__(self, env):
        self.env = env
        self.commit_cycle = None

    async def write(self, addr, value, refused=False):
        await self.env.apb.write_expect(addr, value, refused)

    async def strict(self, port, mask):
        await self.write(regs.strict_classes(port), mask)

    async def guarantee(self, queue, guar_bytes):
        await self.write(regs.guar_bytes(queue), guar_bytes)

    async def period(self, port, cycles):
        await self.write(regs.guar_period(port), cycles)

    async def queue_shaper(self, queue, rate, burst=RESET_BURST):
        await self.write(regs.q_shape_rate(queue), rate)
        await self.write(regs.q_shape_burst(queue), burst)

    async def port_shaper(self, port, rate, burst=RESET_BURST):
        await self.write(regs.p_shape_rate(port), rate)
        await self.write(regs.p_shape_burst(port), burst)

    async def age_tick(self, cycles):
        await self.write(regs.AGE_TICK, cycles)

    async def age_limit(self, tc, ticks):
        await self.write(regs.age_limit(tc), ticks)

    async def commit(self):
        """Returns the cycle of the write's access, from which the live set is the new one."""
        await self.env.apb.write_ok(regs.COMMIT, 1)
        self.commit_cycle = self.env.cycle
        return self.commit_cycle


class AgedHeads:
    """Packets the block removed by aging, found when a later packet of the queue starts or a
    cell of one is handed out again. The model drops each there, and a removal seen before
    the packet was queued for AGE_LIMIT x AGE_TICK cycles is a problem."""

    def __init__(self, env, bounds):
        self.env = env
        self.bounds = bounds
        self.first_beat = {}
        self.last_beat = {}
        self.removed = []
        self.problems = []
        scoreboard = env.scoreboard
        model = env.model
        on_beat = scoreboard.on_beat
        on_emit = scoreboard.on_emit
        on_alloc = model.on_alloc

        def beat(cycle, plan, cell, events, **lane):
            on_beat(cycle, plan, cell, events, **lane)
            if plan.sop:
                self.first_beat[plan.serial] = cycle
            if plan.eop:
                self.last_beat[plan.serial] = cycle

        def emit(cycle, port, cell, sop, eop, length, tc, ce, tag):
            if sop:
                self._through(port * NUM_CLASSES + tc, lambda packet: packet.cells[0] == cell, cycle,
                              inclusive=False)
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        def alloc(cell):
            owner = model.owner.get(cell)
            if isinstance(owner, tuple) and owner[1] in model.packets:
                packet = model.packets[owner[1]]
                self._through(packet.queue, lambda waiting: waiting is packet, env.cycle, inclusive=True)
            on_alloc(cell)

        scoreboard.on_beat = beat
        scoreboard.on_emit = emit
        model.on_alloc = alloc

    def _through(self, queue, match, cycle, inclusive):
        pending = self.env.model.pending[queue]
        index = next((position for position, packet in enumerate(pending) if match(packet)), None)
        if index is None:
            return
        for packet in list(pending)[:index + int(inclusive)]:
            if packet.popped:
                return
            self.remove(packet, cycle)

    def remove(self, packet, cycle):
        tc = packet.queue % NUM_CLASSES
        queued = self.last_beat.get(packet.serial)
        if not self.bounds.enabled(tc):
            self.problems.append(f"cycle {cycle}: packet {packet.serial} of queue {packet.queue} removed, "
                                 f"but aging is off for class {tc}")
        elif queued is not None and cycle < self.bounds.earliest(queued, tc):
            self.problems.append(f"cycle {cycle}: packet {packet.serial} of queue {packet.queue} removed "
                                 f"{cycle - queued} cycles after its last beat, before "
                                 f"AGE_LIMIT x AGE_TICK = {self.bounds.limits[tc] * self.bounds.tick}")
        age_out(self.env.model, packet)
        self.removed.append((packet.queue, packet.serial, cycle))

    async def settle(self, queues):
        """At a quiet point, the packets the block no longer counts in a queue were aged."""
        model = self.env.model
        for queue in queues:
            packets = await self.env.apb.read_ok(regs.queue_stats(queue)[0])
            extra = model.unpopped(queue) - packets
            for _ in range(max(0, extra)):
                head = model.pending[queue][0]
                if head.popped:
                    self.problems.append(f"queue {queue}: head packet {head.serial} is in flight while "
                                         f"{extra} packets are missing from Q_PACKETS")
                    break
                self.remove(head, self.env.cycle)
