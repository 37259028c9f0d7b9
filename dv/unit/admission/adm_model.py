"""Cycle-exact model of the admission unit, driven by the bench's own pops, releases and ids."""
import os
from collections import deque
from dataclasses import dataclass, field, replace

from ltm_env.model import ECN_ONE, alpha_limit, ecn_probability
from ltm_env.multicast import return_ids
from ltm_env.params import (MAX_PKT_BYTES, NUM_GROUPS, NUM_PORTS, NUM_QUEUES,
                            cells_of_len, group_of, queue_of)

ALPHA_NONE = 15

# Event bits of cfg.adm_event
EV_ADMIT = 0
EV_NO_SOP = 1
EV_SOP_INSIDE = 2
EV_CELL_COUNT = 3
EV_BAD_LEN = 4
EV_EMPTY_MASK = 5
EV_PORT_DOWN = 6
EV_DISCARD = 7
EV_MCAST = 8
EV_THRESHOLD = 9
EV_LOSSLESS = 10
EV_ECN_MARK = 11
EV_ECN_DROP = 12
EV_WD_DROP = 13
EV_WRONG_LANE = 14
NUM_EVENTS = 15

EVENT_NAMES = ["ADMIT", "NO_SOP", "SOP_INSIDE", "CELL_COUNT", "BAD_LEN", "EMPTY_MASK", "PORT_DOWN",
               "DISCARD", "MCAST", "THRESHOLD", "LOSSLESS", "ECN_MARK", "ECN_DROP", "WD_DROP", "WRONG_LANE"]

# A decision in cycle D sees the id returns of pops up to cycle D - 3. We read the documents'
# "pops in the last three cycles" as D, D - 1 and D - 2, since a pop is registered before it
# reaches the counts and the rooms are formed in D - 1.
ID_RETURN_LAG = 3
# A pop or a release in cycle p shows in the counters from p + 2, and a decision in D sees
# what has landed there by D, so the counts it uses hold the pops and releases up to D - 2 and
# the charges up to D - 1. We model the committed state of cycle c with the departures of
# c - 1. ADM_POP_DELAY and ADM_RELEASE_DELAY set other readings of the rule.
POP_DELAY = int(os.environ.get("ADM_POP_DELAY", "1"))
RELEASE_DELAY = int(os.environ.get("ADM_RELEASE_DELAY", "1"))
TRACE_GROUP = int(os.environ["ADM_TRACE_GROUP"]) if os.environ.get("ADM_TRACE_GROUP") else None

# ECN draws: Galois LFSR x -> (x >> 1) ^ (0xB400 if x & 1), 0x0001 in the first cycle after
# reset, one lane per egress port, lane p 8,192 steps ahead of lane 0. The two-lane build steps
# every LFSR twice per cycle, lane 0's decisions take the first new value and lane 1's the second.
# Free replica ids each lane's decision sees at most. The two-lane build counts up to twice as
# many, and lane 1 sees them less lane 0's candidates of the same cycle.
IDS_SEEN = 8

LFSR_TAPS = 0xB400
LFSR_PERIOD = 65535
LFSR_LANE_STEP = 8192


def lfsr_sequence():
    values = []
    state = 1
    for _ in range(LFSR_PERIOD):
        values.append(state)
        state = (state >> 1) ^ (LFSR_TAPS if state & 1 else 0)
    return values


LFSR_VALUES = lfsr_sequence()


class ModelError(AssertionError):
    pass


@dataclass
class Settings:
    """One live set of admission settings, as the register block delivers it."""
    egress_pool: int
    ingress_pool: int
    mc_id_pool: int
    q_min: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    q_alpha: list = field(default_factory=lambda: [ALPHA_NONE] * NUM_QUEUES)
    ecn_kmin: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_kmax: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_pmax: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_slope: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_enable: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    ecn_drop: list = field(default_factory=lambda: [0] * NUM_QUEUES)
    g_alpha: list = field(default_factory=lambda: [ALPHA_NONE] * NUM_GROUPS)
    g_headroom: list = field(default_factory=lambda: [0] * NUM_GROUPS)
    g_id_limit: list = field(default_factory=list)
    g_id_headroom: list = field(default_factory=lambda: [0] * NUM_GROUPS)
    lossless: list = field(default_factory=lambda: [0] * NUM_PORTS)

    @classmethod
    def reset(cls, num_cells, num_replicas):
        return cls(egress_pool=num_cells, ingress_pool=num_cells, mc_id_pool=num_replicas,
                   g_id_limit=[num_replicas] * NUM_GROUPS)

    def copy(self):
        return replace(self, **{name: list(value) for name, value in vars(self).items()
                                if isinstance(value, list)})

    def is_lossless(self, src_port, pri):
        return bool((self.lossless[src_port] >> pri) & 1)


@dataclass
class Context:
    """Inputs of one cycle that a first beat samples in the first stage."""
    settings: Settings
    port_up: int
    storm: int
    available: int = 8


@dataclass
class FirstBeat:
    cell: int
    length: int
    src_port: int
    pri: int
    tc: int
    mask: int
    ect: int
    discard: int


@dataclass
class Charge:
    """Charge of one admitted packet, recorded for its reversal."""
    group: int
    cells: int
    queues: list
    resv: int = 0
    headroom: bool = False
    ids: int = 0
    id_headroom: bool = False

    @property
    def ports(self):
        return sum(1 << (queue // 8) for queue in self.queues)


@dataclass
class Verdict:
    events: list
    kept: int = 0
    threshold: int = 0
    lossless_mask: int = 0
    stream: int = 0
    down: int = 0
    storm: int = 0
    charge: Charge = None
    mcast: bool = False
    # Kept ports whose packet or replica is marked
    marks: int = 0
    lossless_packet: bool = False
    # Admitted, but fails at its own first beat: never charged
    own_fail: bool = False
    limit_used: tuple = None
    reserve: int = 0
    # What the decision saw, for mismatch reports, and the checks it made within one cell
    seen: str = ""
    near: list = field(default_factory=list)

    @property
    def admitted(self):
        return EV_ADMIT in self.events

    def masks(self):
        return (self.kept, self.threshold, self.lossless_mask, self.stream, self.down, self.storm)


@dataclass
class Ahead:
    """Largest charge of lane 0's packet, as lane 1's decision of the same cycle counts it."""
    queues: dict = field(default_factory=dict)
    resv_queue: int = None
    resv: int = 0
    ingress: int = 0
    group: int = None
    ids: int = 0

    @property
    def egress(self):
        return sum(self.queues.values())


@dataclass
class CycleLog:
    pops: list = field(default_factory=list)
    discharges: list = field(default_factory=list)
    charge: Charge = None
    reversal: Charge = None
    # Lane 1's charge and reversal in the two-lane build
    charge_lane1: Charge = None
    reversal_lane1: Charge = None
    ahead: Ahead = None
    egress_for_limit: int = None
    # Shared cells that left the egress pool in this cycle's commit
    egress_departed: int = 0
    ingress_for_limit: int = None
    queue_counts: list = None
    group_counts: tuple = None


def ports_of(mask):
    return [port for port in range(NUM_PORTS) if (mask >> port) & 1]


class AdmissionModel:
    """Both occupancy views and the replica id counts, committed one cycle at a time.

    The testbench commits cycle c once it has seen the reports of cycle c + 1, which name
    the decision and the reversal made in c. A decision in cycle D is judged on the state
    committed through D - 1, with the dynamic limits (and the multicast free checks) on the
    pool use before the departures landing in D - 1, the ECN ramp on the queue counts of the
    cycle its first beat was accepted in, and the id counts without the returns of pops in
    D - 2 and D - 1.
    """

    def __init__(self, num_cells, num_replicas, lanes=1):
        self.num_cells = num_cells
        self.num_replicas = num_replicas
        self.lanes = lanes
        # Lane of the decision or failure being reported
        self.lane = 0
        self.q_resv = [0] * NUM_QUEUES
        self.q_shared = [0] * NUM_QUEUES
        self.g_resv = [0] * NUM_GROUPS
        self.g_shared = [0] * NUM_GROUPS
        self.g_headroom = [0] * NUM_GROUPS
        self.id_shared = [0] * NUM_GROUPS
        self.id_headroom = [0] * NUM_GROUPS
        # Id counts the next decision sees: the counts of the cycle before with this cycle's
        # charge and give-backs, without this cycle's pop returns
        self.view_shared = [0] * NUM_GROUPS
        self.view_headroom = [0] * NUM_GROUPS
        # Reserved cells of lane 0's packet admitted into a queue, while lane 1 decides
        self.pair_resv = {}
        self.near = []
        # Highest cell counts since reset, the watermarks with no read to clear them
        self.q_peak = [0] * NUM_QUEUES
        self.g_peak = [0] * NUM_GROUPS
        self.log = {}
        self.committed = None
        # First cycle after reset, in which every LFSR lane holds its reset value
        self.lfsr_origin = None
        self.draws_used = 0
        self.id_returns = deque()
        # Cycle whose queue counts the ECN ramps take in place of the accept cycle's, for a
        # first beat that entered the first stage late
        self.ramp_cycle = None

    # State

    def egress_used(self):
        return sum(self.q_shared)

    def ingress_used(self):
        return sum(self.g_shared)

    def ids_used(self):
        return sum(self.id_shared)

    def entry(self, cycle):
        if cycle not in self.log:
            self.log[cycle] = CycleLog()
        return self.log[cycle]

    def _queue_depart(self, queue, cells):
        from_shared = min(cells, self.q_shared[queue])
        self.q_shared[queue] -= from_shared
        self.q_resv[queue] -= cells - from_shared
        if self.q_resv[queue] < 0:
            raise ModelError(f"queue {queue} count below zero")
        return from_shared

    def _group_depart(self, group, resv, cells):
        self.g_resv[group] -= resv
        rest = cells - resv
        from_headroom = min(rest, self.g_headroom[group])
        self.g_headroom[group] -= from_headroom
        self.g_shared[group] -= rest - from_headroom
        if self.g_resv[group] < 0 or self.g_shared[group] < 0:
            raise ModelError(f"group {group} count below zero")

    def _ids_back(self, group, count):
        shared, headroom = return_ids(self.id_shared[group], self.id_headroom[group], count)
        if shared < 0:
            raise ModelError(f"group {group} gives back more ids than it holds")
        self.id_shared[group], self.id_headroom[group] = shared, headroom

    def commit(self, cycle):
        """Reversal, pops and releases landing in a cycle, then the charge of its decision: a
        departure takes headroom or shared by the counts before the cycle's charge."""
        entry = self.log.get(cycle) or CycleLog()
        self.log[cycle] = entry
        charges, reversals = [], []
        for charge, reversal in ((entry.charge, entry.reversal), (entry.charge_lane1, entry.reversal_lane1)):
            if charge is not None and reversal is charge:
                # A packet that fails at its own first beat: charged and reversed in one cycle
                continue
            if charge is not None:
                charges.append(charge)
            if reversal is not None:
                reversals.append(reversal)
        egress_before, ingress_before = self.egress_used(), self.ingress_used()
        group_before = (list(self.g_shared), list(self.g_headroom))
        view_shared, view_headroom = list(self.id_shared), list(self.id_headroom)
        departed = 0
        for reversal in reversals:
            for queue in reversal.queues:
                departed += self._queue_depart(queue, reversal.cells)
            self._group_depart(reversal.group, reversal.resv, reversal.cells)
        pops = self.log.get(cycle - POP_DELAY) or CycleLog()
        for queue, desc in pops.pops:
            departed += self._queue_depart(queue, cells_of_len(desc["len"]))
            if desc["mcast"]:
                self.id_returns.append((cycle - POP_DELAY, group_of(desc["src_port"], desc["pri"])))
        releases = self.log.get(cycle - RELEASE_DELAY) or CycleLog()
        for tag in releases.discharges:
            self._group_depart(group_of(tag["src_port"], tag["pri"]), tag["resv"], 1)
        # Id returns of pops up to cycle - 1 are in the counts from the end of this cycle,
        # ahead of the give-backs and the charge
        while self.id_returns and self.id_returns[0][0] <= cycle + 2 - ID_RETURN_LAG:
            self._ids_back(self.id_returns.popleft()[1], 1)
        for reversal in reversals:
            if not reversal.ids:
                continue
            self._ids_back(reversal.group, reversal.ids)
            view_shared[reversal.group], view_headroom[reversal.group] = return_ids(
                view_shared[reversal.group], view_headroom[reversal.group], reversal.ids)
        egress_charge = ingress_charge = 0
        for charge in charges:
            for queue in charge.queues:
                resv = charge.resv if len(charge.queues) == 1 else 0
                self.q_resv[queue] += resv
                self.q_shared[queue] += charge.cells - resv
                egress_charge += charge.cells - resv
            self.g_resv[charge.group] += charge.resv
            if charge.headroom:
                self.g_headroom[charge.group] += charge.cells - charge.resv
                group_before[1][charge.group] += charge.cells - charge.resv
            else:
                self.g_shared[charge.group] += charge.cells - charge.resv
                group_before[0][charge.group] += charge.cells - charge.resv
                ingress_charge += charge.cells - charge.resv
            if charge.id_headroom:
                self.id_headroom[charge.group] += charge.ids
                view_headroom[charge.group] += charge.ids
            else:
                self.id_shared[charge.group] += charge.ids
                view_shared[charge.group] += charge.ids
        self.view_shared, self.view_headroom = view_shared, view_headroom
        # The dynamic limits of the next decision count the cells leaving here as still used
        entry.egress_for_limit = egress_before + egress_charge
        entry.egress_departed = departed
        if self.lanes > 1:
            # The two-lane pool count takes departures off one cycle late, so the next
            # decision's egress free count still holds those of the cycle before too
            previous = self.log.get(cycle - 1)
            entry.egress_for_limit += previous.egress_departed if previous is not None else 0
        entry.ingress_for_limit = ingress_before + ingress_charge
        entry.group_counts = group_before
        if TRACE_GROUP is not None:
            group = TRACE_GROUP
            touched = (any(item.group == group for item in charges + reversals)
                       or any(group_of(t["src_port"], t["pri"]) == group for t in releases.discharges))
            if touched:
                print(f"commit {cycle}: group {group} resv {self.g_resv[group]} shared {self.g_shared[group]} "
                      f"headroom {self.g_headroom[group]}; charges {[c for c in charges if c.group == group]} "
                      f"reversals {[r for r in reversals if r.group == group]} releases "
                      f"{[t for t in releases.discharges if group_of(t['src_port'], t['pri']) == group]}")
        entry.queue_counts = [self.q_resv[queue] + self.q_shared[queue] for queue in range(NUM_QUEUES)]
        for charge in charges:
            for queue in charge.queues:
                self.q_peak[queue] = max(self.q_peak[queue], entry.queue_counts[queue])
            group = charge.group
            self.g_peak[group] = max(self.g_peak[group],
                                     self.g_resv[group] + self.g_shared[group] + self.g_headroom[group])
        self.committed = cycle
        self.log.pop(cycle - 16, None)

    def set_charge(self, cycle, charge):
        if self.lane:
            self.entry(cycle).charge_lane1 = charge
        else:
            self.entry(cycle).charge = charge

    def set_reversal(self, cycle, charge):
        if self.lane:
            self.entry(cycle).reversal_lane1 = charge
        else:
            self.entry(cycle).reversal = charge

    # Decisions

    def pool_free_for_limits(self, settings, decision_cycle):
        entry = self.log.get(decision_cycle - 1)
        egress = entry.egress_for_limit if entry and entry.egress_for_limit is not None else self.egress_used()
        ingress = entry.ingress_for_limit if entry and entry.ingress_for_limit is not None else self.ingress_used()
        return max(0, settings.egress_pool - egress), max(0, settings.ingress_pool - ingress)

    def draw(self, port, cycle):
        """ECN draw of a packet to a port decided in a cycle, or None before the origin is known."""
        if self.lfsr_origin is None:
            return None
        # Cycle 0 of the interface is the one after the origin. In its cycle k the one-lane
        # build draws step k + 1, and the two-lane build steps 2k + 1 and 2k + 2.
        k = cycle - self.lfsr_origin - 1
        step = self.lanes * k + 1 + self.lane
        return LFSR_VALUES[(step + LFSR_LANE_STEP * port) % LFSR_PERIOD]

    def decide(self, beat, context, decision_cycle, accept_cycle, storm_state):
        """Decision of a first beat in decision_cycle, on the state committed through the
        cycle before it, with the settings and port states of its first stage and the storms
        of the cycle before the decision. In the two-lane build a lane 1 decision also counts
        lane 0's packet of the same cycle at its largest charge."""
        if self.lanes == 1:
            return self._decide(beat, context, decision_cycle, accept_cycle, storm_state)
        if beat.src_port % self.lanes != self.lane:
            return Verdict(events=[EV_WRONG_LANE], down=beat.mask & ~context.port_up & 0xFF,
                           stream=beat.mask & context.port_up & 0xFF)
        counted = context.available
        context = replace(context, available=min(IDS_SEEN, counted))
        if self.lane == 0:
            verdict = self._decide(beat, context, decision_cycle, accept_cycle, storm_state)
            self.entry(decision_cycle).ahead = self.largest_charge(beat, context, verdict)
            return verdict
        entry = self.log.get(decision_cycle)
        ahead = entry.ahead if entry is not None else None
        if ahead is None or not (ahead.queues or ahead.ids):
            return self._decide(beat, context, decision_cycle, accept_cycle, storm_state)
        saved = (list(self.q_shared), list(self.q_resv), list(self.g_shared), list(self.view_shared))
        previous = self.log.get(decision_cycle - 1)
        limits = (previous.egress_for_limit, previous.ingress_for_limit) if previous is not None else None
        for queue, cells in ahead.queues.items():
            self.q_shared[queue] += cells
        if ahead.resv_queue is not None:
            self.q_resv[ahead.resv_queue] += ahead.resv
            self.pair_resv = {ahead.resv_queue: ahead.resv}
        self.g_shared[ahead.group] += ahead.ingress
        self.view_shared[ahead.group] += ahead.ids
        if previous is not None and previous.egress_for_limit is not None:
            previous.egress_for_limit += ahead.egress
            previous.ingress_for_limit += ahead.ingress
        try:
            return self._decide(beat, replace(context, available=min(IDS_SEEN, max(0, counted - ahead.ids))),
                                decision_cycle, accept_cycle, storm_state)
        finally:
            self.q_shared, self.q_resv, self.g_shared, self.view_shared = saved
            self.pair_resv = {}
            if previous is not None:
                previous.egress_for_limit, previous.ingress_for_limit = limits

    def largest_charge(self, beat, context, verdict):
        """Lane 0's packet at the largest charge it can take: all its cells as shared on every
        queue of a port that is up and in both pools, its reserved part as decided, and the
        replica ids of those ports. A packet dropped for its own fields or its ports' enables
        counts nothing, while ports whose queue is in a pause storm still count."""
        ahead = Ahead(group=group_of(beat.src_port, beat.pri))
        up = beat.mask & context.port_up & 0xFF
        if beat.length == 0 or beat.length > MAX_PKT_BYTES or not up or beat.discard:
            return ahead
        left = ports_of(up)
        cells = cells_of_len(beat.length)
        if bin(up).count("1") == 1:
            queue = queue_of(left[0], beat.tc)
            resv = min(cells, max(0, context.settings.q_min[queue] - self.q_resv[queue]))
            ahead.queues = {queue: cells}
            ahead.ingress = cells
            if verdict.charge is not None:
                ahead.resv_queue, ahead.resv = queue, resv
            return ahead
        ahead.queues = {queue_of(port, beat.tc): cells for port in left}
        ahead.ingress = cells
        ahead.ids = len(left) if len(left) >= 2 else 0
        return ahead

    def _decide(self, beat, context, decision_cycle, accept_cycle, storm_state):
        if self.committed is not None and self.committed != decision_cycle - 1:
            raise ModelError(f"decision in cycle {decision_cycle} on a state committed through {self.committed}")
        self.near = []
        down = beat.mask & ~context.port_up & 0xFF
        up = beat.mask & context.port_up & 0xFF
        if beat.length == 0 or beat.length > MAX_PKT_BYTES:
            return Verdict(events=[EV_BAD_LEN], down=down, stream=up)
        if beat.mask == 0:
            return Verdict(events=[EV_EMPTY_MASK])
        if not up:
            return Verdict(events=[EV_PORT_DOWN], down=down)
        if beat.discard:
            return Verdict(events=[EV_DISCARD], down=down, stream=up)
        storm = sum(1 << port for port in ports_of(up) if (storm_state >> queue_of(port, beat.tc)) & 1)
        left = up & ~storm
        lost = [EV_WD_DROP] if storm else []
        if not left:
            return Verdict(events=[EV_WD_DROP], down=down, storm=storm)
        if bin(up).count("1") == 1:
            verdict = self._unicast(beat, context, queue_of(ports_of(up)[0], beat.tc), decision_cycle,
                                    accept_cycle)
        else:
            verdict = self._multicast(beat, context, ports_of(left), decision_cycle, accept_cycle)
        verdict.events = verdict.events + lost
        verdict.down |= down
        verdict.storm |= storm
        return verdict

    def _group_check(self, settings, group, shared, ingress_free, ingress_free_limit):
        limit = alpha_limit(settings.g_alpha[group], ingress_free_limit)
        self._near("group limit", None if limit is None else limit - self.g_shared[group] - shared)
        self._near("ingress free", ingress_free - shared)
        return (limit is None or self.g_shared[group] + shared <= limit) and shared <= ingress_free

    def _queue_check(self, settings, queue, shared, egress_free, egress_free_limit, exact=0):
        limit = alpha_limit(settings.q_alpha[queue], egress_free_limit)
        seen = self.q_shared[queue] - exact
        self._near("queue limit", None if limit is None else limit - seen - shared)
        self._near("egress free", egress_free - shared)
        return (limit is None or seen + shared <= limit) and shared <= egress_free

    def _near(self, what, margin):
        if margin is not None and -1 <= margin <= 0:
            self.near.append(what)

    def _unicast(self, beat, context, queue, decision_cycle, accept_cycle):
        settings = context.settings
        port_bit = 1 << (queue // 8)
        group = group_of(beat.src_port, beat.pri)
        cells = cells_of_len(beat.length)
        resv = min(cells, max(0, settings.q_min[queue] - self.q_resv[queue]))
        shared = cells - resv
        lossless = settings.is_lossless(beat.src_port, beat.pri)
        verdict = Verdict(events=[EV_ADMIT], kept=port_bit, lossless_packet=lossless)
        headroom = False
        if shared:
            egress_free = max(0, settings.egress_pool - self.egress_used())
            ingress_free = max(0, settings.ingress_pool - self.ingress_used())
            egress_limit, ingress_limit = self.pool_free_for_limits(settings, decision_cycle)
            if self.lanes > 1:
                # The two-lane egress free check takes the count the limits use
                egress_free = egress_limit
            verdict.limit_used = (egress_limit, ingress_limit)
            # Lane 0's packet admitted into this queue counts at its exact charge while this
            # packet still takes reserved cells, so its reserved cells leave the shared count
            exact = self.pair_resv.get(queue, 0) if resv else 0
            queue_ok = self._queue_check(settings, queue, shared, egress_free, egress_limit, exact)
            group_ok = self._group_check(settings, group, shared, ingress_free, ingress_limit)
            notes = (f"reserved {resv} of Q_MIN {settings.q_min[queue]} with {self.q_resv[queue]} held, shared {shared}; "
                     f"queue shared {self.q_shared[queue] - exact} alpha {settings.q_alpha[queue]}, group shared "
                     f"{self.g_shared[group]} headroom {self.g_headroom[group]} of {settings.g_headroom[group]} alpha "
                     f"{settings.g_alpha[group]}, egress free {egress_free} ({egress_limit} for limits), ingress free "
                     f"{ingress_free} ({ingress_limit} for limits)")
            verdict.seen = notes
            if not lossless and not (queue_ok and group_ok):
                return Verdict(events=[EV_THRESHOLD], threshold=port_bit, seen=notes)
            if lossless and not group_ok:
                self._near("headroom", settings.g_headroom[group] - self.g_headroom[group] - shared)
                if self.g_headroom[group] + shared > settings.g_headroom[group]:
                    return Verdict(events=[EV_LOSSLESS], lossless_mask=port_bit, seen=notes)
                headroom = True
        verdict.charge = Charge(group=group, cells=cells, queues=[queue], resv=resv, headroom=headroom)
        self._ecn(beat, settings, queue, lossless, verdict, decision_cycle, accept_cycle)
        return verdict

    def _ecn_hit(self, settings, queue, decision_cycle, accept_cycle):
        """The queue's ramp at the count of the first stage against its port's draw of the
        decision cycle."""
        entry = self.log.get(accept_cycle if self.ramp_cycle is None else self.ramp_cycle)
        if entry is not None and entry.queue_counts is not None:
            count = entry.queue_counts[queue]
        else:
            count = self.q_resv[queue] + self.q_shared[queue]
        probability = ecn_probability(count, settings.ecn_kmin[queue], settings.ecn_kmax[queue],
                                      settings.ecn_pmax[queue], settings.ecn_slope[queue])
        if probability <= 1:
            return False
        if probability >= ECN_ONE:
            return True
        self.draws_used += 1
        return self.draw(queue // 8, decision_cycle) < probability

    def _ecn(self, beat, settings, queue, lossless, verdict, decision_cycle, accept_cycle):
        if beat.ect and settings.ecn_enable[queue]:
            if self._ecn_hit(settings, queue, decision_cycle, accept_cycle):
                verdict.marks = verdict.kept
                verdict.events.append(EV_ECN_MARK)
        elif not beat.ect and not lossless and settings.ecn_drop[queue]:
            if self._ecn_hit(settings, queue, decision_cycle, accept_cycle):
                verdict.events = [EV_ECN_DROP]
                verdict.threshold = verdict.kept
                verdict.kept = 0
                verdict.charge = None

    def _multicast(self, beat, context, left_ports, decision_cycle, accept_cycle):
        """Group check, then per candidate its queue check, its own ECN ramp and the egress
        pool, lowest port first, then the replica ids."""
        settings = context.settings
        group = group_of(beat.src_port, beat.pri)
        cells = cells_of_len(beat.length)
        lossless = settings.is_lossless(beat.src_port, beat.pri)
        left = sum(1 << port for port in left_ports)
        ingress_free = max(0, settings.ingress_pool - self.ingress_used())
        egress_limit, ingress_limit = self.pool_free_for_limits(settings, decision_cycle)
        headroom = False
        notes = (f"group shared {self.g_shared[group]} headroom {self.g_headroom[group]}, alpha "
                 f"{settings.g_alpha[group]}, ingress free {ingress_free} ({ingress_limit} for limits), "
                 f"egress free for multicast {egress_limit}; queues " + ", ".join(
                     f"{queue_of(port, beat.tc)}: shared {self.q_shared[queue_of(port, beat.tc)]} alpha "
                     f"{settings.q_alpha[queue_of(port, beat.tc)]}" for port in left_ports))
        if not self._group_check(settings, group, cells, ingress_free, ingress_limit):
            if not lossless:
                return Verdict(events=[EV_THRESHOLD], threshold=left, mcast=True, seen=notes)
            if self.g_headroom[group] + cells > settings.g_headroom[group]:
                return Verdict(events=[EV_LOSSLESS], lossless_mask=left, mcast=True, seen=notes)
            headroom = True

        # Queue checks on the egress free count the limits use
        passed = [port for port in left_ports
                  if lossless or self._queue_check(settings, queue_of(port, beat.tc), cells, egress_limit,
                                                   egress_limit)]
        if not passed:
            return Verdict(events=[EV_THRESHOLD], threshold=left, mcast=True, seen=notes)

        # Each replica on its own ramp with its own port's draw
        marks = 0
        survivors = []
        for port in passed:
            queue = queue_of(port, beat.tc)
            if beat.ect and settings.ecn_enable[queue]:
                if self._ecn_hit(settings, queue, decision_cycle, accept_cycle):
                    marks |= 1 << port
            elif not beat.ect and not lossless and settings.ecn_drop[queue]:
                if self._ecn_hit(settings, queue, decision_cycle, accept_cycle):
                    continue
            survivors.append(port)
        if not survivors:
            return Verdict(events=[EV_ECN_DROP], threshold=left, mcast=True, seen=notes)

        # Egress pool, lowest port first
        kept = survivors if lossless else survivors[:egress_limit // cells]
        if len(kept) < len(survivors):
            self.near.append("multicast egress pool")
        kept_mask = sum(1 << port for port in kept)
        marks &= kept_mask
        verdict = Verdict(events=[EV_ADMIT], kept=kept_mask, threshold=left & ~kept_mask, mcast=True,
                          lossless_packet=lossless, marks=marks, seen=notes)
        if marks:
            verdict.events.append(EV_ECN_MARK)
        charge = Charge(group=group, cells=cells, queues=[queue_of(port, beat.tc) for port in kept],
                        headroom=headroom)
        if len(kept) >= 2:
            count = len(kept)
            room = max(0, min(settings.g_id_limit[group] - self.view_shared[group],
                              settings.mc_id_pool - sum(self.view_shared)))
            verdict.seen = (f"group ids shared {self.view_shared[group]} headroom {self.view_headroom[group]}, "
                            f"limit {settings.g_id_limit[group]}, id headroom {settings.g_id_headroom[group]}, "
                            f"pool {settings.mc_id_pool} used {sum(self.view_shared)}, room {room}, available "
                            f"{context.available}; " + notes)
            if count <= room:
                pass
            elif lossless and self.view_headroom[group] + count <= settings.g_id_headroom[group]:
                charge.id_headroom = True
            elif lossless:
                return Verdict(events=[EV_LOSSLESS], lossless_mask=left, mcast=True, seen=verdict.seen)
            else:
                return Verdict(events=[EV_MCAST], threshold=left, mcast=True, seen=verdict.seen)
            if count > context.available:
                return Verdict(events=[EV_MCAST], threshold=left, mcast=True, seen=verdict.seen)
            charge.ids = count
            verdict.reserve = count
        verdict.charge = charge
        return verdict

    def group_limit_now(self, settings, group):
        limit = alpha_limit(settings.g_alpha[group], max(0, settings.ingress_pool - self.ingress_used()))
        return limit

    def id_room(self, settings, group):
        return max(0, min(settings.g_id_limit[group] - self.view_shared[group],
                          settings.mc_id_pool - sum(self.view_shared)))
