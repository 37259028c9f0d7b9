"""The multicast hold raised by the maintenance walkers of both halves of the two-lane build."""
import random

import cocotb

from ltm_env import regs
from ltm_env.hooks import CycleHooks
from ltm_env.maintenance import read_flush_done
from ltm_env.multicast import McastSource, Replica, check_no_ready_low, start_multicast
from ltm_env.params import (MODE_4X100G, MODE_8X50G, NUM_PORTS, Tag, half_of_port, mode_name, ports_of_mode,
                             queue_of)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import hold_classes
from ltm_env.traffic import PacketFactory
from test_maint_release import (FLUSH_SLACK, HOLD_SLACK, LINK_READ_CYCLES, LONG_HOLD, MAINT_POP_SLOTS, RELEASE_CYCLES,
                                ReleaseStream, Work, check_all_back, stop_stream, wait_maintenance)

# Bound on a waiting release at credit depth 16, that is 24 + M with M at most the depths
# of the mode's ports plus two (interface, Two-lane build)
TABLE_BOUND = {MODE_4X100G: 90, MODE_8X50G: 154}
CREDIT_DEPTH = 16
HALVES = 2

# A silence this long is a hold; shorter ones are unicast slots and maintenance pops
HOLD_MIN = 5

# Egress returns
BURST_SHARE = 5 / 8
BURST_MAX = 48
FILL_MIN = 8
CREDIT_MARGIN = 2
# Unicast ports never hold a multicast address, so their depth leaves M alone
UNICAST_DEPTH = 64
# Ports that take unicast alone; every other port of the mode takes multicast
UNICAST_PORTS = {MODE_8X50G: (6, 7), MODE_4X100G: (3,)}

# Multicast ports at a deep credit setting: bursts that run until every held multicast
# address is back, on one release lane, so a hold lasts about its M. Jumbo flushed packets
# keep the walker busy over several bursts.
DEEP_DEPTH = 64
DEEP_BURST_MAX = 1 << 20
DEEP_LENGTH = 9216
NEAR_SHARE = 0.75
HOLD_EXTRA = 8

# One walker held in every burst on its lane while the other is taken as fast as it hands
# its releases over. The gap lets the held walker's release through, and its next one comes
# early in the next burst, so it loses the lane for the 16th time in each burst. The jitter
# moves that cycle against the other walker's hand-overs.
MEET_BURST = 30
MEET_JITTER = 4
MEET_GAP = 2
MEET_LONG = 9216
MEET_SHORT = 1536
MEET_HOLDS = 24

# Traffic
STREAM_CLASSES = (1, 3)
UNICAST_CLASS = 2
STREAM_CAP = 24
FLUSHED_PACKETS = 12
FLUSHED_LENGTH = 2048
WARM_UP_CYCLES = 600
SETTLE_CYCLES = 200


def is_multicast(tag):
    return bool(Tag.unpack(tag).mcast)


class BurstReturns:
    """Our egress side reads every cell at once and keeps its address until it returns it,
    with the port's credit in the same cycle or later, so no address comes back after its
    credit. It lets multicast addresses build up, then returns one in every cycle on each
    of its burst lanes, so the counted releases of the walkers of those halves lose to them.
    Unicast addresses go back on the other lanes and between bursts. In prompt mode
    everything goes back as soon as a lane is free."""

    def __init__(self, env, multicast_ports, depth=CREDIT_DEPTH, burst_max=BURST_MAX):
        self.env = env
        self.multicast_ports = multicast_ports
        self.depth = depth
        self.burst_max = burst_max
        self.prompt = True
        self.lanes = tuple(range(HALVES))
        self.bursting = False
        self.since = 0
        self.bursts = 0
        self.owed = [0] * NUM_PORTS
        self.next_port = 0
        self.burst_at = int(BURST_SHARE * depth * len(self.multicast_ports))
        env.egress.drive = self.drive

    def start(self, lanes):
        self.lanes = tuple(lanes)
        self.prompt = False
        self.bursting = False
        self.bursts = 0
        self.since = self.env.cycle

    def stop(self):
        self.prompt = True

    def _pick(self, wanted, count, fullest=False):
        """Round robin over the ports, or the ports with the most cells outstanding first,
        oldest matching entry of each port first."""
        egress = self.env.egress
        picked = []
        taken = {}
        order = [(self.next_port + step) % NUM_PORTS for step in range(NUM_PORTS)]
        if fullest:
            order.sort(key=lambda port: -egress.ports[port].outstanding)
        for port in order + order:
            if len(picked) == count:
                break
            fifo = egress.ports[port].fifo
            skip = taken.get(port, 0)
            for entry in fifo:
                if wanted(entry):
                    if skip:
                        skip -= 1
                        continue
                    picked.append((port, entry))
                    taken[port] = taken.get(port, 0) + 1
                    break
        if picked:
            self.next_port = (picked[-1][0] + 1) % NUM_PORTS
        return picked

    def _starts(self, cycle, held):
        egress = self.env.egress
        full = any(egress.ports[port].outstanding >= self.depth - CREDIT_MARGIN for port in self.multicast_ports)
        return full or (cycle - self.since >= FILL_MIN and held >= self.burst_at)

    def _mode(self, cycle):
        egress = self.env.egress
        held = sum(1 for state in egress.ports for entry in state.fifo if is_multicast(entry[1]))
        if self.bursting:
            if held < len(self.lanes) or cycle - self.since >= self.burst_max:
                self.bursting = False
                self.since = cycle
        elif self._starts(cycle, held):
            self.bursting = True
            self.since = cycle
            self.bursts += 1

    def drive(self, cycle):
        env = self.env
        egress = env.egress
        egress.releasing = None
        egress.releasing_set = set()

        # Returns
        lanes = list(range(HALVES))
        if self.prompt:
            picked = self._pick(lambda entry: True, HALVES)
        else:
            self._mode(cycle)
            picked = []
            if self.bursting:
                picked = self._pick(lambda entry: is_multicast(entry[1]), len(self.lanes), fullest=True)
                if len(picked) < len(self.lanes):
                    picked = []
                lanes = list(self.lanes) + [lane for lane in lanes if lane not in self.lanes]
            if len(picked) < HALVES and not (self.bursting and len(self.lanes) == HALVES):
                picked += self._pick(lambda entry: not is_multicast(entry[1]), HALVES - len(picked))
        slots = [None] * HALVES
        for lane, (port, entry) in zip(lanes, picked):
            cell, tag, signature, _ = entry
            egress.ports[port].fifo.remove(entry)
            seen = env.sram.read(cell)
            if seen != signature:
                raise ScoreboardError(f"port {port} read cell {cell} holding {seen}, expected {signature}")
            self.owed[port] += 1
            slots[lane] = (cell, tag)
            egress.releasing_set.add(cell)
            egress.release_cycles[cell] = cycle
            egress.lane_releases[lane] += 1
            env.model.on_release(cell, tag)
        egress._drive_releases(slots)

        # One credit per port and cycle, never ahead of the address
        credits = 0
        for port in range(NUM_PORTS):
            if self.owed[port]:
                self.owed[port] -= 1
                egress.ports[port].outstanding -= 1
                credits |= 1 << port
        egress.credit.set(credits)


class PacedBursts(BurstReturns):
    """Multicast returns in bursts of about MEET_BURST cycles on the burst lanes, each
    followed by MEET_GAP cycles in which only unicast addresses go back."""

    def __init__(self, env, multicast_ports, depth=CREDIT_DEPTH, burst_max=BURST_MAX):
        super().__init__(env, multicast_ports, depth, burst_max)
        self.rng = random.Random(env.seed)

    def _starts(self, cycle, held):
        if cycle - self.since < MEET_GAP or held < len(self.lanes):
            return False
        self.burst_max = MEET_BURST + self.rng.randint(0, MEET_JITTER)
        return True


class HalfWatch:
    """Per half, the cycles in which it sent a multicast cell and those in which one of its
    multicast ports had credit and a replica to send, and the same for the unicast ports
    of both halves together."""

    def __init__(self, env, multicast_ports, unicast_ports):
        self.env = env
        self.multicast_ports = multicast_ports
        self.unicast_ports = unicast_ports
        self.sent = [set() for _ in range(HALVES)]
        self.waiting = [set() for _ in range(HALVES)]
        self.unicast_sent = set()
        self.unicast_waiting = set()
        on_emit = env.scoreboard.on_emit

        def emitted(cycle, port, cell, sop, eop, length, tc, ce, tag):
            if is_multicast(tag):
                self.sent[half_of_port(port)].add(cycle)
            else:
                self.unicast_sent.add(cycle)
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        env.scoreboard.on_emit = emitted
        CycleHooks(env).samplers.append(self._sample)

    def _credit(self, port):
        return self.env.egress.ports[port].outstanding < self.env.model.config.credit_depth[port]

    def _replica(self, port):
        model = self.env.model
        if isinstance(model.in_progress[port], Replica):
            return True
        return any(isinstance(entry, Replica) for tc in STREAM_CLASSES for entry in model.pending[queue_of(port, tc)])

    def _unicast(self, port):
        model = self.env.model
        return model.in_progress[port] is not None or bool(model.pending[queue_of(port, UNICAST_CLASS)])

    def _sample(self, cycle):
        for port in self.multicast_ports:
            if self._credit(port) and self._replica(port):
                self.waiting[half_of_port(port)].add(cycle)
        if any(self._credit(port) and self._unicast(port) for port in self.unicast_ports):
            self.unicast_waiting.add(cycle)
        return False

    def holds(self, half, first, last):
        """(start, length) of the runs of at least HOLD_MIN cycles without a multicast cell of
        the half while one of its ports had one to send and credit, but for the last cycles
        of a run, in which the emission restarts."""
        runs = []
        start = None
        for cycle in range(first, last + 2):
            if cycle <= last and cycle not in self.sent[half]:
                if start is None:
                    start = cycle
                continue
            if start is not None and cycle - start >= HOLD_MIN:
                waiting = sum(1 for inside in range(start, cycle) if inside in self.waiting[half])
                if waiting >= cycle - start - HOLD_SLACK:
                    runs.append((start, cycle - start))
            start = None
        return runs

    def unicast_in(self, start, length):
        """Unicast cells sent in a run, or None when no unicast port could send in all of it."""
        cycles = range(start, start + length)
        if not all(cycle in self.unicast_waiting for cycle in cycles):
            return None
        return sum(1 for cycle in cycles if cycle in self.unicast_sent)


def stream_source(env, factory, multicast_ports, unicast_ports, seed):
    """Multicast in two classes from both lanes, and unicast to ports that take no multicast.
    A port whose next cell is multicast stops for the whole hold, so only such ports show
    unicast going on."""
    source = McastSource(env, seed=seed, factory=factory)
    mask = sum(1 << port for port in multicast_ports)
    for index, tc in enumerate(STREAM_CLASSES):
        for lane in range(HALVES):
            source.add_mask(mask, tc, 1.0, STREAM_CAP, (64, 1024), src_port=2 * index + lane + 2, pri=tc)
    for port in unicast_ports:
        source.add(port, UNICAST_CLASS, 1.0, STREAM_CAP, (64, 1500), src_port=port % HALVES + 6,
                   pri=UNICAST_CLASS)
    return source


def flushed_packets(factory, tc, length=FLUSHED_LENGTH):
    """Multicast to ports 0 and 1, one in each half, from both lanes."""
    plans = []
    for index in range(FLUSHED_PACKETS):
        plans += factory.packet(length, port_mask=0b11, tc=tc, src_port=index % HALVES, pri=tc)
    return plans


def table_bound(mode, depth):
    """24 + M, with M at most the credit depths of the mode's ports plus one per release lane
    (interface, Two-lane build)"""
    return RELEASE_CYCLES + ports_of_mode(mode) * depth + HALVES


async def flush_under_bursts(env, stream, returns, watch, mode, queues, what, lanes=(0, 1), held=True,
                             table=None, finished=None):
    """Flush the queues under bursts of multicast returns on the given release lanes.
    FLUSH_DONE of each must come within the walker bound, and the hold must be seen in both
    halves, or in neither when held is False. Returns the holds as (start, cycles, M), and
    fills finished, when given, with the cycle each queue's FLUSH_DONE was seen in."""
    model = env.model
    ports = ports_of_mode(mode)
    spacing = ports // HALVES * MAINT_POP_SLOTS
    cells = {queue: sum(entry.ncells for entry in model.pending[queue] if isinstance(entry, Replica))
             for queue in queues}
    pops = {queue: sum(1 for entry in model.pending[queue] if isinstance(entry, Replica)) for queue in queues}
    if any(pops[queue] != FLUSHED_PACKETS for queue in queues):
        raise ScoreboardError(f"{what}: replicas waiting {pops}, expected {FLUSHED_PACKETS} in each queue")
    returns.start(lanes)
    await env.cycles(2 * BURST_MAX)
    works = []
    for queue in queues:
        await env.apb.write_ok(regs.QUEUE_FLUSH, queue)
        model.flush(queue)
        works.append(Work(f"FLUSH_DONE of queue {queue} (half {half_of_port(queue // 8)})",
                          lambda queue=queue: read_flush_done(env, queue), lambda bit: bit == 1, env.cycle + 2,
                          cells[queue], spacing, pops=pops[queue]))
    first = works[0].started
    await wait_maintenance(env, stream, works)
    last = max(work.finished for work in works)
    if finished is not None:
        finished.update((queue, work.finished) for queue, work in zip(queues, works))
    returns.stop()
    await env.cycles(SETTLE_CYCLES)
    model.settle_flushes()

    problems = []
    table = table or TABLE_BOUND[mode]
    bound_cells = table - RELEASE_CYCLES
    holds = [(start, length, stream.outstanding(start), watch.unicast_in(start, length))
             for start, length in stream.silences(first, last) if length >= HOLD_MIN]
    env.log.info("%s: %d bursts, holds (start, cycles, M, unicast cells) %s, %d of them inside a multicast packet",
                 what, returns.bursts, holds[:16], len(stream.mid_packet_holds(first, last)))
    for start, length, outstanding, unicast in holds:
        if outstanding > bound_cells:
            problems.append(f"hold from cycle {start}: M = {outstanding}, above the {bound_cells} that an egress "
                            f"side returning no address after its credit can reach")
        if unicast == 0:
            problems.append(f"hold from cycle {start} of {length} cycles sent no unicast cell while a unicast port "
                            f"had a packet and credit")
    if held and all(hold[3] is None for hold in holds):
        problems.append(f"{what}: no unicast port had a packet and credit through a whole hold, so unicast beside "
                        f"the hold was not checked")
    for work in works:
        table_bound = work.pops * work.spacing + work.cells * (table + LINK_READ_CYCLES) + FLUSH_SLACK
        env.log.info("%s after %d cycles, %d cells, bound from the table %d", work.what,
                     work.finished - work.started, work.cells, table_bound)
        if work.finished - work.started > table_bound:
            problems.append(f"{work.what} after {work.finished - work.started} cycles, table bound {table_bound}")

    # The hold in each half, and never in one half alone. With one burst lane the ports run
    # out of credit, and a credit coming back is seen a few cycles before its cell, so we
    # take only runs that a hold of a walker caught in a burst would reach.
    shortest = HOLD_MIN if len(lanes) == HALVES else LONG_HOLD
    seen = []
    for half in range(HALVES):
        runs = [run for run in watch.holds(half, first, last) if run[1] >= shortest]
        env.log.info("%s: half %d sent no multicast cell while one waited with credit in %s", what, half, runs[:16])
        seen.append(runs)
        other = 1 - half
        for start, length in runs:
            inside = [cycle for cycle in range(start + HOLD_SLACK, start + length - HOLD_SLACK)
                      if cycle in watch.sent[other]]
            if inside:
                problems.append(f"half {half} held multicast from cycle {start} for {length} cycles while half "
                                f"{other} sent multicast cells in cycles {inside[:8]}")
    if not held and any(seen):
        problems.append(f"{what}: the hold rose with no multicast return on the release lane of the walker's half")
    elif held and not all(seen):
        problems.append(f"{what}: the hold was not seen in both halves (runs per half {[len(runs) for runs in seen]}, "
                        f"{returns.bursts} bursts), so the case was not reached")
    if problems:
        raise ScoreboardError(f"{what}:\n  " + "\n  ".join(problems))
    return [(start, length, outstanding) for start, length, outstanding, _ in holds]


async def return_held_cells(env):
    """The ingress side gives its addresses back in discarded packets, so the pool must hold
    every cell again."""
    ingress = env.ingress
    ingress.alloc_enabled = False
    await env.cycles(8)
    factory = PacketFactory()
    held = len(ingress.held)
    for index in range(held):
        ingress.send(factory.packet(64, port=0, tc=0, src_port=index % HALVES, discard=1))
    await env.wait_until(ingress.idle, 2_000, "held addresses discarded")
    await env.cycles(32)
    free = await env.apb.read_ok(regs.FREE_CELLS)
    if free != env.num_cells or env.model.expected_free() != env.num_cells:
        raise ScoreboardError(f"FREE_CELLS {free} after {held} held addresses were discarded, expected "
                              f"{env.num_cells} (model {env.model.expected_free()})")
    env.log.info("every address back: FREE_CELLS %d after %d held addresses were discarded", free, held)
    ingress.alloc_enabled = True


async def setup(dut, seed, mode, flushed_classes, depth=CREDIT_DEPTH, flushed_length=FLUSHED_LENGTH,
                lengths=None, returns_class=None):
    env, multicast = await start_multicast(dut, seed, mode, max_cycles=120_000)
    if env.lanes != HALVES:
        raise ScoreboardError(f"the top has {env.lanes} lane(s); this case needs the two-lane build")
    unicast_ports = UNICAST_PORTS[mode]
    multicast_ports = [port for port in range(ports_of_mode(mode)) if port not in unicast_ports]
    stream = ReleaseStream(env)
    stream.hold_min = HOLD_MIN
    stream.unicast_beside = True
    returns = (returns_class or BurstReturns)(env, multicast_ports, depth,
                                              BURST_MAX if depth == CREDIT_DEPTH else DEEP_BURST_MAX)
    for port in unicast_ports:
        await env.set_credit_depth(port, max(UNICAST_DEPTH, depth))
    if depth != CREDIT_DEPTH:
        for port in multicast_ports:
            await env.set_credit_depth(port, depth)
    watch = HalfWatch(env, multicast_ports, unicast_ports)
    factory = PacketFactory()

    # Paused multicast queues in both halves
    hold_classes(env, [0, 1], classes=flushed_classes)
    await env.cycles(4)
    for tc in flushed_classes:
        env.ingress.send(flushed_packets(factory, tc, (lengths or {}).get(tc, flushed_length)))
    await env.wait_until(env.ingress.idle, 2_000, "flushed queues filled")
    end = env.model.replication_end()
    await env.wait_until(lambda: env.cycle > end, 2_000, "every replica appended")

    env.ingress.stats.clear()
    env.ingress.source = stream_source(env, factory, multicast_ports, unicast_ports, seed)
    await env.cycles(WARM_UP_CYCLES)
    return env, multicast, stream, returns, watch


async def finish(env, multicast, flushed_classes):
    await stop_stream(env)
    check_no_ready_low(env, "multicast stream with flushes in both halves")
    hold_classes(env, [0, 1], on=False, classes=flushed_classes)
    await multicast.quiet()
    await check_all_back(env)
    await return_held_cells(env)
    env.log.info("model %s", multicast.stats())


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def hold_by_each_walker_8x50g(dut):
    """8x50G: multicast to ports 0 to 5 and unicast to ports 6 and 7, while the egress side
    returns multicast addresses in bursts on both release lanes. Paused multicast queues on
    port 0 (half 0) and port 1 (half 1) are flushed, first one, then the other, then a second
    pair together, so each walker alone and both at once raise the hold. A third pair is
    flushed one by one under bursts on lane 1 alone, which hold the walker of half 1 and
    not that of half 0. Every hold stops the multicast cells of both halves, keeps within
    M + 8 with M within the table's, and lets unicast through. FLUSH_DONE comes within the
    walker bound, and every cell comes back."""
    classes = (0, 4, 5)
    env, multicast, stream, returns, watch = await setup(dut, 651, MODE_8X50G, classes)
    name = mode_name(MODE_8X50G, HALVES)
    await flush_under_bursts(env, stream, returns, watch, MODE_8X50G, [queue_of(0, 0)],
                             f"{name}, walker of half 0")
    await flush_under_bursts(env, stream, returns, watch, MODE_8X50G, [queue_of(1, 0)],
                             f"{name}, walker of half 1")
    await flush_under_bursts(env, stream, returns, watch, MODE_8X50G, [queue_of(0, 4), queue_of(1, 4)],
                             f"{name}, both walkers")

    # Bursts on lane 1 alone hold the walker of half 1 and leave that of half 0 free
    await flush_under_bursts(env, stream, returns, watch, MODE_8X50G, [queue_of(0, 5)],
                             f"{name}, walker of half 0, bursts on lane 1", lanes=(1,), held=False)
    await flush_under_bursts(env, stream, returns, watch, MODE_8X50G, [queue_of(1, 5)],
                             f"{name}, walker of half 1, bursts on lane 1", lanes=(1,))
    await finish(env, multicast, classes)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def hold_by_both_walkers_4x100g(dut):
    """4x100G: as above with multicast to ports 0 to 2 and unicast to port 3, and the paused
    multicast queues on ports 0 and 1 flushed together."""
    classes = (0,)
    env, multicast, stream, returns, watch = await setup(dut, 652, MODE_4X100G, classes)
    await flush_under_bursts(env, stream, returns, watch, MODE_4X100G, [queue_of(0, 0), queue_of(1, 0)],
                             f"{mode_name(MODE_4X100G, HALVES)}, both walkers")
    await finish(env, multicast, classes)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def hold_near_bound_deep_credit_8x50g(dut):
    """8x50G with every port at credit depth 64: a paused multicast queue of jumbo packets on
    port 1 (half 1) is flushed while the egress side builds up multicast addresses and returns
    them in bursts on lane 1 that last until all are back. The walker of half 1 waits in each
    burst, so a hold lasts about its M. M goes beyond what depth 16 allows, a hold reaches
    three quarters of M + 8 and never more than M + 8, FLUSH_DONE comes within the walker
    bound of the deep table, unicast flows through every hold, and every cell comes back."""
    classes = (6,)
    mode = MODE_8X50G
    env, multicast, stream, returns, watch = await setup(dut, 653, mode, classes, DEEP_DEPTH, DEEP_LENGTH)
    shallow = TABLE_BOUND[mode] - RELEASE_CYCLES
    holds = await flush_under_bursts(env, stream, returns, watch, mode, [queue_of(1, 6)],
                                     f"{mode_name(mode, HALVES)}, depth {DEEP_DEPTH}, walker of half 1, bursts on "
                                     f"lane 1", lanes=(1,), table=table_bound(mode, DEEP_DEPTH))
    near = [hold for hold in holds if hold[2] > shallow and hold[1] >= NEAR_SHARE * (hold[2] + HOLD_EXTRA)]
    longest = max(holds, key=lambda hold: hold[1], default=None)
    env.log.info("depth %d: %d holds, longest (start, cycles, M) %s, %d beyond M = %d and within a quarter of "
                 "M + 8", DEEP_DEPTH, len(holds), longest, len(near), shallow)
    if not near:
        raise ScoreboardError(f"no hold with M above {shallow} lasted {NEAR_SHARE:.0%} of M + {HOLD_EXTRA} (longest "
                              f"{longest}), so the hold near its bound was not reached")
    await finish(env, multicast, classes)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def grant_meets_last_loss_8x50g(dut):
    """8x50G: each walker in turn loses the count lane in every burst of multicast returns on
    its lane, and reaches its 16th loss there, while the other walker frees a queue of jumbo
    replicas with its own lane free of multicast returns, so it is taken every few cycles.
    One is then often taken in the cycle the other loses the lane for the last time, and the
    hold rises all the same and stays up for the latter. First the walker of half 0 is held
    beside that of half 1, then the other way round, each time for at least MEET_HOLDS holds
    before the other walker's FLUSH_DONE. Every hold stops both halves, keeps within M + 8
    and lets unicast through, FLUSH_DONE comes within the walker bound, and every cell comes
    back."""
    held_class, taken_class = 4, 0
    classes = (taken_class, held_class)
    mode = MODE_8X50G
    lengths = {held_class: MEET_SHORT, taken_class: MEET_LONG}
    env, multicast, stream, returns, watch = await setup(dut, 654, mode, classes, lengths=lengths,
                                                         returns_class=PacedBursts)
    name = mode_name(mode, HALVES)
    for held_half in range(HALVES):
        taken_half = 1 - held_half
        held_queue = queue_of(held_half, held_class)
        taken_queue = queue_of(taken_half, taken_class)
        finished = {}
        what = f"{name}, walker of half {held_half} held beside that of half {taken_half}"
        holds = await flush_under_bursts(env, stream, returns, watch, mode, [held_queue, taken_queue], what,
                                         lanes=(held_half,), finished=finished)

        # Holds raised while the other walker still had releases to hand over
        beside = [hold for hold in holds if hold[0] < finished[taken_queue]]
        env.log.info("%s: %d bursts, %d holds before FLUSH_DONE of queue %d", what, returns.bursts, len(beside),
                     taken_queue)
        if len(beside) < MEET_HOLDS:
            raise ScoreboardError(f"{what}: {len(beside)} holds while the walker of half {taken_half} still had "
                                  f"releases, fewer than {MEET_HOLDS}, so the meeting was not reached")
    await finish(env, multicast, classes)
