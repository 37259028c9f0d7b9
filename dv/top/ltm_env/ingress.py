"""Ingress side: takes cell pointers, writes cells and sends enqueue beats."""
from collections import deque

from .model import Beat, ModelError
from .pins import Drive, read, read_lane

# A released address is offered again no earlier than this many cycles after its release
# in the two-lane build
REOFFER_CYCLES = 5


class IngressAgent:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        dut = env.dut
        self.alloc_ready = Drive(dut.alloc_ready)
        self.enq_valid = Drive(dut.enq_valid)
        self.fields = {
            "cell": Drive(dut.enq_cell),
            "sop": Drive(dut.enq_sop),
            "eop": Drive(dut.enq_eop),
            "length": Drive(dut.enq_len),
            "src_port": Drive(dut.enq_src_port),
            "pri": Drive(dut.enq_pri),
            "tc": Drive(dut.enq_tc),
            "port_mask": Drive(dut.enq_port_mask),
            "ect": Drive(dut.enq_ect),
            "discard": Drive(dut.enq_discard),
        }
        self.dut = dut

        # Knobs
        self.alloc_ready_prob = 1.0
        self.max_hold = 32
        self.gap_prob = 0.0
        self.scramble = True
        self.alloc_enabled = True

        self.plans = deque()
        self.source = None
        self.held = deque()
        self.current = None
        self.stats = IngressStats()
        self.last_beat_cycle = {}

    def reset(self):
        """A reset of the block voids the pointers we hold and the packet we send (DR-8)."""
        self.env.model.drop_ingress(self.held)
        if self.current is not None:
            self.env.model.drop_ingress([self.current[1]])
        self.held.clear()
        self.plans.clear()
        self.source = None
        self.current = None
        self.enq_valid.set(0)
        self.alloc_ready.set(0)

    def send(self, plans):
        self.plans.extend(plans)

    def idle(self):
        return self.current is None and not self.plans and self.source is None

    def _next_plan(self):
        if not self.plans and self.source is not None:
            try:
                self.plans.extend(next(self.source))
            except StopIteration:
                self.source = None
        return self.plans[0] if self.plans else None

    def drive(self, cycle):
        ready = (self.alloc_enabled and len(self.held) < self.max_hold
                 and (self.alloc_ready_prob >= 1.0 or self.rng.random() < self.alloc_ready_prob))
        self.alloc_ready.set(int(ready))

        if self.current is None and self.held and self.env.init_done:
            plan = self._next_plan()
            if (plan is not None and cycle >= plan.not_before
                    and (self.gap_prob <= 0.0 or self.rng.random() >= self.gap_prob)
                    and (not plan.sop or self.env.link.may_send(plan.src_port, plan.pri))):
                self.plans.popleft()
                cell = self.held.popleft()
                self.env.sram.write(cell, (plan.serial, plan.index))
                self.current = (plan, cell)
                self._drive_beat(plan, cell)
        self.enq_valid.set(int(self.current is not None))

    def _drive_beat(self, plan, cell):
        fields = self.fields
        fields["cell"].set(cell)
        fields["sop"].set(plan.sop)
        fields["eop"].set(plan.eop)
        if plan.sop or not self.scramble:
            values = (plan.length, plan.src_port, plan.pri, plan.tc, plan.port_mask, plan.ect,
                      plan.discard)
        else:
            # Packet fields are sampled on the first beat only, so later beats carry noise
            rng = self.rng
            values = (rng.getrandbits(14), rng.getrandbits(3), rng.getrandbits(3), rng.getrandbits(3),
                      rng.getrandbits(8), rng.getrandbits(1), rng.getrandbits(1))
        for name, value in zip(("length", "src_port", "pri", "tc", "port_mask", "ect", "discard"), values):
            fields[name].set(value)

    def sample(self, cycle):
        dut = self.dut
        stats = self.stats
        if self.alloc_ready.value:
            if read(dut.alloc_valid):
                cell = read(dut.alloc_cell)
                if cell == self.env.egress.releasing:
                    raise ModelError(f"cycle {cycle}: cell {cell} offered in the cycle of its release")
                self.env.model.on_alloc(cell)
                self.held.append(cell)
                stats.allocs += 1
            else:
                stats.alloc_idle += 1
        enq_ready = read(dut.enq_ready)
        if not enq_ready:
            stats.ready_low += 1
        if self.current is not None and enq_ready:
            plan, cell = self.current
            beat = Beat(cell=cell, sop=plan.sop, eop=plan.eop, length=plan.length,
                        src_port=plan.src_port, pri=plan.pri, tc=plan.tc,
                        port_mask=plan.port_mask, ect=plan.ect, discard=plan.discard)
            events = self.env.model.on_beat(beat, serial=plan.serial)
            self.env.scoreboard.on_beat(cycle, plan, cell, events)
            self.last_beat_cycle[plan.serial] = cycle
            self.current = None
            stats.beats += 1
        stats.cycles += 1


class IngressStats:
    def __init__(self):
        self.clear()

    def clear(self):
        self.cycles = 0
        self.beats = 0
        self.allocs = 0
        self.alloc_idle = 0
        self.ready_low = 0


class LaneIngressAgent(IngressAgent):
    """Two allocation streams into one pointer pool and an enqueue driver per lane. A
    packet goes on its source port's lane unless its plans name another."""

    # Plans pulled from a source in one cycle while a lane has nothing to send
    SOURCE_PULLS = 4
    # No more pulls while this many plans wait
    PLAN_BACKLOG = 64

    WIDTHS = dict(sop=1, eop=1, length=14, src_port=3, pri=3, tc=3, port_mask=8, ect=1, discard=1)

    def __init__(self, env, rng, lanes, cell_width):
        self.lanes = lanes
        self.cell_width = cell_width
        self.lane_plans = [deque() for _ in range(lanes)]
        self.currents = [None] * lanes
        super().__init__(env, rng)
        self.lane_stats = [IngressStats() for _ in range(lanes)]
        # Probability that a lane offers nothing in a cycle, per lane
        self.lane_gap_prob = [0.0] * lanes
        self.widths = dict(cell=cell_width, **self.WIDTHS)
        # Last fields driven per lane; an idle lane keeps them
        self.lane_fields = [dict.fromkeys(self.widths, 0) for _ in range(lanes)]
        self.lane_beats = [None] * lanes

    @property
    def plans(self):
        return [plan for plans in self.lane_plans for plan in plans]

    @plans.setter
    def plans(self, value):
        if value:
            raise ValueError("plans go in through send()")

    @property
    def current(self):
        busy = [entry for entry in self.currents if entry is not None]
        return busy[0] if busy else None

    @current.setter
    def current(self, value):
        if value is not None:
            raise ValueError("beats go in through send()")
        self.currents = [None] * self.lanes

    def reset(self):
        self.env.model.drop_ingress(self.held)
        for entry in self.currents:
            if entry is not None:
                self.env.model.drop_ingress([entry[1]])
        self.held.clear()
        for plans in self.lane_plans:
            plans.clear()
        self.source = None
        self.currents = [None] * self.lanes
        self.enq_valid.set(0)
        self.alloc_ready.set(0)

    def send(self, plans):
        for plan in plans:
            lane = plan.lane if plan.lane is not None else plan.src_port % self.lanes
            self.lane_plans[lane].append(plan)

    def idle(self):
        return (all(entry is None for entry in self.currents) and not any(self.lane_plans)
                and self.source is None)

    def _pull_source(self):
        pulls = 0
        while (self.source is not None and pulls < self.SOURCE_PULLS
               and not all(self.lane_plans)
               and sum(len(plans) for plans in self.lane_plans) < self.PLAN_BACKLOG):
            pulls += 1
            try:
                plans = next(self.source)
            except StopIteration:
                self.source = None
                break
            if not plans:
                break
            self.send(plans)

    def drive(self, cycle):
        ready = 0
        for lane in range(self.lanes):
            if (self.alloc_enabled and len(self.held) < self.max_hold
                    and (self.alloc_ready_prob >= 1.0 or self.rng.random() < self.alloc_ready_prob)):
                ready |= 1 << lane
        self.alloc_ready.set(ready)

        self._pull_source()
        valid = 0
        for lane in range(self.lanes):
            if self.currents[lane] is None and self.held and self.env.init_done:
                plans = self.lane_plans[lane]
                plan = plans[0] if plans else None
                gap = max(self.gap_prob, self.lane_gap_prob[lane])
                if (plan is not None and cycle >= plan.not_before
                        and (gap <= 0.0 or self.rng.random() >= gap)
                        and (not plan.sop or self.env.link.may_send(plan.src_port, plan.pri))):
                    plans.popleft()
                    cell = self.held.popleft()
                    self.env.sram.write(cell, (plan.serial, plan.index))
                    self.currents[lane] = (plan, cell)
            if self.currents[lane] is not None:
                valid |= 1 << lane
        self._drive_beats()
        self.enq_valid.set(valid)

    def _lane_values(self, plan, cell):
        if plan.sop or not self.scramble:
            values = (plan.length, plan.src_port, plan.pri, plan.tc, plan.port_mask, plan.ect,
                      plan.discard)
        else:
            rng = self.rng
            values = (rng.getrandbits(14), rng.getrandbits(3), rng.getrandbits(3), rng.getrandbits(3),
                      rng.getrandbits(8), rng.getrandbits(1), rng.getrandbits(1))
        return dict(zip(("cell", "sop", "eop", "length", "src_port", "pri", "tc", "port_mask", "ect",
                         "discard"), (cell, plan.sop, plan.eop) + values))

    def _drive_beats(self):
        # Lane 0 in the low bits
        for lane, entry in enumerate(self.currents):
            if entry is not None and entry[0] is not self.lane_beats[lane]:
                self.lane_fields[lane] = self._lane_values(*entry)
                self.lane_beats[lane] = entry[0]
        for name, width in self.widths.items():
            packed = 0
            for lane in range(self.lanes):
                packed |= (self.lane_fields[lane][name] & ((1 << width) - 1)) << (lane * width)
            self.fields[name].set(packed)

    def sample(self, cycle):
        dut = self.dut
        stats = self.stats
        ready = self.alloc_ready.value
        valid = read(dut.alloc_valid)
        for lane in range(self.lanes):
            if (valid >> lane) & 1:
                cell = read_lane(dut.alloc_cell, lane, self.cell_width)
                released = self.env.egress.release_cycles.get(cell)
                if released is not None and cycle - released < REOFFER_CYCLES:
                    raise ModelError(f"cycle {cycle}: cell {cell} offered on stream {lane}, released in cycle "
                                     f"{released}")
        if ready:
            for lane in range(self.lanes):
                if not (ready >> lane) & 1:
                    continue
                if (valid >> lane) & 1:
                    cell = read_lane(dut.alloc_cell, lane, self.cell_width)
                    if cell in self.env.egress.releasing_cells():
                        raise ModelError(f"cycle {cycle}: cell {cell} offered on lane {lane} in the "
                                         "cycle of its release")
                    self.env.model.on_alloc(cell)
                    self.held.append(cell)
                    stats.allocs += 1
                    self.lane_stats[lane].allocs += 1
                else:
                    stats.alloc_idle += 1
                    self.lane_stats[lane].alloc_idle += 1
        enq_ready = read(dut.enq_ready)
        if enq_ready not in (0, (1 << self.lanes) - 1):
            raise ModelError(f"cycle {cycle}: enq_ready 0b{enq_ready:02b}, its two bits differ")
        if enq_ready != (1 << self.lanes) - 1:
            stats.ready_low += 1
        for lane in range(self.lanes):
            lane_stats = self.lane_stats[lane]
            lane_ready = (enq_ready >> lane) & 1
            if not lane_ready:
                lane_stats.ready_low += 1
            entry = self.currents[lane]
            if entry is not None and lane_ready:
                plan, cell = entry
                beat = Beat(cell=cell, sop=plan.sop, eop=plan.eop, length=plan.length,
                            src_port=plan.src_port, pri=plan.pri, tc=plan.tc,
                            port_mask=plan.port_mask, ect=plan.ect, discard=plan.discard)
                events = self.env.model.on_beat(beat, serial=plan.serial, lane=lane, cycle=cycle)
                self.env.scoreboard.on_beat(cycle, plan, cell, events, lane=lane)
                self.last_beat_cycle[plan.serial] = cycle
                self.currents[lane] = None
                stats.beats += 1
                lane_stats.beats += 1
            lane_stats.cycles += 1
        stats.cycles += 1

    def clear_stats(self):
        self.stats.clear()
        for lane_stats in self.lane_stats:
            lane_stats.clear()
