"""Egress side: per-port FIFOs against credits, cell reads, releases and credit returns."""
import heapq
from collections import deque

from .params import CELL_BYTES, LEN_W, NUM_PORTS, Tag, line_rate_bytes_per_cycle
from .pins import Drive, read, read_lane

# Preamble and inter-frame gap, charged to the last cell of a frame at line rate
FRAME_OVERHEAD_BYTES = 20


class EgressError(AssertionError):
    pass


class EgressPort:
    """Drain modes: fast (a cell per cycle), line (line rate of the mode), rate (a cell
    with probability rate per cycle), manual (drain_one), hold (never)."""

    def __init__(self, port):
        self.port = port
        self.fifo = deque()
        self.outstanding = 0
        self.mode = "fast"
        self.rate = 1.0
        self.budget = 0.0
        self.stall_prob = 0.0
        self.stall_cycles = (0, 0)
        self.stalled_until = 0
        self.manual_drains = 0
        self.drain_cycles = set()
        self.emitted = 0
        self.discard = False

    def clear(self):
        self.fifo.clear()
        self.outstanding = 0
        self.budget = 0.0
        self.manual_drains = 0
        self.drain_cycles = set()
        self.stalled_until = 0


class EgressAgent:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        dut = env.dut
        self.dut = dut
        self.credit = Drive(dut.egr_credit)
        self.rel_valid = Drive(dut.rel_valid)
        self.rel_cell = Drive(dut.rel_cell)
        self.rel_tag = Drive(dut.rel_tag)
        self.ports = [EgressPort(port) for port in range(NUM_PORTS)]
        self.release_delay = (1, 16)
        self.releases = []
        self.sequence = 0
        self.forced = deque()
        self.emitted = 0
        self.releasing = None
        self.last_emit_cycle = 0
        self.line_rate = line_rate_bytes_per_cycle(0)

    def reset(self):
        """A reset of the block voids what we hold: nothing is returned (DR-8)."""
        for port in self.ports:
            port.clear()
        self.releases.clear()
        self.forced.clear()
        self.credit.set(0)
        self.rel_valid.set(0)

    def set_mode(self, mode, ports=None, **knobs):
        for port in (ports if ports is not None else range(NUM_PORTS)):
            state = self.ports[port]
            state.mode = mode
            for name, value in knobs.items():
                setattr(state, name, value)

    def set_line_rate(self, breakout_mode, lanes=1):
        self.line_rate = line_rate_bytes_per_cycle(breakout_mode, lanes)

    def drain_one(self, port, count=1):
        self.ports[port].manual_drains += count

    def drain_at(self, port, cycle):
        """In manual mode, read one cell and return its credit in a given cycle."""
        self.ports[port].drain_cycles.add(cycle)

    def force(self, credit_mask=0, release=None):
        """Raw pulses for the next cycle, driven whatever the state (reset and init tests)."""
        self.forced.append((credit_mask, release))

    def idle(self):
        return not self.releases and all(not port.fifo for port in self.ports) and not self.forced

    def holding(self):
        return sum(len(port.fifo) for port in self.ports)

    def releasing_cells(self):
        return () if self.releasing is None else (self.releasing,)

    def _may_drain(self, state, cycle):
        mode = state.mode
        if mode == "hold":
            return False
        if mode == "manual":
            if cycle in state.drain_cycles:
                state.drain_cycles.discard(cycle)
                return True
            if state.manual_drains:
                state.manual_drains -= 1
                return True
            return False
        if cycle < state.stalled_until:
            return False
        if state.stall_prob and self.rng.random() < state.stall_prob:
            state.stalled_until = cycle + self.rng.randint(*state.stall_cycles)
            return False
        if mode == "fast":
            return True
        if mode == "rate":
            return self.rng.random() < state.rate
        if mode == "line":
            state.budget += self.line_rate
            return state.budget >= state.fifo[0][3]
        raise EgressError(f"unknown drain mode {mode}")

    def drive(self, cycle):
        self.releasing = None
        if self.forced:
            credit_mask, release = self.forced.popleft()
            self.credit.set(credit_mask)
            self._drive_release(release)
            if not self.env.init_done:
                self.env.model.before_init(int(release is not None), bin(credit_mask).count("1"))
            return

        credits = 0
        for state in self.ports:
            if not state.fifo:
                state.budget = 0.0
                continue
            if not self._may_drain(state, cycle):
                continue
            cell, tag, signature, cost = state.fifo.popleft()
            if state.mode == "line":
                state.budget -= cost
            seen = self.env.sram.read(cell)
            if seen != signature:
                raise EgressError(f"port {state.port} read cell {cell} holding {seen}, expected {signature}")
            low, high = self.release_delay
            heapq.heappush(self.releases, (cycle + self.rng.randint(low, high), self.sequence, cell, tag))
            self.sequence += 1
            credits |= 1 << state.port
            state.outstanding -= 1
        self.credit.set(credits)

        release = None
        if self.releases and self.releases[0][0] <= cycle:
            _, _, cell, tag = heapq.heappop(self.releases)
            release = (cell, tag)
            self.releasing = cell
            self.env.model.on_release(cell, tag)
        self._drive_release(release)

    def _drive_release(self, release):
        if release is None:
            self.rel_valid.set(0)
        else:
            self.rel_valid.set(1)
            self.rel_cell.set(release[0])
            self.rel_tag.set(release[1])

    def sample(self, cycle):
        dut = self.dut
        valid = read(dut.egr_valid)
        if not valid:
            return
        if valid & (valid - 1):
            raise EgressError(f"egr_valid 0x{valid:02x} is not one-hot")
        port = valid.bit_length() - 1
        cell = read(dut.egr_cell)
        sop = read(dut.egr_sop)
        eop = read(dut.egr_eop)
        length = read(dut.egr_len)
        tc = read(dut.egr_tc)
        ce = read(dut.egr_ce)
        tag = read(dut.egr_tag)
        signature, index = self.env.scoreboard.on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        state = self.ports[port]
        cost = min(CELL_BYTES, length - index * CELL_BYTES) + (FRAME_OVERHEAD_BYTES if eop else 0)
        state.fifo.append((cell, tag, signature, cost))
        state.outstanding += 1
        state.emitted += 1
        self.emitted += 1
        self.last_emit_cycle = cycle
        depth = self.env.model.config.credit_depth[port]
        if state.outstanding > depth:
            raise EgressError(f"port {port} got cell {cell} with {state.outstanding - 1} cells outstanding, "
                              f"credit depth {depth}")



class HalfEgressAgent(EgressAgent):
    """Egress side of the two-lane build: a read address bus per dequeue half (port p in
    half p mod 2) and a release lane per enqueue lane.

    Releases due in a cycle go out on the lanes in the order they fell due. release_lanes
    picks the lanes: "spread" uses lane 0 first, "random" any free lane, and a fixed lane
    number puts every release on that lane. Releases queued with release_pair() go out
    together on both lanes in one cycle (two replicas of one multicast cell).
    """

    def __init__(self, env, rng, lanes, cell_width):
        self.lanes = lanes
        self.cell_width = cell_width
        super().__init__(env, rng)
        self.release_lanes = "spread"
        self.releasing_set = set()
        # Cycle of each cell's latest release on either lane
        self.release_cycles = {}
        self.pairs = deque()
        self.lane_releases = [0] * lanes
        self.half_emitted = [0] * lanes
        self.both_halves = 0

    def releasing_cells(self):
        return self.releasing_set

    def reset(self):
        super().reset()
        self.pairs.clear()
        self.release_cycles.clear()

    def idle(self):
        return super().idle() and not self.pairs

    def release_pair(self, first, second):
        """(cell, tag) for lane 0 and lane 1 in one cycle, ahead of the due releases."""
        self.pairs.append((first, second))

    def drive(self, cycle):
        self.releasing = None
        self.releasing_set = set()
        if self.forced:
            credit_mask, releases = self.forced.popleft()
            self.credit.set(credit_mask)
            if releases is not None and not isinstance(releases, list):
                releases = [releases]
            slots = self._place(releases or [])
            self._drive_releases(slots)
            if not self.env.init_done:
                self.env.model.before_init(len(releases or []), bin(credit_mask).count("1"))
            return

        credits = 0
        for state in self.ports:
            if not state.fifo:
                state.budget = 0.0
                continue
            if not self._may_drain(state, cycle):
                continue
            cell, tag, signature, cost = state.fifo.popleft()
            if state.mode == "line":
                state.budget -= cost
            seen = self.env.sram.read(cell)
            if seen != signature:
                raise EgressError(f"port {state.port} read cell {cell} holding {seen}, expected {signature}")
            low, high = self.release_delay
            heapq.heappush(self.releases, (cycle + self.rng.randint(low, high), self.sequence, cell, tag))
            self.sequence += 1
            credits |= 1 << state.port
            state.outstanding -= 1
        self.credit.set(credits)

        if self.pairs:
            slots = list(self.pairs.popleft())
        else:
            due = []
            room = 1 if isinstance(self.release_lanes, int) else self.lanes
            while self.releases and self.releases[0][0] <= cycle and len(due) < room:
                _, _, cell, tag = heapq.heappop(self.releases)
                due.append((cell, tag))
            slots = self._place(due)
        for lane, release in enumerate(slots):
            if release is not None:
                self.releasing_set.add(release[0])
                self.release_cycles[release[0]] = cycle
                self.lane_releases[lane] += 1
                self.env.model.on_release(release[0], release[1])
        self._drive_releases(slots)

    def _place(self, releases):
        slots = [None] * self.lanes
        choice = self.release_lanes
        if isinstance(choice, int):
            if len(releases) > 1:
                raise EgressError(f"{len(releases)} releases in one cycle on lane {choice} alone")
            if releases:
                slots[choice] = releases[0]
            return slots
        lanes = list(range(self.lanes))
        if choice == "random":
            self.rng.shuffle(lanes)
        for lane, release in zip(lanes, releases):
            slots[lane] = release
        return slots

    def _drive_releases(self, slots):
        valid = cells = tags = 0
        for lane, release in enumerate(slots):
            if release is None:
                continue
            valid |= 1 << lane
            cells |= release[0] << (lane * self.cell_width)
            tags |= (release[1] if isinstance(release[1], int) else release[1].pack()) << (lane * Tag.WIDTH)
        self.rel_valid.set(valid)
        if valid:
            self.rel_cell.set(cells)
            self.rel_tag.set(tags)

    def sample(self, cycle):
        dut = self.dut
        valid = read(dut.egr_valid)
        if not valid:
            return
        handles = dict(cell=dut.egr_cell, sop=dut.egr_sop, eop=dut.egr_eop, length=dut.egr_len,
                       tc=dut.egr_tc, ce=dut.egr_ce, tag=dut.egr_tag)
        widths = dict(cell=self.cell_width, sop=1, eop=1, length=LEN_W, tc=3, ce=1, tag=Tag.WIDTH)
        halves = 0
        for half in range(self.lanes):
            ports = [port for port in range(NUM_PORTS) if port % self.lanes == half and (valid >> port) & 1]
            if len(ports) > 1:
                raise EgressError(f"egr_valid 0x{valid:02x} has ports {ports} of half {half} in one cycle")
            if not ports:
                continue
            halves += 1
            port = ports[0]
            cell, sop, eop, length, tc, ce, tag = (read_lane(handles[name], half, widths[name])
                                                   for name in ("cell", "sop", "eop", "length", "tc", "ce", "tag"))
            signature, index = self.env.scoreboard.on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)
            state = self.ports[port]
            cost = min(CELL_BYTES, length - index * CELL_BYTES) + (FRAME_OVERHEAD_BYTES if eop else 0)
            state.fifo.append((cell, tag, signature, cost))
            state.outstanding += 1
            state.emitted += 1
            self.emitted += 1
            self.half_emitted[half] += 1
            self.last_emit_cycle = cycle
            depth = self.env.model.config.credit_depth[port]
            if state.outstanding > depth:
                raise EgressError(f"port {port} got cell {cell} with {state.outstanding - 1} cells outstanding, "
                                  f"credit depth {depth}")
        if halves == self.lanes:
            self.both_halves += 1
