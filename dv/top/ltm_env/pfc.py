"""PFC frame checks at the ports, line-rate sources that honour pause, and headroom sizing."""
import math
import random
from dataclasses import dataclass, field

from .params import MAX_PKT_BYTES, MAX_PKT_CELLS, NUM_PORTS, cells_of_len, ports_of_mode
from .traffic import PacketFactory

# Cycles in which pfc_send must follow a change of its port's pfc_xoff vector
SEND_LAG = 2
# Cycles after a commit in which pfc_xoff may still show a priority that was lossless
COMMIT_GRACE = 8
# Preamble and inter-frame gap of every frame on the wire
WIRE_OVERHEAD_BYTES = 20
# Signal propagation in a cable, both ways of a round trip
CABLE_NS_PER_METRE = 5.0
# Reaction of the partner's MAC to a PFC frame, our choice: 1 us
MAC_RESPONSE_NS = 1000.0
# Exact core clock, which the headroom sizing uses (2.604 ns rounded)
CLOCK_HZ = 384e6
# Admission to pfc_send, the interface document's bound
PFC_RAISE_CYCLES = 8


def port_bytes_per_cycle(mode):
    return 200e9 / ports_of_mode(mode) / 8 / CLOCK_HZ


def quantum_cycles(mode):
    """One pause quantum, 512 bit times, in core clock cycles."""
    return 512 / (200e9 / ports_of_mode(mode)) * CLOCK_HZ


def round_trip_cycles(metres, mac_ns=MAC_RESPONSE_NS):
    """Cable both ways plus the partner's MAC response, in core clock cycles."""
    cable = math.ceil(round(2 * CABLE_NS_PER_METRE * metres * CLOCK_HZ * 1e-9, 9))
    return cable + math.ceil(round(mac_ns * CLOCK_HZ * 1e-9, 9))


def own_frame_cycles(mode):
    """Wire time of our maximum frame, which a PFC frame may have to wait behind."""
    return math.ceil((MAX_PKT_BYTES + WIRE_OVERHEAD_BYTES) / port_bytes_per_cycle(mode))


# Replica id terms of the XOFF rule: pause below room for one packet to every port, release
# at room for two
ID_XOFF_ROOM = 8
ID_XON_ROOM = 16
MAX_REPLICAS = 8


def id_xoff_rule(shared, headroom, room):
    """Id terms of a group's XOFF rule: True for XOFF, False where they allow XON, None
    where they keep the state."""
    if headroom > 0 or (shared > 0 and room < ID_XOFF_ROOM):
        return True
    if headroom == 0 and (shared == 0 or room >= ID_XON_ROOM):
        return False
    return None


def combined_xoff_rule(cell_rule, id_rule):
    """XOFF when either part asks for it, XON only when both allow it."""
    if cell_rule is True or id_rule is True:
        return True
    if cell_rule is False and id_rule is False:
        return False
    return None


def id_headroom(delay_cycles, mode, frame_bytes=64):
    """Id headroom of one lossless group: the frames that can arrive after the XOFF decision,
    the partner's last one included, eight ids each."""
    wire = port_bytes_per_cycle(mode) * (PFC_RAISE_CYCLES + delay_cycles) + MAX_PKT_BYTES + WIRE_OVERHEAD_BYTES
    return MAX_REPLICAS * (math.ceil(wire / (frame_bytes + WIRE_OVERHEAD_BYTES)) + 1)


def headroom_cells(delay_cycles, frame_bytes, mode):
    """Headroom of one lossless group by the specification's formula, for a delay d
    (cable and partner response) and frames of frame_bytes."""
    wire = port_bytes_per_cycle(mode) * (PFC_RAISE_CYCLES + delay_cycles) + MAX_PKT_BYTES + WIRE_OVERHEAD_BYTES
    frames = math.ceil(wire / (frame_bytes + WIRE_OVERHEAD_BYTES))
    return frames * cells_of_len(frame_bytes) + MAX_PKT_CELLS


class PfcMonitor:
    """Checks pfc_send and pfc_quanta against pfc_xoff every cycle, and logs them.

    Problems are collected, with their cycle, for the test to report.
    """

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.problems = []
        self.xoff = 0
        self.xoff_changes = []
        self.pulses = []
        self.last_vector = [0] * NUM_PORTS
        self.last_pulse = [None] * NUM_PORTS
        self.differs_since = [None] * NUM_PORTS
        self.refresh_late = [False] * NUM_PORTS
        self.grace_until = 0
        self.lossy_since = None
        self.waiting = False
        self.deadline = 0
        self.max_problems = 50
        # A commit that changes a port's quanta or refresh resends its frame. The model may
        # take the commit a few cycles after the frame, so such a pulse waits for it.
        self.quanta_seen = list(self.model.config.pfc_quanta)
        self.refresh_seen = list(self.model.config.pfc_refresh)
        self.renewed_at = [None] * NUM_PORTS
        self.unexplained = [None] * NUM_PORTS
        env.link.listeners.append(self.sample)

    def commit_seen(self, cycle):
        self.grace_until = cycle + COMMIT_GRACE

    def _problem(self, cycle, text):
        if len(self.problems) < self.max_problems:
            self.problems.append(f"cycle {cycle}: {text}")

    def _lossless_mask(self):
        mask = 0
        for port, bits in enumerate(self.model.config.lossless):
            mask |= (bits & 0xFF) << (8 * port)
        return mask

    def _pfc_settings(self, cycle):
        config = self.model.config
        if config.pfc_quanta == self.quanta_seen and config.pfc_refresh == self.refresh_seen:
            return
        for port in range(NUM_PORTS):
            if (config.pfc_quanta[port], config.pfc_refresh[port]) != (self.quanta_seen[port],
                                                                       self.refresh_seen[port]):
                self.renewed_at[port] = cycle
                pending = self.unexplained[port]
                if pending is not None and cycle - pending[0] <= COMMIT_GRACE:
                    self.unexplained[port] = None
        self.quanta_seen = list(config.pfc_quanta)
        self.refresh_seen = list(config.pfc_refresh)

    def sample(self, cycle, xoff, send, quanta):
        self._pfc_settings(cycle)
        for port, pending in enumerate(self.unexplained):
            if pending is not None and cycle - pending[0] > COMMIT_GRACE:
                self._problem(*pending)
                self.unexplained[port] = None
        changed = xoff != self.xoff
        if changed:
            self.xoff_changes.append((cycle, xoff, self.xoff))
            self.xoff = xoff

        # A commit reaches the model a cycle or two after the live set, so a lossy bit
        # counts only when it stays
        if xoff:
            lossy = xoff & ~self._lossless_mask()
            if not lossy:
                self.lossy_since = None
            elif self.lossy_since is None:
                self.lossy_since = cycle
            elif cycle - self.lossy_since == COMMIT_GRACE and cycle > self.grace_until:
                self._problem(cycle, f"pfc_xoff 0x{xoff:016x} has bits of lossy priorities 0x{lossy:016x}")
        else:
            self.lossy_since = None

        # Nothing to look at per port in most cycles
        if not send and not changed and not self.waiting and cycle < self.deadline and not any(self.unexplained):
            return
        config = self.model.config
        self.waiting = False
        self.deadline = float("inf")
        for port in range(NUM_PORTS):
            vector = (xoff >> (8 * port)) & 0xFF
            refresh = config.pfc_refresh[port]
            if (send >> port) & 1:
                last = self.last_pulse[port]
                since = None if last is None else cycle - last
                frame_quanta = (quanta >> (16 * port)) & 0xFFFF
                if vector == self.last_vector[port] and not (vector and since is not None and since >= refresh):
                    text = (f"pfc_send of port {port} with vector 0x{vector:02x} unchanged {since} cycles after "
                            f"the last pulse (refresh {refresh}) and no commit of new quanta or refresh")
                    renewed = self.renewed_at[port]
                    if not vector:
                        self._problem(cycle, text)
                    elif renewed is None or cycle - renewed > COMMIT_GRACE:
                        self.unexplained[port] = (cycle, text)
                if frame_quanta != config.pfc_quanta[port]:
                    self._problem(cycle, f"pfc_quanta of port {port} is 0x{frame_quanta:04x} in a frame, "
                                         f"expected 0x{config.pfc_quanta[port]:04x}")
                self.pulses.append((cycle, port, vector, frame_quanta))
                self.last_vector[port] = vector
                self.last_pulse[port] = cycle
                self.differs_since[port] = None
                self.refresh_late[port] = False
            elif vector != self.last_vector[port]:
                if self.differs_since[port] is None:
                    self.differs_since[port] = cycle
                elif cycle - self.differs_since[port] == SEND_LAG + 1:
                    self._problem(cycle, f"port {port} vector 0x{vector:02x} differs from its last frame's "
                                         f"0x{self.last_vector[port]:02x} for {SEND_LAG + 1} cycles without "
                                         f"pfc_send")
                self.waiting = self.waiting or cycle - self.differs_since[port] <= SEND_LAG
            else:
                self.differs_since[port] = None
            last = self.last_pulse[port]
            if vector and self.last_vector[port] and last is not None and not self.refresh_late[port]:
                due = last + refresh + SEND_LAG + 1
                if cycle >= due:
                    self.refresh_late[port] = True
                    self._problem(cycle, f"port {port} vector 0x{vector:02x} not refreshed {cycle - last} "
                                         f"cycles after its last frame (PFC_REFRESH {refresh})")
                else:
                    self.deadline = min(self.deadline, due)

    def change_after(self, bit, level, start):
        """First cycle at or after start in which a pfc_xoff bit changed to a level."""
        for cycle, value, before in self.xoff_changes:
            if cycle >= start and ((value >> bit) & 1) == level and ((before >> bit) & 1) != level:
                return cycle
        return None

    def pulse_after(self, port, start, cleared_bit=None):
        """First pfc_send pulse of a port at or after start, with a bit cleared if asked."""
        for cycle, pulse_port, vector, _ in self.pulses:
            if pulse_port == port and cycle >= start:
                if cleared_bit is None or not (vector >> cleared_bit) & 1:
                    return cycle
        return None

    async def wait_level(self, bit, level, start, limit, what):
        """Cycle at which a pfc_xoff bit reached a level after start, or None when it did
        not within limit cycles (start itself when it already had it)."""
        env = self.env
        await env.wait_until(lambda: self.level_at(bit, env.cycle) == level or env.cycle > start + limit,
                             limit + 16, what)
        change = self.change_after(bit, level, start)
        if change is None and self.level_at(bit, env.cycle) == level:
            return start
        return change

    def pulses_of(self, port, after=0):
        return [pulse for pulse in self.pulses if pulse[1] == port and pulse[0] > after]

    def level_at(self, bit, cycle):
        """pfc_xoff bit as seen in a cycle."""
        value = 0
        for changed, level, _ in self.xoff_changes:
            if changed > cycle:
                break
            value = level
        return (value >> bit) & 1


@dataclass
class LineFlow:
    src_port: int
    pri: int
    port: int
    tc: int
    rate: float
    lengths: tuple
    limit: int = None
    honour_pause: bool = True
    ect: float = 0.0
    next_time: float = 0.0
    sent_packets: int = 0
    sent_bytes: int = 0
    paused_cycles: int = 0
    serials: list = field(default_factory=list)


class LineSource:
    """Plans for the ingress agent from flows that each send at most at their rate, in
    bytes per cycle with the wire overhead, and that start no frame while the link
    partner holds their (port, priority) back. A paused flow does not build up an offer."""

    def __init__(self, env, seed=1, factory=None):
        self.env = env
        self.rng = random.Random(seed)
        self.factory = factory or PacketFactory()
        self.flows = []
        self.stopped = False

    def add(self, src_port, pri, port, tc, rate, lengths, limit=None, honour_pause=True, ect=0.0):
        """rate in bytes per cycle, lengths (low, high) in bytes, ect the share of
        ECN-capable frames."""
        flow = LineFlow(src_port=src_port, pri=pri, port=port, tc=tc, rate=rate, lengths=tuple(lengths),
                        limit=limit, honour_pause=honour_pause, ect=ect, next_time=float(self.env.cycle))
        self.flows.append(flow)
        return flow

    def done(self):
        return all(flow.limit is not None and flow.sent_packets >= flow.limit for flow in self.flows)

    def __iter__(self):
        return self

    def __next__(self):
        if self.stopped or self.done():
            raise StopIteration
        now = self.env.cycle
        link = self.env.link
        best = None
        for flow in self.flows:
            if flow.limit is not None and flow.sent_packets >= flow.limit:
                continue
            if flow.honour_pause and not link.may_start(flow.src_port, flow.pri, now):
                flow.next_time = max(flow.next_time, now)
                flow.paused_cycles += 1
                continue
            if flow.next_time <= now and (best is None or flow.next_time < best.next_time):
                best = flow
        if best is None:
            return []
        length = self.rng.randint(*best.lengths)
        best.next_time = max(best.next_time, now - 1) + (length + WIRE_OVERHEAD_BYTES) / best.rate
        best.sent_packets += 1
        best.sent_bytes += length
        ect = int(best.ect > 0 and self.rng.random() < best.ect)
        plans = self.factory.packet(length, port=best.port, tc=best.tc, src_port=best.src_port,
                                    pri=best.pri, ect=ect)
        best.serials.append(plans[0].serial)
        return plans

