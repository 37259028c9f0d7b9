"""The deep replica FIFO: lossless broadcast under SR-4 load, replicas behind unicast, port down and reset."""
import random
from bisect import bisect_right
from collections import deque

import cocotb

from ltm_env import regs
from ltm_env.hooks import CycleHooks
from ltm_env.model import LOSSLESS_DROP, STATUS_BIT
from ltm_env.multicast import Replica, port_list, start_multicast
from ltm_env.params import MAX_PKT_CELLS, NUM_GROUPS, NUM_PORTS, Event, Mode, group_of, queue_of
from ltm_env.pfc import (WIRE_OVERHEAD_BYTES, LineSource, PfcMonitor, headroom_cells, id_headroom,
                         own_frame_cycles, port_bytes_per_cycle, quantum_cycles)
from ltm_env.scoreboard import ScoreboardError
from ltm_env.thresholds import Admission, hold_classes
from ltm_env.traffic import PacketFactory
from test_reset import reset_with_pulses

FRAME_BYTES = 64
CELLS_PER_REPLICA_ID = 2

# Cycles from a first beat until the event counters show its packet, with margin
EVENT_SETTLE = 8

# SR-4 case: cable and partner response in cycles, shared pools and limits
PARTNER_DELAY = 64
LOSSLESS_PRI = 3
ID_POOL = 512
EGRESS_POOL = 8192
INGRESS_POOL = 2048
UNICAST_ALPHA = 4
XON_HYST = 16
TRAFFIC_CYCLES = 7_000
ID_POLL_CYCLES = 64
# In-flight term of the cell partition: the allocation prefetch and the descriptors of
# each port
PREFETCH_CELLS = 16
DESCRIPTORS_PER_PORT = 5

# Replicas held behind unicast: one multicast packet in this many single-cell packets
MULTICAST_EVERY = 4
HELD_PACKETS = 400
FIFO_TC = 2
MULTICAST_SRC = (7, 1)
DRAINED_POLL_GAP = 8
# Packets that must certainly wait in the FIFO for the case to be reached
MIN_WAITING = 200
# PORT_DRAINED reads with port 7 down while the unicast still runs
DOWN_UNICAST_READS = 30

# Counter indices in a queue's slot
COUNTER = {name: index for index, name in enumerate(regs.QUEUE_COUNTER_NAMES)}
DROP_COUNTERS = ["Q_DROP_BYTES", "Q_DROP_THRESHOLD", "Q_DROP_LOSSLESS", "Q_DROP_STREAM", "Q_DROP_PORT_DOWN",
                 "Q_DROP_AGED", "Q_DROP_STORM"]
EARLY_STATUS = ((1 << STATUS_BIT["REL_EARLY"]) | (1 << STATUS_BIT["CREDIT_EARLY"])
                | (1 << STATUS_BIT["CREDIT_OVER"]))


def fail_if(problems, what):
    if problems:
        raise ScoreboardError(f"{what}:\n  " + "\n  ".join(problems))


def num_replicas(env):
    """Replica ids of the build: 8,192 with 16,384 cells, 1,024 with 2,048."""
    return env.num_cells // CELLS_PER_REPLICA_ID


def ids_field(word, shift=0):
    return (word >> shift) & regs.MC_IDS_FIELD_MASK


async def read_queue_counter(env, queue, name):
    low, high = regs.queue_counter(queue, COUNTER[name])
    value = await env.apb.read_ok(low)
    return value | (await env.apb.read_ok(high) << 32)


async def check_queue_counters(env, expected, problems):
    """Q_ENQ_PKTS and the drop counters of each queue in expected, a drop counter not
    named there at zero."""
    for queue, values in sorted(expected.items()):
        for name in ["Q_ENQ_PKTS"] + DROP_COUNTERS:
            want = values.get(name, 0)
            seen = await read_queue_counter(env, queue, name)
            if seen != want:
                problems.append(f"queue {queue} {name}: read {seen}, expected {want}")


async def check_ids_returned(env, problems):
    """MC_IDS_USED and every G_MC_IDS_USED back at zero."""
    used = ids_field(await env.apb.read_ok(regs.MC_IDS_USED))
    if used:
        problems.append(f"MC_IDS_USED is {used} with every replica gone")
    for group in range(NUM_GROUPS):
        word = await env.apb.read_ok(regs.g_mc_ids_used(group))
        if word:
            problems.append(f"G_MC_IDS_USED of group {group}: shared {ids_field(word)}, "
                            f"headroom {ids_field(word, regs.MC_IDS_HEADROOM_SHIFT)} with every replica gone")


class AppendLog:
    """Admitted packets in the order of their last beats, for a bound on the replicas
    appended so far.

    Replicas are appended one per cycle in cycles without a unicast append, so by cycle t
    at most (t - first + 1) less the unicast appends since the first multicast packet ended.
    A unicast packet is appended between its last beat and its first cell on the egress
    side, so every unicast packet that ended after the first multicast packet and has
    started to leave by t counts, whatever the append latency.
    """

    def __init__(self, env):
        self.env = env
        self.admitted = False
        self.clear()
        scoreboard = env.scoreboard
        on_beat = scoreboard.on_beat
        model = env.model
        start_packet = model.start_packet

        def logged(cycle, plan, cell, events):
            on_beat(cycle, plan, cell, events)
            if plan.sop:
                self.admitted = Event.ADMIT in events
            if plan.eop and self.admitted:
                self.admitted = False
                ports = [port for port in port_list(plan.port_mask) if model.config.port_up(port)]
                if len(ports) > 1:
                    self.index_of[plan.serial] = len(self.ports)
                    self.ends.append(cycle)
                    self.ports.append(ports)
                    self.replicas_before.append(self.replicas_before[-1] + len(ports))
                else:
                    self.unicast_end[plan.serial] = cycle
                    self.unicast += 1

        def starting(port, tc):
            entry = start_packet(port, tc)
            self._started(entry, env.cycle)
            return entry

        scoreboard.on_beat = logged
        model.start_packet = starting

    def clear(self):
        self.unicast = 0
        self.unicast_end = {}
        self.unicast_starts = []
        self.ends = []
        self.ports = []
        self.replicas_before = [0]
        self.index_of = {}
        self.replicas_checked = 0
        self.early = []

    def _started(self, entry, cycle):
        if isinstance(entry, Replica):
            if entry.packet.serial not in self.index_of:
                return
            self.replicas_checked += 1
            position = self.position(entry)
            if position > self.spare(cycle) and len(self.early) < 8:
                self.early.append(f"cycle {cycle}: the replica of packet {entry.packet.serial} to port "
                                  f"{entry.port}, number {position} in append order, leaves after at most "
                                  f"{self.spare(cycle)} cycles without a unicast append")
            return
        ended = self.unicast_end.pop(entry.serial, None)
        if ended is not None and self.ends and ended >= self.ends[0]:
            self.unicast_starts.append(cycle)

    @property
    def replicas(self):
        return self.replicas_before[-1]

    def spare(self, cycle):
        """Most replicas that can have been appended by a cycle."""
        if not self.ends:
            return 0
        return max(0, cycle - self.ends[0] + 1 - bisect_right(self.unicast_starts, cycle))

    def behind(self, cycle):
        """Replicas of packets ended by a cycle that cannot have been appended yet."""
        return self.replicas_before[bisect_right(self.ends, cycle)] - self.spare(cycle)

    def packets_waiting(self, cycle):
        """Packets ended by a cycle whose last replica cannot have been appended yet."""
        ended = bisect_right(self.ends, cycle)
        done = bisect_right(self.replicas_before, self.spare(cycle)) - 1
        return max(0, ended - done)

    def position(self, replica):
        """Place of a replica in append order, from 1."""
        index = self.index_of[replica.packet.serial]
        return self.replicas_before[index] + self.ports[index].index(replica.port) + 1

    def surely_waiting(self, replica, cycle):
        """The replica cannot have been appended by the cycle."""
        return self.position(replica) > self.spare(cycle)


class MaskedLineSource(LineSource):
    """Line-rate flows that start no frame while the partner holds them back, some of them
    to a multicast mask."""

    def add_mask(self, mask, src_port, pri, tc, rate):
        flow = self.add(src_port, pri, port_list(mask)[0], tc, rate, (FRAME_BYTES, FRAME_BYTES))
        flow.mask = mask
        return flow

    def __next__(self):
        if self.stopped:
            raise StopIteration
        now = self.env.cycle
        best = None
        for flow in self.flows:
            if not self.env.link.may_start(flow.src_port, flow.pri, now):
                flow.next_time = max(flow.next_time, now)
                flow.paused_cycles += 1
                continue
            if flow.next_time <= now and (best is None or flow.next_time < best.next_time):
                best = flow
        if best is None:
            return []
        best.next_time = max(best.next_time, now - 1) + (FRAME_BYTES + WIRE_OVERHEAD_BYTES) / best.rate
        best.sent_packets += 1
        best.sent_bytes += FRAME_BYTES
        mask = getattr(best, "mask", 1 << best.port)
        plans = self.factory.packet(FRAME_BYTES, port_mask=mask, tc=best.tc, src_port=best.src_port, pri=best.pri)
        best.serials.append(plans[0].serial)
        return plans


class MixedStream:
    """Single-cell packets back to back: a multicast packet in every few, unicast to the
    given ports otherwise, so each multicast packet leaves the replicator one spare cycle.
    Unicast goes on after the last multicast packet until running is cleared."""

    def __init__(self, factory, masks, unicast_ports, tc=FIFO_TC, every=MULTICAST_EVERY):
        self.factory = factory
        self.masks = deque(masks)
        self.unicast_ports = list(unicast_ports)
        self.tc = tc
        self.every = every
        self.count = 0
        self.running = True
        self.unicast_sent = [0] * NUM_PORTS

    def __iter__(self):
        return self

    def __next__(self):
        if not self.running:
            raise StopIteration
        self.count += 1
        if self.masks and self.count % self.every == 0:
            src_port, pri = MULTICAST_SRC
            return self.factory.packet(FRAME_BYTES, port_mask=self.masks.popleft(), tc=self.tc,
                                       src_port=src_port, pri=pri)
        port = self.unicast_ports[self.count % len(self.unicast_ports)]
        self.unicast_sent[port] += 1
        return self.factory.packet(FRAME_BYTES, port=port, tc=self.tc, src_port=port, pri=0)


def random_masks(rng, count, ports, with_port=None, every=None):
    """Masks of two or more of the ports, with with_port added to every few and to the last."""
    masks = []
    for index in range(count):
        mask = 0
        for port in rng.sample(ports, rng.randint(2, len(ports))):
            mask |= 1 << port
        if with_port is not None and (index % every == 0 or index == count - 1):
            mask |= 1 << with_port
        masks.append(mask)
    return masks


async def fill_fifo(env, stream, log, what):
    """Run the stream until its multicast packets are in, and return how many packets
    certainly still wait in the FIFO."""
    env.ingress.stats.clear()
    env.ingress.source = stream
    await env.wait_until(lambda: not stream.masks, 40_000, f"{what}: multicast packets sent")
    await env.cycles(1)
    waiting = log.packets_waiting(env.cycle)
    env.log.info("%s: %d multicast packets with %d replicas in, at least %d replicas of %d packets not appended "
                 "yet, %d unicast packets meanwhile", what, len(log.ends), log.replicas, log.behind(env.cycle),
                 waiting, log.unicast)
    return waiting


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def sr4_lossless_broadcast_beside_lossless_unicast(dut):
    """8x25G: ingress port 0 sends lossless 64-byte broadcasts to ports 1 to 7 at its line
    rate, and ports 1 to 7 send lossless 64-byte unicast at line rate into the same class.
    Every lossless group has the cell and id headroom of the headroom formulas for the
    partner's delay, and the partner follows the PFC frames. Replication falls behind, the
    broadcasting group goes to XOFF on its ids, and no lossless packet is lost."""
    mode = Mode.M8X25G
    env, multicast = await start_multicast(dut, 4301, mode, max_cycles=120_000)
    model = env.model
    admission = Admission(env)
    monitor = PfcMonitor(env)
    log = AppendLog(env)
    total_ids = num_replicas(env)
    cells = headroom_cells(PARTNER_DELAY, FRAME_BYTES, mode)
    ids = id_headroom(PARTNER_DELAY, mode, FRAME_BYTES)
    broadcaster = group_of(0, LOSSLESS_PRI)

    # Cell and id partitions
    in_flight = (env.ingress.max_hold + PREFETCH_CELLS
                 + NUM_PORTS * (DESCRIPTORS_PER_PORT * MAX_PKT_CELLS + model.config.credit_depth[0]))
    cells_needed = EGRESS_POOL + INGRESS_POOL + NUM_PORTS * cells + in_flight
    ids_needed = ID_POOL + NUM_PORTS * ids
    if cells_needed > env.num_cells or ids_needed > total_ids:
        raise ScoreboardError(f"partition broken: {cells_needed} cells of {env.num_cells}, {ids_needed} ids "
                              f"of {total_ids}")

    settings = [(regs.EGRESS_POOL, EGRESS_POOL), (regs.INGRESS_POOL, INGRESS_POOL), (regs.MC_ID_POOL, ID_POOL)]
    for port in range(NUM_PORTS):
        group = group_of(port, LOSSLESS_PRI)
        settings += [(regs.lossless(port), 1 << LOSSLESS_PRI), (regs.g_headroom(group), cells),
                     (regs.g_xon_hyst(group), XON_HYST),
                     (regs.g_mc_ids(group), regs.g_mc_ids_value(total_ids, ids))]
        if port:
            settings.append((regs.g_alpha(group), UNICAST_ALPHA))
    await admission.apply(settings)

    env.egress.set_mode("line")
    env.egress.release_delay = (1, 40)
    # The partner also waits behind our maximum frame, the worst case the headroom covers
    env.link.follow_frames(PARTNER_DELAY + own_frame_cycles(mode), quantum_cycles(mode))
    source = MaskedLineSource(env, seed=4301)
    rate = port_bytes_per_cycle(mode)
    broadcast = source.add_mask(0xFE, 0, LOSSLESS_PRI, LOSSLESS_PRI, rate)
    unicast = [source.add(port, LOSSLESS_PRI, port, LOSSLESS_PRI, rate, (FRAME_BYTES, FRAME_BYTES))
               for port in range(1, NUM_PORTS)]

    # Id use of the broadcasting group, sampled through the run
    peaks = {"shared": 0, "headroom": 0, "fifo": 0}
    running = {"on": True}

    async def poll_ids():
        while running["on"]:
            word = await env.apb.read_ok(regs.g_mc_ids_used(broadcaster))
            peaks["shared"] = max(peaks["shared"], ids_field(word))
            peaks["headroom"] = max(peaks["headroom"], ids_field(word, regs.MC_IDS_HEADROOM_SHIFT))
            peaks["fifo"] = max(peaks["fifo"], log.behind(env.cycle))
            await env.cycles(ID_POLL_CYCLES)

    env.ingress.stats.clear()
    env.ingress.source = source
    start = env.cycle
    poller = cocotb.start_soon(poll_ids())
    await env.cycles(TRAFFIC_CYCLES)
    source.stopped = True
    await env.wait_until(env.ingress.idle, 2_000, "sources stopped")
    running["on"] = False
    await poller
    stats = env.ingress.stats
    cycles, ready_low = stats.cycles, stats.ready_low

    # XOFF of the broadcasting group and the FIFO behind it
    def edges(group, level):
        return [cycle for cycle, value, before in monitor.xoff_changes
                if cycle >= start and (value >> group) & 1 == level and (before >> group) & 1 != level]

    problems = []
    rises = edges(broadcaster, 1)
    behind = [log.behind(cycle) for cycle in rises]
    unicast_groups = [group_of(port, LOSSLESS_PRI) for port in range(1, NUM_PORTS)]
    env.log.info("SR-4 lossless: %d cycles, %d broadcasts and %d unicast packets sent, broadcast flow paused %d "
                 "cycles; group %d to XOFF at cycles %s and back at %s, at least %s replicas waiting at each XOFF "
                 "and %d at most; peak ids %d shared and %d headroom of %d; unicast groups to XOFF %s times, "
                 "peak cell headroom %s of %d", cycles, broadcast.sent_packets,
                 sum(flow.sent_packets for flow in unicast), broadcast.paused_cycles, broadcaster, rises[:8],
                 edges(broadcaster, 0)[:8], behind[:8], peaks["fifo"], peaks["shared"], peaks["headroom"], ids,
                 [len(edges(group, 1)) for group in unicast_groups],
                 [model.peak_headroom[group] for group in unicast_groups], cells)
    if not rises:
        problems.append(f"pfc_xoff bit {broadcaster} never rose while the broadcasts used the shared ids")
    elif max(behind) <= 0:
        problems.append(f"group {broadcaster} went to XOFF only while replication could have kept up "
                        f"(lower bounds {behind[:8]}), so the case was not reached")
    if not broadcast.paused_cycles:
        problems.append("the partner never held the broadcasts back")
    if peaks["headroom"] > ids:
        problems.append(f"G_MC_IDS_USED.HEADROOM of group {broadcaster} read {peaks['headroom']}, above the "
                        f"group's id headroom {ids}")
    if ready_low:
        problems.append(f"enq_ready low in {ready_low} of {cycles} cycles")

    # Drain
    env.egress.set_mode("fast")
    await multicast.quiet(admission=admission, limit=80_000)
    for name, index in (("CNT_LOSSLESS_DROP", regs.CNT_LOSSLESS_DROP), ("CNT_MCAST", Event.MCAST)):
        value = await env.apb.read_ok(regs.counter(index))
        if value:
            problems.append(f"{name} is {value}")
    if model.events[LOSSLESS_DROP] or model.events[Event.MCAST]:
        problems.append(f"the model dropped {model.events[LOSSLESS_DROP]} lossless and "
                        f"{model.events[Event.MCAST]} multicast packets")

    expected = {}
    for port in range(NUM_PORTS):
        queue = queue_of(port, LOSSLESS_PRI)
        admitted = (unicast[port - 1].sent_packets + broadcast.sent_packets) if port else 0
        expected[queue] = {"Q_ENQ_PKTS": admitted}
        delivered = model.delivered_bytes[queue] // FRAME_BYTES
        if delivered != admitted:
            problems.append(f"queue {queue}: {admitted} packets sent, {delivered} delivered")
    await check_queue_counters(env, expected, problems)
    await check_ids_returned(env, problems)
    problems += log.early
    fail_if(problems + monitor.problems, "SR-4 with lossless broadcast")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def replicas_held_behind_unicast(dut):
    """8x25G: single-cell unicast to ports 0 to 6 in every cycle but one in four, and a
    multicast packet in that cycle, so hundreds of packets wait in the replica FIFO. Port 7
    gets only replicas, of every tenth packet and the last. Then the unicast stops: every
    replica is appended and leaves in append order, and PORT_DRAINED shows a port only
    once its last replica has left, port 7 included while its queue is empty."""
    env, multicast = await start_multicast(dut, 4302, Mode.M8X25G, max_cycles=80_000)
    model = env.model
    factory = PacketFactory()
    rng = random.Random(4302)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    log = AppendLog(env)
    masks = random_masks(rng, HELD_PACKETS, list(range(7)), with_port=7, every=10)
    stream = MixedStream(factory, masks, range(7))

    waiting = await fill_fifo(env, stream, log, "replicas behind unicast")
    stream.running = False
    problems = []
    ready_low = env.ingress.stats.ready_low
    if ready_low:
        problems.append(f"enq_ready low in {ready_low} of {env.ingress.stats.cycles} cycles")
    if waiting < MIN_WAITING:
        problems.append(f"only {waiting} packets certainly waiting in the FIFO, the case needs {MIN_WAITING}")

    # PORT_DRAINED while the FIFO drains
    queue7 = queue_of(7, FIFO_TC)
    only_fifo = 0
    reads = 0
    first_drained = [None] * NUM_PORTS
    deadline = env.cycle + 20_000
    while True:
        drained = await env.apb.read_ok(regs.PORT_DRAINED)
        cycle = env.cycle
        reads += 1
        for port in range(NUM_PORTS):
            if (drained >> port) & 1:
                if first_drained[port] is None:
                    first_drained[port] = cycle
                if not model.port_idle(port) or env.egress.ports[port].outstanding:
                    left = sum(1 for entry in model.pending[queue_of(port, FIFO_TC)] if isinstance(entry, Replica))
                    problems.append(f"cycle {cycle}: PORT_DRAINED bit {port} set while {left} replicas of the "
                                    f"port have not left")
        pending7 = list(model.pending[queue7])
        if (pending7 and model.in_progress[7] is None and not env.egress.ports[7].outstanding
                and all(log.surely_waiting(entry, cycle) for entry in pending7)):
            only_fifo += 1
        if drained == 0xFF or len(problems) > 8:
            break
        if cycle > deadline:
            problems.append(f"PORT_DRAINED still 0x{drained:02x} {deadline - cycle + 20_000} cycles after the "
                            f"unicast stopped")
            break
        await env.cycles(DRAINED_POLL_GAP)
    env.log.info("PORT_DRAINED read %d times, %d of them while port 7's only replicas were still in the FIFO; "
                 "ports drained from cycles %s; unicast ahead of replicas %d times; %s", reads, only_fifo,
                 first_drained, model.mcast_stats["unicast_ahead_of_replica"], multicast.stats())
    if not only_fifo:
        problems.append("PORT_DRAINED was never read while port 7's replicas were only in the FIFO")
    if not model.mcast_stats["unicast_ahead_of_replica"]:
        problems.append("no unicast packet left ahead of a replica appended after it")

    await multicast.quiet(limit=40_000)
    expected = {}
    for port in range(NUM_PORTS):
        replicas = sum(1 for mask in masks if (mask >> port) & 1)
        expected[queue_of(port, FIFO_TC)] = {"Q_ENQ_PKTS": replicas + stream.unicast_sent[port]}
    await check_queue_counters(env, expected, problems)
    await check_ids_returned(env, problems)
    env.log.info("%d replicas checked against the append rate", log.replicas_checked)
    problems += log.early
    fail_if(problems, "replicas held behind unicast")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def port_down_with_replicas_in_fifo(dut):
    """8x25G with class 2 of port 7 paused, so nothing of it leaves: multicast packets to
    ports 0 to 6, every other one to port 7 as well, fill the FIFO behind unicast. Port 7 goes
    down while the FIFO holds its replicas and the unicast goes on. Port 7 is not drained
    while the replicator holds one of its replicas, each of them is released inside and
    counted once as a port-down drop, every cell is freed once, and ports 0 to 6 get all
    their replicas. Port 7 then comes back and takes broadcasts."""
    env, multicast = await start_multicast(dut, 4303, Mode.M8X25G, max_cycles=80_000)
    model = env.model
    factory = PacketFactory()
    rng = random.Random(4303)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    hold_classes(env, [7], classes=[FIFO_TC])
    log = AppendLog(env)
    masks = random_masks(rng, HELD_PACKETS // 2, list(range(7)), with_port=7, every=2)
    stream = MixedStream(factory, masks, range(7))

    waiting = await fill_fifo(env, stream, log, "port down")
    queue7 = queue_of(7, FIFO_TC)
    removed = [entry for entry in model.pending[queue7] if isinstance(entry, Replica)]
    last7 = max(log.position(entry) for entry in removed)
    await env.set_port_enable(0x7F)
    down_cycle = env.cycle
    problems = []
    if waiting < MIN_WAITING // 2 or log.spare(down_cycle) >= last7:
        problems.append(f"port 7 went down with {waiting} packets certainly in the FIFO, and its last replica "
                        f"at {last7} in append order with {log.spare(down_cycle)} spare cycles")

    # Not drained while the replicator holds a replica of port 7, with unicast and after
    reads = held = 0
    deadline = env.cycle + 20_000
    while log.spare(env.cycle + DRAINED_POLL_GAP) < last7 and env.cycle < deadline:
        if reads == DOWN_UNICAST_READS:
            stream.running = False
        drained = await env.apb.read_ok(regs.PORT_DRAINED)
        reads += 1
        if log.spare(env.cycle) < last7:
            held += 1
            if (drained >> 7) & 1:
                problems.append(f"cycle {env.cycle}: PORT_DRAINED bit 7 set while the FIFO still holds a "
                                f"replica of port 7 ({log.spare(env.cycle)} spare cycles, replica {last7})")
                break
        await env.cycles(DRAINED_POLL_GAP)
    stream.running = False
    env.log.info("port 7 down at cycle %d with %d replicas, %d of them still in the FIFO; PORT_DRAINED bit 7 "
                 "read %d times while the FIFO held one", down_cycle, len(removed),
                 sum(1 for entry in removed if log.surely_waiting(entry, down_cycle)), held)
    if held <= DOWN_UNICAST_READS:
        problems.append(f"PORT_DRAINED was read only {held} times while the FIFO held a replica of port 7")
    ready_low = env.ingress.stats.ready_low
    if ready_low:
        problems.append(f"enq_ready low in {ready_low} of {env.ingress.stats.cycles} cycles")

    await env.finish_flushes(ports=[7], limit=20_000)
    hold_classes(env, [7], on=False, classes=[FIFO_TC])
    await multicast.quiet(limit=40_000)
    leftover = [entry.packet.serial for entry in removed if entry.packet.pid in model.mcast]
    if leftover:
        problems.append(f"packets {leftover[:8]} still hold cells after port 7 was drained")
    if any(entry.emitted for entry in removed):
        problems.append("a replica of paused port 7 left on the egress side")

    expected = {}
    for port in range(NUM_PORTS):
        replicas = sum(1 for mask in masks if (mask >> port) & 1)
        queue = queue_of(port, FIFO_TC)
        expected[queue] = {"Q_ENQ_PKTS": replicas + stream.unicast_sent[port]}
        if port == 7:
            expected[queue].update(Q_DROP_PORT_DOWN=replicas, Q_DROP_BYTES=replicas * FRAME_BYTES)
        else:
            delivered = model.delivered_bytes[queue] // FRAME_BYTES
            if delivered != replicas + stream.unicast_sent[port]:
                problems.append(f"port {port}: {replicas} replicas and {stream.unicast_sent[port]} unicast packets "
                                f"sent, {delivered} delivered")
    if len(removed) != expected[queue7]["Q_ENQ_PKTS"]:
        problems.append(f"{len(removed)} replicas of port 7 in the model, {expected[queue7]['Q_ENQ_PKTS']} sent")
    await check_queue_counters(env, expected, problems)
    await check_ids_returned(env, problems)
    env.log.info("%d replicas checked against the append rate", log.replicas_checked)
    problems += log.early
    fail_if(problems, "port down with replicas in the FIFO")

    # Port 7 back
    await env.set_port_enable(0xFF)
    for _ in range(8):
        env.ingress.send(factory.packet(FRAME_BYTES, port_mask=0xFF, tc=FIFO_TC, src_port=2, pri=2))
    await multicast.quiet(limit=20_000)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def reset_with_fifo_deep(dut):
    """8x25G: hundreds of broadcasts wait in the replica FIFO behind unicast when the block
    is reset, with accesses on every port from the first cycle after reset. No replica of
    before the reset is appended after it, the id registers are at their reset values, and
    every id is back: broadcasts to eight paused ports take all NUM_REPLICAS ids without a
    drop, then leave."""
    env, multicast = await start_multicast(dut, 4304, Mode.M8X25G, max_cycles=120_000)
    model = env.model
    factory = PacketFactory()
    rng = random.Random(4304)
    hooks = CycleHooks(env)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 40)
    log = AppendLog(env)
    stream = MixedStream(factory, [0xFF] * (HELD_PACKETS * 3 // 4), range(NUM_PORTS))
    waiting = await fill_fifo(env, stream, log, "reset")
    problems = list(log.early)
    if waiting < MIN_WAITING:
        problems.append(f"only {waiting} packets certainly waiting at the reset, the case needs {MIN_WAITING}")

    # Reset with the FIFO deep, unicast still running
    await reset_with_pulses(env, hooks, rng, EARLY_STATUS, "reset with the replica FIFO deep")
    log.clear()
    await env.quiet(queues="all", groups="all")
    await env.apb.write_ok(regs.INT_STATUS, regs.INT_STATUS_MASK)
    model.clear_status(regs.INT_STATUS_MASK)
    total_ids = num_replicas(env)
    for what, addr, want in (("MC_ID_POOL", regs.MC_ID_POOL, total_ids), ("MC_IDS_USED", regs.MC_IDS_USED, 0)):
        seen = await env.apb.read_ok(addr)
        if seen != want:
            problems.append(f"{what} after reset: read {seen}, expected {want}")
    for group in range(NUM_GROUPS):
        for what, addr, want in (("G_MC_IDS", regs.g_mc_ids(group), regs.g_mc_ids_value(total_ids, 0)),
                                 ("G_MC_IDS_USED", regs.g_mc_ids_used(group), 0)):
            seen = await env.apb.read_ok(addr)
            if seen != want:
                problems.append(f"{what} of group {group} after reset: read 0x{seen:x}, expected 0x{want:x}")
    fail_if(problems, "reset with the replica FIFO deep")

    # Every id back: broadcasts to eight paused ports
    await env.bring_up(Mode.M8X25G)
    hold_classes(env, range(NUM_PORTS))
    await env.cycles(4)
    packets = total_ids // NUM_PORTS
    plans = []
    for _ in range(packets):
        plans += factory.packet(FRAME_BYTES, port_mask=0xFF, tc=FIFO_TC, src_port=5, pri=6)
    env.ingress.stats.clear()
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, packets + 2_000, "broadcasts sent")
    await env.cycles(EVENT_SETTLE)
    drops = await env.apb.read_ok(regs.counter(Event.MCAST))
    used = ids_field(await env.apb.read_ok(regs.MC_IDS_USED))
    group_used = await env.apb.read_ok(regs.g_mc_ids_used(group_of(5, 6)))
    waiting = log.packets_waiting(env.cycle)
    env.log.info("after the reset: %d broadcasts to paused ports, at least %d of them waiting in the FIFO, %d "
                 "multicast drops, MC_IDS_USED %d, G_MC_IDS_USED 0x%x", packets, waiting, drops, used, group_used)
    if drops:
        problems.append(f"{drops} of {packets} broadcasts dropped for lack of ids after the reset")
    if used != total_ids or group_used != total_ids:
        problems.append(f"MC_IDS_USED {used} and G_MC_IDS_USED 0x{group_used:x} with every id held, "
                        f"expected {total_ids}")
    if env.ingress.stats.ready_low:
        problems.append(f"enq_ready low in {env.ingress.stats.ready_low} cycles")

    # The pause ends while the replicas are still being appended
    hold_classes(env, range(NUM_PORTS), on=False)
    await multicast.quiet(limit=40_000)
    await check_ids_returned(env, problems)
    problems += log.early
    fail_if(problems, "reset with the replica FIFO deep")
