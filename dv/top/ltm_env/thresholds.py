"""Admission settings over APB with the model kept in step, and their checks at quiet points."""
from . import regs
from .model import ECN_MARK
from .pins import read
from .params import NUM_PORTS
from .scoreboard import ScoreboardError

# Cycles after the last change in which the group scan has visited every group
SCAN_SETTLE_CYCLES = 72
# Cycles from an rx_pause release to the class's first cell, with margin
RESUME_CYCLES = 24


class Admission:
    """Register writes, commit and the checks of the admission and PFC state.

    Installing it replaces the environment's check of the PFC outputs, which expects them
    at zero, by one against the model, and resolves at the egress port the ECN marks and
    drops that the model could not call.
    """

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.last_change = 0
        self.marks = []
        self.resolved_drops = []
        model = self.model

        changed = model._xoff_changed

        def tracked(*args, **kwargs):
            self.last_change = env.cycle
            return changed(*args, **kwargs)

        model._xoff_changed = tracked
        env.check_pfc_idle = self.check_pins

        scoreboard = env.scoreboard
        on_emit = scoreboard.on_emit

        def resolving(cycle, port, cell, sop, eop, length, tc, ce, tag):
            if sop:
                self._resolve_at_start(port * 8 + tc, cell, ce)
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        scoreboard.on_emit = resolving

    def _resolve_at_start(self, queue, cell, ce):
        """Packets that might have been dropped and are not the one starting were dropped."""
        pending = self.model.pending[queue]
        while pending:
            packet = pending[0]
            if packet.pending_drop is not None:
                dropped = packet.cells[0] != cell
                self.resolved_drops.append((packet.pending_drop, dropped))
                self.model.resolve_drop(packet, dropped)
                if dropped:
                    continue
            if packet.ecn_pending is not None and packet.ecn_pending[0] == ECN_MARK:
                self.marks.append((packet.ecn_pending[1], bool(ce)))
                self.model.resolve_mark(packet, bool(ce))
            return

    def drop_unresolved(self):
        """After the egress side has drained, packets still waiting as maybe-dropped were
        dropped. Returns how many."""
        count = 0
        for queue in self.model.pending:
            for packet in [packet for packet in queue if packet.pending_drop is not None]:
                self.model.resolve_drop(packet, True)
                self.resolved_drops.append((packet.pending_drop, True))
                count += 1
        return count

    # Settings

    async def write(self, addr, value, refused=None):
        """A shadow register write. The model decides whether it is refused, and a
        different answer is an error."""
        expected = self.model.shadow.stored(addr, value) is None
        if refused is not None and refused != expected:
            raise ScoreboardError(f"test expects the write of 0x{value:x} to 0x{addr:04x} "
                                  f"{'refused' if refused else 'accepted'}, the model does not")
        await self.env.apb.write_expect(addr, value, expected)
        self.model.register_write(addr, value)

    async def commit(self):
        await self.env.apb.write_ok(regs.COMMIT, 1)
        self.model.commit()

    async def apply(self, settings):
        """Writes of (address, value) pairs, then a commit."""
        for addr, value in settings:
            await self.write(addr, value)
        await self.commit()

    # Checks

    def settle(self):
        if self.env.cycle - self.last_change >= SCAN_SETTLE_CYCLES:
            self.model.settle_xoff()

    def check_pins(self, problems):
        """pfc_xoff within what the model allows, pfc_quanta from the live set, irq."""
        env = self.env
        self.settle()
        must, may = self.model.expected_pfc_xoff()
        xoff = read(env.dut.pfc_xoff)
        if xoff & ~may or must & ~xoff:
            problems.append(f"pfc_xoff is 0x{xoff:016x}, expected the bits of 0x{must:016x} set "
                            f"and none outside 0x{may:016x}")
        quanta = read(env.dut.pfc_quanta)
        for port in range(NUM_PORTS):
            seen = (quanta >> (16 * port)) & 0xFFFF
            expected = self.model.config.pfc_quanta[port]
            if seen != expected:
                problems.append(f"pfc_quanta of port {port} is 0x{seen:04x}, expected 0x{expected:04x}")
        irq = read(env.dut.irq)
        expected = env.expected_irq()
        if irq != expected:
            problems.append(f"irq is {irq}, expected {expected}")

    async def check_registers(self, problems):
        """Pool use and the XOFF state over APB."""
        apb = self.env.apb
        model = self.model
        occ = model.occ
        used = await apb.read_ok(regs.EGRESS_USED)
        if used != occ.egress_used():
            problems.append(f"EGRESS_USED: read {used}, expected {occ.egress_used()}")
        used = await apb.read_ok(regs.INGRESS_USED)
        if used != occ.ingress_used():
            problems.append(f"INGRESS_USED: read {used}, expected {occ.ingress_used()}")
        self.settle()
        must, may = model.expected_pfc_xoff()
        xoff = await apb.read_ok(regs.PFC_XOFF_LO) | (await apb.read_ok(regs.PFC_XOFF_HI) << 32)
        if xoff & ~may or must & ~xoff:
            problems.append(f"PFC_XOFF is 0x{xoff:016x}, expected the bits of 0x{must:016x} set "
                            f"and none outside 0x{may:016x}")

    async def quiet(self, drain=True, limit=20_000, queues="touched", groups="touched"):
        """The environment's quiet point, then the pool use and XOFF registers."""
        if drain and any(packet.pending_drop is not None for packet in self.model.unresolved()):
            await self._drain_unresolved(limit)
        if not drain:
            # A class resumed just before has not emitted yet, and the quiet wait must see it
            await self.env.cycles(RESUME_CYCLES)
        await self.env.quiet(drain=drain, limit=limit, queues=queues, groups=groups)
        problems = []
        await self.check_registers(problems)
        if problems:
            raise ScoreboardError(f"quiet point at cycle {self.env.cycle}:\n  " + "\n  ".join(problems))

    async def _drain_unresolved(self, limit):
        env = self.env

        def only_unresolved():
            waiting = [packet for queue in self.model.pending for packet in queue]
            return (env.ingress.idle() and env.egress.idle()
                    and all(packet is None for packet in self.model.in_progress)
                    and all(packet.pending_drop is not None for packet in waiting)
                    and env.cycle - env.egress.last_emit_cycle > 256)

        await env.wait_until(only_unresolved, limit, "egress drained up to the maybe-dropped packets")
        self.drop_unresolved()

    async def counter(self, index):
        return await self.env.apb.read_ok(regs.counter(index))


def hold_classes(env, ports, on=True, classes=range(8)):
    """Pause (or resume) classes of our egress ports through rx_pause from the next cycle,
    so their queues keep their packets and the model knows every count."""
    for port in ports:
        for tc in classes:
            env.link.pause(port, tc, on, env.cycle)


async def bring_up(env, mode, hold=()):
    """Initialised block in a breakout mode with the given egress ports held."""
    await env.start_and_init()
    env.scoreboard.keep_logs = True
    await env.bring_up(mode)
    hold_classes(env, hold)
    admission = Admission(env)
    await env.cycles(8)
    return admission


def first_beat(env, serial):
    """Cycle in which the first beat of a packet was accepted (needs the beat log)."""
    return min(cycle for cycle, plan, _, _ in env.scoreboard.beat_log if plan.serial == serial)


def fail_if(problems, what):
    if problems:
        raise ScoreboardError(f"{what}:\n  " + "\n  ".join(problems))
