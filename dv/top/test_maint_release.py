"""Counted releases of the maintenance walker under a stream of multicast returns."""
import heapq
from bisect import bisect_right

import cocotb

from ltm_env import regs
from ltm_env.maintenance import poll, read_flush_done
from ltm_env.multicast import McastSource, Replica, check_no_ready_low, start_multicast
from ltm_env.params import Mode, cells_of_len, ports_of_mode, queue_of
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, hold_classes
from ltm_env.traffic import PacketFactory
from test_multicast_fifo import check_ids_returned, read_queue_counter
from test_reset import take_every_pointer

# Returns the egress side keeps back until it opens its backlog
HELD_RELEASE = 1 << 40

# The multicast hold as the interface states it (Queue flush and port down): it rises after
# the walker's counted release has waited for this many multicast returns, the release is
# taken within 24 + M cycles of its hand-off, and the hold lasts at most M + 8 cycles
HOLD_AFTER_RETURNS = 16
RELEASE_CYCLES = 24
HOLD_EXTRA_CYCLES = 8
# The walker reads a cell's link before it frees it
LINK_READ_CYCLES = 2
# Silent cycles on both sides of a hold that belong to the slots and the emission pipeline
HOLD_SLACK = 3
# A silence this long is a hold; shorter ones are the slots that maintenance pops take
HOLD_MIN = 3
# Unicast ports beside the multicast ones must send during a hold this long
LONG_HOLD = 16
# Flush command, pops in flight and the FLUSH_DONE register, besides the walker
FLUSH_SLACK = 64
# One maintenance pop in eight slots of a port that is up, one per slot of a port that is down
MAINT_POP_SLOTS = 8

AGE_TICK = 64
AGE_LIMIT_TICKS = 12
AGE_REMOVE_CYCLES = 512
POLL_GAP = 16
POLL_LIMIT = 30_000

STREAM_CAP = 24
FLUSHED_PACKETS = 24
AGED_PACKETS = 4
FAILED_CHAINS = 14
# Flushed cells whose other copies the egress side returns only after FLUSH_DONE
LATE_COPIES = 2
MULTI_CELL_FLUSHED = 12
MULTI_CELL_LENGTHS = (64, 1000)
# Slots of the two unicast ports and one empty slot lie between multicast cells in 8x25G
MULTI_CELL_HOLD_MIN = 6
BACKLOG_CYCLES = 600


class ReleaseStream:
    """The egress side reads every cell at once. It keeps its returns back while it fills a
    backlog, then returns one address in every cycle in which it holds one, oldest first.

    Multicast sends and returns are counted per cycle, so M of a hold (multicast addresses
    sent before it, less those returned two or more cycles before it) can be taken at the
    ports. Entries put aside are returned when the test says, or in the first silent cycle
    of a hold in which nothing else is due.
    """

    def __init__(self, env):
        self.env = env
        self.opened = None
        self.hold_min = HOLD_MIN
        self.unicast_beside = False
        self.clear()
        model = env.model
        egress = env.egress
        on_release = model.on_release
        on_emit = env.scoreboard.on_emit
        drive = egress.drive

        def released(cell, tag):
            if (tag >> 10) & 1:
                self.returned.append(env.cycle)
                self.return_cycles.add(env.cycle)
            return on_release(cell, tag)

        def emitted(cycle, port, cell, sop, eop, length, tc, ce, tag):
            if (tag >> 10) & 1:
                self.emit_cycles.add(cycle)
                self.sent.append(cycle)
                if sop:
                    self.packet_start[port] = cycle
                if eop and not sop:
                    self.spans.append((self.packet_start[port], cycle))
            else:
                self.unicast_cycles.add(cycle)
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        def driving(cycle):
            silent = all(cycle - back not in self.emit_cycles for back in range(1, self.hold_min + 1))
            due = egress.releases and egress.releases[0][0] <= cycle
            if self.in_hold and silent and not due:
                entry = self.in_hold.pop(0)
                heapq.heappush(egress.releases, (cycle,) + entry[1:])
                self.in_hold_returned.append((cycle, entry[2]))
            drive(cycle)

        model.on_release = released
        env.scoreboard.on_emit = emitted
        egress.drive = driving

    def clear(self):
        """From the start, and after a reset of the block, whose egress side then has
        discarded what it held."""
        self.sent = []
        self.returned = []
        self.emit_cycles = set()
        self.unicast_cycles = set()
        self.return_cycles = set()
        self.aside = []
        self.in_hold = []
        self.in_hold_returned = []
        self.packet_start = {}
        self.spans = []

    def hold(self):
        self.env.egress.release_delay = (HELD_RELEASE, HELD_RELEASE)

    def open(self, unicast_last=False):
        """With unicast_last the backlog's unicast returns wait until its multicast ones are
        back, which the walker would otherwise use."""
        egress = self.env.egress
        now = self.env.cycle
        later = now + len(egress.releases) if unicast_last else now
        egress.releases = [(now if (entry[3] >> 10) & 1 else later,) + entry[1:] for entry in egress.releases]
        heapq.heapify(egress.releases)
        egress.release_delay = (1, 1)
        self.opened = now

    def put_aside(self, cells, in_hold=False):
        """Take the returns of these cells out of the backlog."""
        egress = self.env.egress
        taken = [entry for entry in egress.releases if entry[2] in cells]
        egress.releases = [entry for entry in egress.releases if entry[2] not in cells]
        heapq.heapify(egress.releases)
        (self.in_hold if in_hold else self.aside).extend(taken)
        return len(taken)

    def give_back(self):
        now = self.env.cycle
        for entry in self.aside:
            heapq.heappush(self.env.egress.releases, (now,) + entry[1:])
        count = len(self.aside)
        self.aside = []
        return count

    def held(self):
        return len(self.env.egress.releases) + len(self.aside) + len(self.in_hold)

    def outstanding(self, cycle):
        """M of a hold that begins in this cycle."""
        return bisect_right(self.sent, cycle - 1) - bisect_right(self.returned, cycle - 2)

    def silences(self, first, last):
        """(start, length) of every run of cycles without an emitted multicast cell."""
        runs = []
        start = None
        for cycle in range(first, last + 1):
            if cycle in self.emit_cycles:
                if start is not None:
                    runs.append((start, cycle - start))
                start = None
            elif start is None:
                start = cycle
        if start is not None:
            runs.append((start, last + 1 - start))
        return runs

    def holds(self, first, last, problems):
        """The holds seen from first to last, each checked against the interface: at most
        M + 8 cycles long, and after at least 16 multicast returns since the one before.
        Returns the sum of their M."""
        total = 0
        previous_end = first
        for start, length in self.silences(first, last):
            if length < self.hold_min:
                continue
            outstanding = self.outstanding(start)
            total += outstanding
            if length > outstanding + HOLD_EXTRA_CYCLES + HOLD_SLACK:
                problems.append(f"hold from cycle {start} lasted {length} cycles with M = {outstanding}, more than "
                                f"M + {HOLD_EXTRA_CYCLES}")
            if self.unicast_beside and length >= LONG_HOLD:
                unicast = sum(1 for cycle in range(start, start + length) if cycle in self.unicast_cycles)
                if not unicast:
                    problems.append(f"hold from cycle {start} of {length} cycles stopped the unicast ports too")
            returns = sum(1 for cycle in range(previous_end, start) if cycle in self.return_cycles)
            if returns < HOLD_AFTER_RETURNS:
                problems.append(f"hold from cycle {start} after only {returns} multicast returns since cycle "
                                f"{previous_end}")
            previous_end = start + length
        return total

    def mid_packet_holds(self, first, last):
        """Holds that began while a port was inside a multicast packet and ended before it."""
        holds = [(start, length) for start, length in self.silences(first, last) if length >= self.hold_min]
        return [(start, length) for start, length in holds
                if any(begin < start and end >= start + length for begin, end in self.spans)]

    def silent_for(self, cycles):
        now = self.env.cycle
        return all(now - back not in self.emit_cycles for back in range(cycles))

    def quiet_cycles(self, first, last):
        return sum(1 for cycle in range(first, last + 1) if cycle not in self.return_cycles)


def stream_source(env, factory, mask, classes, seed):
    """Single-cell multicast packets to the mask, one class per flow, each queue held near
    STREAM_CAP cells so the replicator keeps every port busy."""
    source = McastSource(env, seed=seed, factory=factory)
    for index, tc in enumerate(classes):
        source.add_mask(mask, tc, 1.0, STREAM_CAP, (64, 64), src_port=index + 1, pri=tc)
    return source


def pop_spacing(mode, down=False):
    return ports_of_mode(mode) * (1 if down else MAINT_POP_SLOTS)


class Work:
    """Maintenance work seen done when a register read meets a predicate, with its bound:
    extra cycles, a maintenance pop per packet and 24 cycles and a link read per counted cell
    that may go ahead of it, and M of every hold from holds_from on."""

    def __init__(self, what, read, predicate, started, cells, spacing, extra=0, holds_from=None, pops=None):
        self.what = what
        self.pops = cells if pops is None else pops
        self.read = read
        self.predicate = predicate
        self.started = started
        self.cells = cells
        self.spacing = spacing
        self.extra = extra
        self.holds_from = started if holds_from is None else holds_from
        self.finished = None


async def wait_maintenance(env, stream, works):
    """Poll until every piece of work is seen done, then hold each one's time against its
    walker bound, taken from the holds seen meanwhile. Returns the bounds."""
    deadline = env.cycle + POLL_LIMIT
    while any(work.finished is None for work in works):
        for work in works:
            if work.finished is None and env.cycle >= work.started and work.predicate(await work.read()):
                work.finished = env.cycle
        if env.cycle > deadline:
            late = [work.what for work in works if work.finished is None]
            raise ScoreboardError(f"{late} not done within {POLL_LIMIT} cycles; {env.describe()}")
        await env.cycles(POLL_GAP)
    problems = []
    bounds = []
    for work in works:
        outstanding = stream.holds(work.holds_from, work.finished, problems)
        bound = (work.extra + work.pops * work.spacing + work.cells * (RELEASE_CYCLES + LINK_READ_CYCLES)
                 + outstanding + FLUSH_SLACK)
        taken = work.finished - work.started
        env.log.info("%s after %d cycles: bound %d with M summed over the holds %d, %d cycles without a multicast "
                     "return, silences of %d cycles or more %s", work.what, taken, bound, outstanding,
                     stream.quiet_cycles(work.started, work.finished), stream.hold_min,
                     [run for run in stream.silences(work.holds_from, work.finished)
                      if run[1] >= stream.hold_min][:12])
        if taken > bound + POLL_GAP:
            problems.append(f"{work.what} after {taken} cycles, bound {bound}")
        bounds.append(bound)
    if problems:
        raise ScoreboardError("\n  ".join(problems))
    return bounds


async def set_enables(env, mask):
    """Port enables written between packets, so the model takes each decision with the
    enables the block used. The multicast flows leave out the ports that are down, whose
    queues the model empties only once they are drained, so that their caps hold nothing
    back."""
    source = env.ingress.source
    for flow in source.flows:
        flow.enabled = False
    await env.wait_until(lambda: env.ingress.current is None and not env.ingress.plans, 200, "stream paused")
    await env.cycles(8)
    await env.set_port_enable(mask)
    await env.cycles(2)
    for flow in source.flows:
        if getattr(flow, "mask", None):
            flow.all_ports = getattr(flow, "all_ports", flow.mask)
            flow.mask = flow.all_ports & mask
        flow.enabled = True


async def stop_stream(env):
    env.ingress.source.stopped = True
    await env.wait_until(env.ingress.idle, 2_000, "stream stopped")


async def check_all_back(env):
    """Every cell in the free count but those the ingress side holds, every replica id back."""
    problems = []
    env.ingress.alloc_enabled = False
    await env.cycles(32)
    free = await env.apb.read_ok(regs.FREE_CELLS)
    expected = env.num_cells - len(env.ingress.held)
    if free != expected:
        problems.append(f"FREE_CELLS {free}, expected {expected} with {len(env.ingress.held)} cells at ingress")
    await check_ids_returned(env, problems)
    env.ingress.alloc_enabled = True
    if problems:
        raise ScoreboardError("after the stream:\n  " + "\n  ".join(problems))


def paused_packets(factory, count, tc, src_port):
    plans = []
    for _ in range(count):
        plans += factory.packet(64, port_mask=0b11, tc=tc, src_port=src_port, pri=tc)
    return plans


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def flush_and_aging_under_stream(dut):
    """2x100G: single-cell multicast to ports 0 and 1 keeps a replica leaving in every
    cycle, and the egress side returns a multicast address in every cycle from a backlog.
    A paused multicast queue is flushed, another ages meanwhile, and failed packets' chains
    join the walker. The first flushed cell's other copy is returned in the cycle before
    the walker's release can go, and the other copies of the last flushed cells and of the
    aged cells only after FLUSH_DONE.
    FLUSH_DONE, the aged removals and every hold keep to the interface's bounds, and every
    cell and replica id comes back."""
    env, multicast = await start_multicast(dut, 501, Mode.M2X100G, max_cycles=120_000)
    model = env.model
    admission = Admission(env)
    factory = PacketFactory()
    stream = ReleaseStream(env)
    env.egress.set_mode("fast")
    flushed = queue_of(0, 0)
    aged = queue_of(1, 2)

    # Paused queues to flush and to age, their other copies kept at egress
    stream.hold()
    hold_classes(env, [0], classes=[0])
    hold_classes(env, [1], classes=[2])
    await admission.apply([(regs.AGE_TICK, AGE_TICK), (regs.age_limit(2), AGE_LIMIT_TICKS)])
    env.ingress.send(paused_packets(factory, FLUSHED_PACKETS, 0, 5) + paused_packets(factory, AGED_PACKETS, 2, 6))
    await env.wait_until(env.ingress.idle, 1_000, "paused queues filled")
    aging_start = env.cycle

    # Every replica of the aged queue goes, and one freed early shows up as an allocation
    for entry in model.pending[aged]:
        entry.flushed = True

    env.ingress.stats.clear()
    env.ingress.source = stream_source(env, factory, 0b11, [1, 3], 501)
    await env.cycles(BACKLOG_CYCLES)
    waiting = [entry for entry in model.pending[flushed] if isinstance(entry, Replica)]
    if len(waiting) != FLUSHED_PACKETS:
        raise ScoreboardError(f"queue {flushed} holds {len(waiting)} replicas at the flush, expected {FLUSHED_PACKETS}")
    first_cell = waiting[0].cells[0]
    kept = stream.put_aside({first_cell}, in_hold=True)
    late = {entry.cells[0] for entry in waiting[-LATE_COPIES:]}
    kept += stream.put_aside(late | {entry.cells[0] for entry in model.pending[aged]})
    stream.open()
    env.log.info("egress backlog of %d returns opened at cycle %d, %d of them put aside", stream.held(), stream.opened,
                 kept)
    if kept != 1 + LATE_COPIES + AGED_PACKETS:
        raise ScoreboardError(f"{kept} other copies of the flushed and aged cells found at egress, expected "
                              f"{1 + LATE_COPIES + AGED_PACKETS}")
    await env.cycles(64)

    await env.apb.write_ok(regs.QUEUE_FLUSH, flushed)
    started = env.cycle
    model.flush(flushed)

    # Partial chains of failed packets join the walker's work inside the hold, more of them
    # than admission's hand-off holds
    async def fail_in_hold():
        await env.wait_until(lambda: stream.silent_for(HOLD_MIN + 4), 2_000, "multicast hold")
        env.ingress.stats.clear()
        for _ in range(FAILED_CHAINS):
            env.ingress.send(factory.packet(1000, port=0, tc=4, src_port=7, pri=4)[:2])

    cocotb.start_soon(fail_in_hold())
    aged_by = aging_start + (AGE_LIMIT_TICKS + 1) * AGE_TICK
    spacing = pop_spacing(Mode.M2X100G)
    flush_work = Work(f"FLUSH_DONE of queue {flushed}", lambda: read_flush_done(env, flushed), lambda bit: bit == 1,
                      started + 2, FLUSHED_PACKETS, spacing)
    aged_work = Work(f"aged replicas of queue {aged} removed", lambda: env.apb.read_ok(regs.queue_stats(aged)[0]),
                     lambda count: count == 0, aged_by, FLUSHED_PACKETS + AGED_PACKETS, spacing,
                     extra=AGED_PACKETS * AGE_REMOVE_CYCLES, holds_from=started)
    flush_bound, _ = await wait_maintenance(env, stream, [flush_work, aged_work])
    if stream.in_hold or not stream.in_hold_returned:
        raise ScoreboardError(f"the other copy of cell {first_cell} was not returned inside a hold: {stream.in_hold} "
                              f"still aside, {stream.in_hold_returned} returned")
    env.log.info("other copy of cell %d returned in cycle %d, inside the first hold", first_cell,
                 stream.in_hold_returned[0][0])

    # FLUSH_DONE came with the other copies of the last flushed cells still at egress, and
    # those and the aged cells' other copies come back after the walker's releases
    await env.cycles(AGED_PACKETS * (RELEASE_CYCLES + LINK_READ_CYCLES) + 64)
    returned = stream.give_back()
    model.settle_flushes()
    model.aged += AGED_PACKETS
    env.log.info("queue %d aged out %d cycles after its packets were queued, %d other copies of flushed and aged "
                 "cells returned after FLUSH_DONE", aged, aged_work.finished - aging_start, returned)

    await stop_stream(env)
    # enq_ready may fall only while a failed chain waits for the walker
    ready_low = env.ingress.stats.ready_low
    if ready_low > flush_bound:
        raise ScoreboardError(f"enq_ready low in {ready_low} cycles, more than the walker bound of {flush_bound}")
    hold_classes(env, [0], on=False, classes=[0])
    hold_classes(env, [1], on=False, classes=[2])
    await multicast.quiet(admission=admission)
    problems = []
    for queue, count in ((aged, AGED_PACKETS), (flushed, 0)):
        seen = await read_queue_counter(env, queue, "Q_DROP_AGED")
        if seen != count:
            problems.append(f"queue {queue} Q_DROP_AGED: read {seen}, expected {count}")
    if problems:
        raise ScoreboardError("\n  ".join(problems))
    await check_all_back(env)
    env.log.info("flush took %d cycles, enq_ready low in %d cycles, model %s", flush_work.finished - started,
                 ready_low, multicast.stats())


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def port_down_under_stream(dut):
    """4x50G: single-cell multicast to all four ports with the egress side returning a
    multicast address in every cycle from a backlog. Port 2 goes down with its queues
    full: its replicas are freed by the walker with their counts, PORT_DRAINED comes
    within the walker bound while the stream goes on to the other three ports, and the
    port comes back up."""
    env, multicast = await start_multicast(dut, 502, Mode.M4X50G, max_cycles=120_000)
    model = env.model
    factory = PacketFactory()
    stream = ReleaseStream(env)
    env.egress.set_mode("fast")
    env.ingress.stats.clear()
    env.ingress.source = stream_source(env, factory, 0b1111, [1, 3], 502)
    stream.hold()
    await env.cycles(BACKLOG_CYCLES)
    stream.open()
    await env.cycles(64)

    down = 2
    replicas = sum(isinstance(entry, Replica) for tc in range(8) for entry in model.pending[queue_of(down, tc)])
    env.log.info("port %d goes down with %d replicas queued and %d returns held at egress", down, replicas,
                 stream.held())
    await set_enables(env, 0b1111 & ~(1 << down))
    drained = Work(f"PORT_DRAINED of port {down}", lambda: env.apb.read_ok(regs.PORT_DRAINED),
                   lambda value: (value >> down) & 1, env.cycle, replicas, pop_spacing(Mode.M4X50G, down=True))
    await wait_maintenance(env, stream, [drained])
    model.settle_flushes()
    await set_enables(env, 0b1111)
    await env.cycles(400)

    await stop_stream(env)
    check_no_ready_low(env, "multicast stream with a port down")
    await multicast.quiet()
    await check_all_back(env)
    env.log.info("model %s", multicast.stats())


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def multi_cell_flush_beside_unicast(dut):
    """8x25G: multicast packets of one to four cells to ports 0 to 5 and line-rate unicast
    on ports 6 and 7, with the egress side returning from a backlog. A paused multicast
    queue of three-cell replicas is flushed, so holds stop replicas in mid-packet, and a
    port whose replica the first hold stopped halfway goes down. FLUSH_DONE, PORT_DRAINED
    and every hold keep to the interface's bounds, the unicast ports keep sending through
    each long hold, and every cell and replica id comes back."""
    env, multicast = await start_multicast(dut, 504, Mode.M8X25G, max_cycles=120_000)
    model = env.model
    factory = PacketFactory()
    stream = ReleaseStream(env)
    stream.hold_min = MULTI_CELL_HOLD_MIN
    stream.unicast_beside = True
    env.egress.set_mode("fast")
    flushed = queue_of(2, 0)
    stream.hold()
    hold_classes(env, [2], classes=[0])
    plans = []
    for _ in range(MULTI_CELL_FLUSHED):
        plans += factory.packet(3 * 256, port_mask=0b11_1111, tc=0, src_port=5, pri=0)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 2_000, "paused queue filled")

    source = stream_source(env, factory, 0b11_1111, [1, 3], 504)
    for flow in source.flows:
        flow.lengths = MULTI_CELL_LENGTHS
    for port in (6, 7):
        source.add(port, 2, 1.0, STREAM_CAP, (64, 1500), src_port=port, pri=2)
    env.ingress.stats.clear()
    env.ingress.source = source
    await env.cycles(BACKLOG_CYCLES)
    stream.open(unicast_last=True)
    env.log.info("egress backlog of %d returns opened at cycle %d", stream.held(), stream.opened)
    await env.cycles(64)

    replicas = sum(isinstance(entry, Replica) for entry in model.pending[flushed])
    await env.apb.write_ok(regs.QUEUE_FLUSH, flushed)
    model.flush(flushed)
    started = env.cycle
    spacing = pop_spacing(Mode.M8X25G)
    flush_work = Work(f"FLUSH_DONE of queue {flushed}", lambda: read_flush_done(env, flushed), lambda bit: bit == 1,
                      started + 2, 3 * replicas, spacing, pops=replicas)

    # A port whose replica the hold stopped in mid-packet goes down
    await env.wait_until(lambda: stream.silent_for(stream.hold_min + 2), 2_000, "multicast hold")
    halfway = [port for port in range(6) if isinstance(model.in_progress[port], Replica)
               and 0 < model.in_progress[port].emitted < model.in_progress[port].ncells]
    if not halfway:
        raise ScoreboardError("no port inside a multicast packet when the hold rose, so the case was not reached")
    down = halfway[0]
    rest = model.in_progress[down].ncells - model.in_progress[down].emitted
    queued = sum(isinstance(entry, Replica) for tc in range(8) for entry in model.pending[queue_of(down, tc)])
    await set_enables(env, 0xFF & ~(1 << down))
    env.log.info("port %d down in the hold at cycle %d, %d cells of its replica unsent, %d replicas queued", down,
                 env.cycle, rest, queued)
    drained = Work(f"PORT_DRAINED of port {down}", lambda: env.apb.read_ok(regs.PORT_DRAINED),
                   lambda value: (value >> down) & 1, env.cycle,
                   3 * replicas + rest + cells_of_len(MULTI_CELL_LENGTHS[1]) * queued,
                   spacing, pops=replicas + 1 + queued, holds_from=started)
    await wait_maintenance(env, stream, [flush_work, drained])
    split = stream.mid_packet_holds(stream.opened, env.cycle)
    env.log.info("holds in mid-packet: %s", split)
    if not split:
        raise ScoreboardError("no hold began inside a multicast packet and ended before its last cell, so the case "
                              "was not reached")
    model.settle_flushes()
    await set_enables(env, 0xFF)
    await env.cycles(200)
    await stop_stream(env)
    check_no_ready_low(env, "multi-cell multicast beside unicast")
    hold_classes(env, [2], on=False, classes=[0])
    await multicast.quiet()
    await check_all_back(env)
    env.log.info("model %s", multicast.stats())


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def reset_in_mid_hold(dut):
    """2x100G: a flush meets the multicast stream and a long backlog at egress, and the block
    is reset once the hold is up. The ingress side drops its pointers and the egress side
    returns nothing (DR-8). After init the stream and a flush run again with an egress side
    that returns promptly, and the pool hands out every pointer exactly once."""
    env, multicast = await start_multicast(dut, 503, Mode.M2X100G, max_cycles=160_000)
    model = env.model
    factory = PacketFactory()
    stream = ReleaseStream(env)
    env.egress.set_mode("fast")
    flushed = queue_of(1, 0)
    hold_classes(env, [1], classes=[0])
    env.ingress.send(paused_packets(factory, FLUSHED_PACKETS, 0, 5))
    await env.wait_until(env.ingress.idle, 1_000, "paused queue filled")
    env.ingress.source = stream_source(env, factory, 0b11, [1, 3], 503)
    stream.hold()
    await env.cycles(4 * BACKLOG_CYCLES)
    stream.open()
    await env.cycles(64)

    await env.apb.write_ok(regs.QUEUE_FLUSH, flushed)
    started = env.cycle
    await env.wait_until(lambda: env.cycle - started > 2 * HOLD_AFTER_RETURNS and stream.silent_for(8), 2_000,
                         "multicast hold")
    done = await read_flush_done(env, flushed)
    env.log.info("reset %d cycles after the flush, FLUSH_DONE %d, %d returns queued at egress", env.cycle - started,
                 done, stream.held())
    if done:
        raise ScoreboardError(f"FLUSH_DONE of queue {flushed} back with {stream.held()} multicast returns queued, so "
                              f"the case did not reset in mid-hold")
    await env.reset()
    stream.clear()
    await env.wait_init()
    await env.bring_up(Mode.M2X100G)
    env.egress.set_mode("fast")

    # Stream and flush again, returns one cycle after each read
    hold_classes(env, [1], classes=[0])
    env.ingress.send(paused_packets(factory, FLUSHED_PACKETS, 0, 5))
    await env.wait_until(env.ingress.idle, 1_000, "paused queue filled after reset")
    env.ingress.source = stream_source(env, factory, 0b11, [1, 3], 504)
    stream.open()
    await env.cycles(200)
    await env.apb.write_ok(regs.QUEUE_FLUSH, flushed)
    model.flush(flushed)
    await env.cycles(2)
    await wait_maintenance(env, stream, [Work(f"FLUSH_DONE of queue {flushed} after reset",
                                              lambda: read_flush_done(env, flushed), lambda bit: bit == 1, env.cycle,
                                              FLUSHED_PACKETS, pop_spacing(Mode.M2X100G))])
    model.settle_flushes()
    await stop_stream(env)
    hold_classes(env, [1], on=False, classes=[0])
    await multicast.quiet()
    await check_all_back(env)
    await take_every_pointer(env)
