"""Admission testbench of the two-lane build, on the one-lane bench's checks."""
from collections import deque
from contextlib import contextmanager

from adm_bench import TIER_DWRR, AdmissionBench, BenchError
from adm_model import NUM_EVENTS, AdmissionModel, ports_of
from ltm_env.params import NUM_QUEUES
from ltm_env.pins import Drive, read

LANES = 2

# Lane 1's outputs and inputs carry this suffix in the wrapper, half 1's the other one
LANE_SUFFIX = "_l1"
HALF_SUFFIX = "_h1"
LANE_PORTS = ["enq_valid", "enq_ready", "enq_cell", "enq_sop", "enq_eop", "enq_len", "enq_src_port",
              "enq_pri", "enq_tc", "enq_port_mask", "enq_ect", "enq_discard", "link_valid", "link_cell",
              "link_next", "link_halves", "app_valid", "app_queue", "app_node", "app_desc", "app_mask",
              "app_marks", "drop_valid", "drop_ready", "drop_ptr", "drop_tag", "drop_charged",
              "arr_valid", "arr_group", "arr_shared", "arr_headroom", "arr_limit", "arr_ids", "arr_id_room",
              "arr_id_headroom", "reserve_valid", "reserve_count", "cancel_valid", "cancel_count",
              "dec_valid", "dec_class", "dec_kept", "dec_threshold", "dec_lossless", "dec_stream",
              "dec_down", "dec_storm", "dec_len", "dec_ce", "fail_valid", "fail_class", "fail_ports",
              "fail_len", "adm_event"]
LANE_INPUTS = ["enq_valid", "enq_cell", "enq_sop", "enq_eop", "enq_len", "enq_src_port", "enq_pri",
               "enq_tc", "enq_port_mask", "enq_ect", "enq_discard", "drop_ready"]
HALF_INPUTS = ["chain_ready", "done_valid", "done_queue", "done_node", "done_desc", "done_tier"]

# What one lane keeps of its own; the rest of the bench state is shared
LANE_STATE = ["beats", "offer", "offer_gap", "stream", "first_beats", "open", "links", "frees", "appends",
              "fail_charges", "cancels", "reserves", "arrivals"]


def half_of_port(port):
    return port % 2


def halves_of_mask(mask):
    halves = 0
    for port in ports_of(mask):
        halves |= 1 << half_of_port(port)
    return halves


class _Low(int):
    is_resolvable = True


class _Quiet:
    """A valid that is never raised, so the one-lane checks leave partial chains to this bench."""
    value = _Low(0)


class LanePins:
    """The wrapper's pins as one lane sees them."""

    def __init__(self, dut, lane):
        self._dut = dut
        self._lane = lane

    def __getattr__(self, name):
        if name in ("chain_valid",):
            return _Quiet()
        if self._lane and name in LANE_PORTS:
            name = name + LANE_SUFFIX
        return getattr(self._dut, name)


class LaneState:
    def __init__(self):
        self.beats = deque()
        self.offer = None
        self.offer_gap = 0
        self.stream = deque()
        self.first_beats = deque()
        self.open = None
        self.links = deque()
        self.frees = deque()
        self.appends = deque()
        self.fail_charges = deque()
        self.cancels = deque()
        self.reserves = {}
        self.arrivals = {}


class TwoLaneBench(AdmissionBench):
    def __init__(self, dut, seed=1, name="bench"):
        super().__init__(dut, seed=seed, name=name)
        self.model = AdmissionModel(self.num_cells, self.num_replicas, lanes=LANES)
        self.real_dut = dut
        self.shared_drive = self.drive
        for name in LANE_INPUTS:
            self.shared_drive[name + LANE_SUFFIX] = Drive(getattr(dut, name + LANE_SUFFIX), 0)
        for name in HALF_INPUTS:
            self.shared_drive[name + HALF_SUFFIX] = Drive(getattr(dut, name + HALF_SUFFIX), 0)
        self.shared_drive["discharge_valid_hi"] = Drive(dut.discharge_valid_hi, 0)
        for slot in (2, 3):
            self.shared_drive[f"discharge_tag{slot}"] = Drive(getattr(dut, f"discharge_tag{slot}"), 0)
        self.lanes = [LaneState() for _ in range(LANES)]
        self.pins = [LanePins(dut, lane) for lane in range(LANES)]
        self.lane_drive = []
        for lane in range(LANES):
            drive = dict(self.shared_drive)
            if lane:
                for name in LANE_INPUTS:
                    drive[name] = self.shared_drive[name + LANE_SUFFIX]
            self.lane_drive.append(drive)
        self.current = None
        self._load(0)
        self.link_halves = {}
        self.ready_mismatches = 0
        self.lane_events_seen = [[0] * NUM_EVENTS for _ in range(LANES)]
        self.lane_events_expected = [[0] * NUM_EVENTS for _ in range(LANES)]
        # Internal releases (drops and maintenance) on slots 2 and 3
        self.internal_release_rate = 0.0
        # Decisions in acceptance order across the lanes, also under stalls
        self.order_check = False
        self.last_decided = [None] * LANES

    # Lanes

    def _load(self, lane):
        state = self.lanes[lane]
        for name in LANE_STATE:
            setattr(self, name, getattr(state, name))
        self.dut = self.pins[lane]
        self.drive = self.lane_drive[lane]
        self.model.lane = lane
        self.current = lane

    def _store(self):
        state = self.lanes[self.current]
        for name in LANE_STATE:
            setattr(state, name, getattr(self, name))

    @contextmanager
    def on_lane(self, lane):
        """Lane state and pins loaded for the one-lane checks; the events they expect are the lane's."""
        previous = self.current
        self._store()
        self._load(lane)
        before = list(self.events_expected)
        try:
            yield
        finally:
            for bit in range(NUM_EVENTS):
                self.lane_events_expected[lane][bit] += self.events_expected[bit] - before[bit]
            self._store()
            self._load(previous)

    def send(self, beats, lane=None):
        """Beats go on the lane of their ingress port unless a lane is named."""
        if not beats:
            return
        if lane is None:
            lane = beats[0].src_port % LANES
        if lane == self.current:
            self.beats.extend(beats)
        else:
            self.lanes[lane].beats.extend(beats)

    async def start(self):
        self.shared_drive["drop_ready" + LANE_SUFFIX].set(1)
        self.shared_drive["chain_ready" + HALF_SUFFIX].set(1)
        await super().start()

    def busy(self):
        self._store()
        for lane in range(LANES):
            state = self.lanes[lane]
            if (state.beats or state.offer or state.first_beats or state.stream or state.links or state.frees
                    or state.appends or state.fail_charges or state.cancels):
                return True
        return bool(self.chains or self.scheduled_pops or self.scheduled_releases)

    # Driving

    def _drive_cycle(self):
        # Shared inputs, lane 0's offer, backpressure, pops and releases as in the one-lane bench,
        # with lane 1's offer added and the pops and releases of both halves
        super()._drive_cycle()
        with self.on_lane(1):
            self._drive_offer()
        self.shared_drive["drop_ready" + LANE_SUFFIX].set(int(self.rng.random() < self.drop_ready_rate))
        self.shared_drive["chain_ready" + HALF_SUFFIX].set(int(self.rng.random() < self.chain_ready_rate))

    def _drive_pops(self):
        """Up to one pop per half, each queue at most every second cycle."""
        cycle = self.cycle
        entry = self.model.entry(cycle)
        queues = list(self.scheduled_pops.pop(cycle, []))
        halves = [queue_half(queue) for queue in queues]
        if len(set(halves)) != len(halves):
            raise BenchError(f"two pops of one half in cycle {cycle}: {queues}")
        if self.pop_rate:
            for half in range(LANES):
                if half in halves or self.rng.random() >= self.pop_rate:
                    continue
                ready = [queue for queue in range(NUM_QUEUES) if queue_half(queue) == half and self.queues[queue]
                         and cycle - self.last_pop[queue] >= 2]
                if ready:
                    queues.append(self.rng.choice(ready))
        popped = {}
        for queue in queues:
            if not self.queues[queue]:
                raise BenchError(f"pop of queue {queue}, which holds nothing")
            desc = self.queues[queue].popleft().desc
            self.last_pop[queue] = cycle
            entry.pops.append((queue, desc))
            self._popped(queue, desc)
            popped[queue_half(queue)] = (queue, desc)
        for half in range(LANES):
            suffix = HALF_SUFFIX if half else ""
            drive = self.shared_drive
            drive["done_valid" + suffix].set(int(half in popped))
            if half in popped:
                queue, desc = popped[half]
                drive["done_queue" + suffix].set(queue)
                drive["done_desc" + suffix].set(self._pack_desc(desc))
                drive["done_node" + suffix].set(desc["head"])
                drive["done_tier" + suffix].set(TIER_DWRR)

    def _drive_releases(self):
        """Two egress release lanes on slots 0 and 1 and two internal releases on slots 2 and 3."""
        cycle = self.cycle
        entry = self.model.entry(cycle)
        tags = list(self.scheduled_releases.pop(cycle, []))
        if len(tags) > 4:
            raise BenchError("more than four releases in one cycle")
        slots = list(range(len(tags)))
        for slot in range(4):
            if slot in slots or not self.releasable:
                continue
            rate = self.release_rate if slot < 2 else self.internal_release_rate
            if rate and self.rng.random() < rate:
                tags.append(self.releasable.pop(self.rng.randrange(len(self.releasable))))
                slots.append(slot)
        entry.discharges.extend(tags)
        drive = self.shared_drive
        valid = sum(1 << slot for slot in slots)
        drive["discharge_valid"].set(valid & 3)
        drive["discharge_valid_hi"].set(valid >> 2)
        for slot, tag in zip(slots, tags):
            drive[f"discharge_tag{slot}"].set(self._pack_tag(tag))

    # Sampling

    def _sample_cycle(self):
        cycle = self.cycle
        dut = self.real_dut
        readies = [read(dut.enq_ready), read(dut.enq_ready_l1)]
        if readies[0] != readies[1]:
            self.ready_mismatches += 1
            self.error(f"enq_ready differs between the lanes: {readies}")
        stalled = not all(readies)
        for lane, suffix in enumerate(("", LANE_SUFFIX)):
            if read(getattr(dut, "drop_valid" + suffix)) and not self.shared_drive["drop_ready" + suffix].value:
                stalled = True
        for half, suffix in enumerate(("", HALF_SUFFIX)):
            if read(getattr(dut, "chain_valid" + suffix)) and not self.shared_drive["chain_ready" + suffix].value:
                stalled = True
        if stalled:
            self.stall_cycles.add(cycle)
            self.stats["stall cycles"] += 1
        self.stall_cycles.discard(cycle - 200)

        for lane in range(LANES):
            with self.on_lane(lane):
                if self.offer is not None and readies[lane]:
                    beat = self.offer
                    self.offer = None
                    beat.lane = lane
                    self.stream.append((beat, cycle))
                    if beat.sop:
                        self.first_beats.append((beat, cycle))

        # Decisions of one cycle in lane order, so lane 1 sees lane 0's largest charge
        for lane in range(LANES):
            with self.on_lane(lane):
                pins = self.dut
                dec_valid = read(pins.dec_valid)
                while self.first_beats and self.first_beats[0][0].mask == 0 \
                        and (dec_valid or cycle >= self.first_beats[0][1] + 4):
                    self._decision_report(self.model.committed + 1, reported=False)
                if read(pins.reserve_valid):
                    self.reserves[cycle] = read(pins.reserve_count)
                if read(pins.arr_valid):
                    self.arrivals[cycle] = dict(group=read(pins.arr_group), shared=read(pins.arr_shared),
                                                headroom=read(pins.arr_headroom), limit=read(pins.arr_limit),
                                                ids=read(pins.arr_ids), room=read(pins.arr_id_room),
                                                id_headroom=read(pins.arr_id_headroom))
                if dec_valid:
                    self._decision_report(cycle - 1)
        for lane in range(LANES):
            with self.on_lane(lane):
                self._resolve_stream()
                if read(self.dut.fail_valid):
                    self._fail_report(cycle - 1)
        self.model.commit(cycle - 1)
        for lane in range(LANES):
            with self.on_lane(lane):
                self._check_link_halves()
                self._check_outputs()
                self._check_idle()
                event = read(self.dut.adm_event)
                for bit in range(NUM_EVENTS):
                    if (event >> bit) & 1:
                        self.events_seen[bit] += 1
                        self.lane_events_seen[lane][bit] += 1
                self._check_missing()
        self._check_chains()

    def _decision_report(self, decision, reported=True):
        count = len(self.decisions)
        super()._decision_report(decision, reported)
        if not reported or len(self.decisions) == count:
            return
        _, accept, decided, _ = self.decisions[-1]
        lane = self.current
        other = self.last_decided[1 - lane]
        self.last_decided[lane] = (accept, decided)
        if not self.order_check or other is None:
            return
        other_accept, other_decided = other
        in_order = (other_decided == decided if other_accept == accept
                    else other_decided < decided if other_accept < accept else other_decided > decided)
        if not in_order:
            self.error(f"lane {lane}'s first beat accepted in cycle {accept} decided in cycle {decided}, and lane "
                       f"{1 - lane}'s accepted in cycle {other_accept} decided in cycle {other_decided}")
        self.stats["decision order checked"] += 1

    def _stream_beat(self, beat, accept):
        open_packet = self.open
        links = len(self.links)
        super()._stream_beat(beat, accept)
        if len(self.links) > links and open_packet is not None:
            previous, cell, _ = self.links[-1]
            self.link_halves[(previous, cell)] = expected_halves(open_packet)

    def _check_link_halves(self):
        pins = self.dut
        if read(pins.link_valid):
            key = (read(pins.link_cell), read(pins.link_next))
            expected = self.link_halves.pop(key, None)
            seen = read(pins.link_halves)
            if expected is not None and seen != expected:
                self.error(f"lane {self.current}: cell link write {key} to halves {seen:02b}, expected {expected:02b}")

    def _check_chains(self):
        """A failed packet's chain goes to a half that one of its kept ports belongs to."""
        dut = self.real_dut
        for half, suffix in enumerate(("", HALF_SUFFIX)):
            if not (read(getattr(dut, "chain_valid" + suffix)) and self.shared_drive["chain_ready" + suffix].value):
                continue
            seen = (read(getattr(dut, "chain_head" + suffix)), read(getattr(dut, "chain_cells" + suffix)))
            match = next((item for item in self.chains if (item[0], item[1]) == seen), None)
            if match is None:
                self.error(f"partial chain (head, cells) {seen} on half {half} not expected")
                continue
            self.chains.remove(match)
            allowed = expected_halves_of(match[2].verdict.kept)
            if not (allowed >> half) & 1:
                self.error(f"partial chain {seen} on half {half}, its packet's ports {match[2].verdict.kept:02x} "
                           f"lie in halves {allowed:02b}")

    def _arrival_uses(self, decision, uses):
        """The arrival's limit may count the other lane's packet of the cycle, exact or at its
        largest charge."""
        entry = self.model.log.get(decision)
        extra = {0}
        if entry is not None:
            if entry.ahead is not None:
                extra.add(entry.ahead.ingress)
            other = entry.charge if self.current else entry.charge_lane1
            if other is not None and not other.headroom:
                extra.add(other.cells - other.resv)
        return {use + add for use in uses for add in extra}

    async def quiet_check(self, what="quiet point", full=True):
        self._store()
        previous = self.current
        self._load(0)
        try:
            await super().quiet_check(what, full)
        finally:
            self._store()
            self._load(previous)
        if self.lane_events_seen != self.lane_events_expected:
            self.error(f"{what}: event counts per lane (seen, expected) differ: "
                       f"{self.lane_events_seen} {self.lane_events_expected}")
            self.lane_events_seen = [list(counts) for counts in self.lane_events_expected]


def queue_half(queue):
    return (queue >> 3) & 1


def expected_halves_of(kept):
    return halves_of_mask(kept)


def expected_halves(open_packet):
    return halves_of_mask(open_packet.verdict.kept)

