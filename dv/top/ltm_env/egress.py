"""Egress side: per-port FIFOs against credits, cell reads, releases and credit returns."""
import heapq
from collections import deque

from .params import CELL_BYTES, NUM_PORTS, line_rate_bytes_per_cycle
from .pins import Drive, read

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

    def set_line_rate(self, breakout_mode):
        self.line_rate = line_rate_bytes_per_cycle(breakout_mode)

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

