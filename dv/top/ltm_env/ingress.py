"""Ingress side: takes cell pointers, writes cells and sends enqueue beats."""
from collections import deque

from .model import Beat, ModelError
from .pins import Drive, read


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
