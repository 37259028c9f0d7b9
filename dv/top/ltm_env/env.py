"""Top-level environment: clock, reset, one cycle loop for every agent, waits and setup."""
import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

from . import regs
from .apb import ApbAgent
from .egress import EgressAgent, HalfEgressAgent
from .ingress import IngressAgent, LaneIngressAgent
from .link_partner import LinkPartner
from .model import RefModel
from .params import CLOCK_PS, NUM_PORTS, Mode, mode_legal, ports_of_mode
from .pins import Drive, read
from .scoreboard import Scoreboard, ScoreboardError
from .sram import PacketSram

# Pipeline cycles that init_done may take after the sweep of NUM_CELLS cycles
INIT_SLACK = 64


class WatchdogError(AssertionError):
    pass


class Waiter:
    def __init__(self, predicate, deadline, what):
        self.predicate = predicate
        self.deadline = deadline
        self.what = what
        self.event = Event()
        self.timed_out = False


class LtmEnv:
    def __init__(self, dut, seed=1, max_cycles=200_000):
        self.dut = dut
        self.log = logging.getLogger("cocotb.ltm")
        self.seed = seed
        self.rng = random.Random(seed)
        # The build shows in the port widths: per-lane ports are packed arrays of LANES
        self.lanes = len(dut.alloc_valid)
        self.cell_width = len(dut.alloc_cell) // self.lanes
        self.num_cells = 1 << self.cell_width
        self.model = RefModel(self.num_cells, self.lanes)
        self.model.release_clock = lambda: self.cycle
        self.sram = PacketSram()
        self.apb = ApbAgent(dut)
        self.link = LinkPartner(self)
        if self.lanes == 1:
            self.ingress = IngressAgent(self, random.Random(seed * 7 + 1))
            self.egress = EgressAgent(self, random.Random(seed * 7 + 2))
        else:
            self.ingress = LaneIngressAgent(self, random.Random(seed * 7 + 1), self.lanes, self.cell_width)
            self.egress = HalfEgressAgent(self, random.Random(seed * 7 + 2), self.lanes, self.cell_width)
            self.egress.set_line_rate(self.model.config.mode, self.lanes)
        self.scoreboard = Scoreboard(self)
        self.rst_n = Drive(dut.rst_n, 0)
        self.init_done = False
        self.init_cycle = None
        self.reset_release_cycle = None
        self.reset_until = None
        self.cycle = 0
        self.start_cycle = None
        self.max_cycles = max_cycles
        self.waiters = []
        self.port_down_cycle = {}
        self.int_enable = 0
        self.loop_task = None

    # Start, reset, initialisation

    async def start(self):
        # Start low: a test that follows another must not see its first edge in the step
        # where the new environment sets its inputs
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        self.loop_task = cocotb.start_soon(self._loop())
        await FallingEdge(self.dut.clk)

    async def reset(self, cycles=4, first_cycle=None):
        """Reset the block; what the sides hold outside it is void (DR-8).

        rst_n is released by the cycle loop. What first_cycle queues on the agents is
        driven in the first cycle after reset.
        """
        self.rst_n.set(0)
        self.ingress.reset()
        self.egress.reset()
        self.link.reset()
        self.model.reset()
        self.scoreboard.reset()
        if self.lanes > 1:
            self.egress.set_line_rate(self.model.config.mode, self.lanes)
        self.init_done = False
        self.init_cycle = None
        self.port_down_cycle = {}
        self.int_enable = 0
        if first_cycle is not None:
            first_cycle()
        self.reset_until = self.cycle + cycles
        await self.wait_until(lambda: self.rst_n.value, cycles + 4, "reset release")

    async def wait_init(self):
        """init_done must rise NUM_CELLS cycles after reset, plus a short pipeline."""
        limit = self.num_cells + INIT_SLACK
        await self.wait_until(lambda: self.init_done, limit, "init_done")
        taken = self.init_cycle - self.reset_release_cycle
        # The last entry is cleared in the cycle before init_done can be seen high
        if taken < self.num_cells - 1:
            raise ScoreboardError(f"init_done rose {taken} cycles after reset, before the sweep of "
                                  f"{self.num_cells} cells could end")
        self.log.info("init_done %d cycles after reset", taken)

    async def start_and_init(self):
        await self.start()
        await self.reset()
        await self.wait_init()

    # Cycle loop

    async def _loop(self):
        falling = FallingEdge(self.dut.clk)
        read_only = ReadOnly()
        while True:
            await falling
            self.cycle = int(get_sim_time("ps")) // CLOCK_PS
            if self.start_cycle is None:
                self.start_cycle = self.cycle
            if self.cycle - self.start_cycle > self.max_cycles:
                raise WatchdogError(f"test still running after {self.max_cycles} cycles")
            if not self.rst_n.value and self.reset_until is not None and self.cycle >= self.reset_until:
                self.rst_n.set(1)
                self.reset_until = None
                self.reset_release_cycle = self.cycle + 1
            active = bool(self.rst_n.value)
            if active:
                self.ingress.drive(self.cycle)
                self.egress.drive(self.cycle)
                self.link.drive(self.cycle)
            await read_only
            # A reset asserted in this cycle, after the agents drove, voids the cycle's transfers
            if active and self.rst_n.value:
                if not self.init_done and read(self.dut.init_done):
                    self.init_done = True
                    self.init_cycle = self.cycle
                self.ingress.sample(self.cycle)
                self.egress.sample(self.cycle)
                self.link.sample(self.cycle)
            if self.waiters:
                self._wake_waiters()

    def _wake_waiters(self):
        still = []
        for waiter in self.waiters:
            if waiter.predicate():
                waiter.event.set()
            elif self.cycle >= waiter.deadline:
                waiter.timed_out = True
                waiter.event.set()
            else:
                still.append(waiter)
        self.waiters = still

    async def wait_until(self, predicate, limit, what):
        """Wait for a condition, checked once a cycle; a hang is a failure."""
        if predicate():
            return
        waiter = Waiter(predicate, self.cycle + limit, what)
        self.waiters.append(waiter)
        await waiter.event.wait()
        if waiter.timed_out:
            raise WatchdogError(f"{what} not reached within {limit} cycles (cycle {self.cycle}); "
                                f"{self.describe()}")
        await FallingEdge(self.dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    def describe(self):
        model = self.model
        waiting = {queue: len(packets) for queue, packets in enumerate(model.pending) if packets}
        if self.lanes > 1:
            return (f"ingress held {len(self.ingress.held)} planned {len(self.ingress.plans)}, "
                    f"packets waiting per queue {waiting}, receiving "
                    f"{[entry.packet.serial if entry and entry.packet else None for entry in model.opens]}, "
                    f"in progress {[p.serial if p else None for p in model.in_progress]}, egress holds "
                    f"{self.egress.holding()} and {len(self.egress.releases)} releases")
        return (f"ingress held {len(self.ingress.held)} planned {len(self.ingress.plans)}, "
                f"packets waiting per queue {waiting}, in progress "
                f"{[p.serial if p else None for p in model.in_progress]}, egress holds "
                f"{self.egress.holding()} and {len(self.egress.releases)} releases")

    # Quiet points

    async def quiet(self, drain=True, limit=20_000, queues="touched", groups="touched"):
        """Wait for traffic to stop, then check counters and ownership over APB.

        queues and groups are "touched" (those the test has sent to), "all" or a list.
        """
        await self.wait_until(self.ingress.idle, limit, "end of enqueue")
        if drain:
            await self.wait_until(lambda: self.model.idle() and self.egress.idle(), limit, "drained egress")
        else:
            await self.wait_until(lambda: self.cycle - self.egress.last_emit_cycle > 64
                                  and not self.egress.releases, limit, "no emission for 64 cycles")
        alloc_enabled = self.ingress.alloc_enabled
        self.ingress.alloc_enabled = False
        await self.cycles(32)
        if queues == "touched":
            queues = sorted(self.scoreboard.touched_queues)
        if groups == "touched":
            groups = sorted(self.scoreboard.touched_groups)
        await self.scoreboard.check_quiet(None if queues == "all" else queues,
                                          None if groups == "all" else groups)
        self.ingress.alloc_enabled = alloc_enabled

    def check_pfc_idle(self, problems):
        """No lossless priority is set here, so no pause is requested, and each port's quanta
        output shows its live PFC_QUANTA."""
        for name in ("pfc_xoff", "pfc_send"):
            value = read(getattr(self.dut, name))
            if value:
                problems.append(f"{name} is 0x{value:x}, expected zero with no lossless priority")
        quanta = read(self.dut.pfc_quanta)
        for port in range(NUM_PORTS):
            seen = (quanta >> (16 * port)) & 0xFFFF
            expected = self.model.config.pfc_quanta[port]
            if seen != expected:
                problems.append(f"pfc_quanta of port {port} is 0x{seen:04x}, expected 0x{expected:04x}")
        irq = read(self.dut.irq)
        expected = self.expected_irq()
        if irq != expected:
            problems.append(f"irq is {irq}, expected {expected}")

    def expected_irq(self):
        expected = int(bool(self.model.status & self.int_enable))
        if self.lanes > 1 and self.model.wrong_lane_status and self.int_enable & regs.INT_WRONG_LANE:
            expected = 1
        return expected

    # Configuration

    async def set_mode(self, mode, refused=False):
        await self.apb.write_expect(regs.MODE, int(mode), refused)
        if not refused:
            if not mode_legal(mode, self.lanes):
                raise ScoreboardError(f"MODE {int(mode)} accepted, which the {self.lanes}-lane build refuses")
            self.model.config.mode = Mode(mode)
            self.egress.set_line_rate(mode, self.lanes)
            self.scoreboard.new_mode()

    async def set_port_enable(self, mask, refused=False):
        """A port taken down is flushed inside, and the egress side discards what it holds
        for it, returning each address and one credit per entry."""
        old = self.model.config.port_enable
        await self.apb.write_expect(regs.PORT_ENABLE, mask, refused)
        if not refused:
            self.model.config.port_enable = mask
            for port in range(NUM_PORTS):
                if (old >> port) & 1 and not (mask >> port) & 1:
                    self.port_down_cycle[port] = self.cycle
                    self.model.port_down(port)
                    self.egress.set_mode("fast", [port], stall_prob=0.0)

    async def flush_queue(self, queue):
        """Arrivals to the queue should pause around the command: a packet whose last beat
        is still in the admission pipeline may be appended after the flush has started."""
        await self.apb.write_ok(regs.QUEUE_FLUSH, queue)
        self.model.flush(queue)

    async def finish_flushes(self, queues=(), ports=(), limit=20_000):
        """Wait for FLUSH_DONE of the queues and PORT_DRAINED of the ports, then for the
        egress side to return what it holds, and free the flushed packets in the model."""
        deadline = self.cycle + limit
        while True:
            done = (await self.apb.read_ok(regs.FLUSH_DONE_HI) << 32) | await self.apb.read_ok(regs.FLUSH_DONE_LO)
            drained = await self.apb.read_ok(regs.PORT_DRAINED)
            if all((done >> queue) & 1 for queue in queues) and all((drained >> port) & 1 for port in ports):
                break
            if self.cycle > deadline:
                raise WatchdogError(f"flush of queues {list(queues)} and ports {list(ports)} not done "
                                    f"within {limit} cycles: FLUSH_DONE 0x{done:016x}, "
                                    f"PORT_DRAINED 0x{drained:02x}")
            await self.cycles(16)
        await self.wait_until(lambda: not self.egress.releases and all(
            not self.egress.ports[port].fifo for port in ports), limit, "egress discards returned")
        return self.model.settle_flushes()

    async def set_credit_depth(self, port, depth):
        await self.apb.write_ok(regs.credit_depth(port), depth)
        self.model.config.credit_depth[port] = depth

    async def set_weight(self, queue, weight):
        await self.apb.write_ok(regs.dwrr_weight(queue), weight)
        self.model.config.weight[queue] = weight

    async def set_quantum(self, quantum):
        await self.apb.write_ok(regs.DWRR_QUANTUM, quantum)
        self.model.config.quantum = quantum

    async def bring_up(self, mode, credit_depth=None):
        """Breakout mode, every port of it enabled, optional credit depth for all."""
        if mode != self.model.config.mode:
            await self.set_mode(mode)
        if credit_depth is not None:
            for port in range(NUM_PORTS):
                await self.set_credit_depth(port, credit_depth)
        await self.set_port_enable((1 << ports_of_mode(mode)) - 1)
