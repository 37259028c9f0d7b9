"""Stimulus and probes at exact cycles, run inside the environment's cycle loop."""
from collections import defaultdict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from .pins import read
from .scoreboard import ScoreboardError


class CycleHooks:
    """Callables run in every active cycle after the agents: drivers after they drive,
    samplers after they sample. A driver may override any input through the agents'
    own Drive objects. A callable that returns True is removed."""

    def __init__(self, env):
        self.env = env
        self.drivers = []
        self.samplers = []
        link = env.link
        drive = link.drive
        sample = link.sample

        # Hooks added during a pass run from the next cycle on
        def hooked_drive(cycle):
            drive(cycle)
            current, self.drivers = self.drivers, []
            self.drivers = [hook for hook in current if not hook(cycle)] + self.drivers

        def hooked_sample(cycle):
            sample(cycle)
            current, self.samplers = self.samplers, []
            self.samplers = [hook for hook in current if not hook(cycle)] + self.samplers

        link.drive = hooked_drive
        link.sample = hooked_sample


class DirectApb:
    """One APB transfer whose setup phase is driven in a chosen cycle.

    The cocotbext host must be idle for at least two cycles around it. start() makes the
    next driver pass the setup phase, or the current one when called from a driver with
    its cycle.
    """

    def __init__(self, env, hooks):
        self.env = env
        self.dut = env.dut
        self.hooks = hooks
        self.state = None
        self.result = None

    def start(self, addr, data=None, cycle=None):
        if self.state is not None:
            raise ScoreboardError("direct APB transfer started while one is running")
        self.addr = addr
        self.data = data
        self.result = None
        self.state = "setup"
        if cycle is not None:
            self._drive(cycle)
        self.hooks.drivers.append(self._drive)
        self.hooks.samplers.append(self._sample)

    def busy(self):
        return self.state is not None

    def _drive(self, cycle):
        dut = self.dut
        if self.state == "setup":
            self.setup_cycle = cycle
            dut.psel.value = 1
            dut.penable.value = 0
            dut.paddr.value = self.addr
            dut.pwrite.value = int(self.data is not None)
            dut.pwdata.value = self.data or 0
            dut.pstrb.value = 0xF
            self.state = "enable"
        elif self.state == "enable":
            dut.penable.value = 1
            self.state = "access"
        elif self.state == "done":
            dut.psel.value = 0
            dut.penable.value = 0
            dut.pwrite.value = 0
            dut.paddr.value = 0
            dut.pwdata.value = 0
            dut.pstrb.value = 0
            self.state = None
            return True
        return False

    def _sample(self, cycle):
        if self.state == "access":
            if read(self.dut.pready):
                self.result = dict(setup=self.setup_cycle, end=cycle + 1,
                                   wait_states=cycle - self.setup_cycle - 1,
                                   data=read(self.dut.prdata) if self.data is None else None,
                                   error=read(self.dut.pslverr))
                self.state = "done"
                return True
            if cycle - self.setup_cycle > 16:
                raise ScoreboardError(f"APB transfer to 0x{self.addr:04x} without pready for 16 cycles")
        return self.state is None


async def hold_monitor(env, until, what):
    """While until() is false, the block must offer no pointer, take no beat and emit no
    cell. Start it once rst_n is low: it checks from the next clock edge on. Returns the
    number of cycles checked."""
    dut = env.dut
    checked = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    while True:
        await ReadOnly()
        if until():
            return checked
        seen = dict(alloc_valid=read(dut.alloc_valid), enq_ready=read(dut.enq_ready),
                    egr_valid=read(dut.egr_valid))
        if any(seen.values()):
            raise ScoreboardError(f"cycle {env.cycle}, {what}: {seen}, expected all low")
        checked += 1
        await FallingEdge(dut.clk)


def start_hold_monitor(env, until, what):
    return cocotb.start_soon(hold_monitor(env, until, what))


class ReleaseLog:
    """Every release the egress agent returns, with its cycle and group."""

    def __init__(self, env):
        self.env = env
        self.entries = []
        model = env.model
        on_release = model.on_release

        def logged(cell, tag):
            on_release(cell, tag)
            self.entries.append((env.cycle, cell, tag))

        model.on_release = logged


class EmitLog:
    """Cycle of every packet start and of the last cell, per queue."""

    def __init__(self, env):
        self.starts = defaultdict(list)
        self.last = {}
        scoreboard = env.scoreboard
        on_emit = scoreboard.on_emit

        def logged(cycle, port, cell, sop, eop, length, tc, ce, tag):
            result = on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)
            queue = port * 8 + tc
            self.last[queue] = cycle
            if sop:
                self.starts[queue].append(cycle)
            return result

        scoreboard.on_emit = logged

    def starts_after(self, queue, cycle):
        return [start for start in self.starts[queue] if start > cycle]
