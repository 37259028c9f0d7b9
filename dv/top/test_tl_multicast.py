"""Multicast on the two-lane build: replicas across both halves, a last port down in mid-replication
and two releases of one cell in one cycle."""
import random

import cocotb

from ltm_env import regs
from ltm_env.hooks import CycleHooks
from ltm_env.maintenance import wait_drained
from ltm_env.multicast import APPEND_LATENCY, Saturating, start_multicast
from ltm_env.params import Mode
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory

# Breakout codes keep their values: 2 is 8x50G in the two-lane build
MODE_8X50G = Mode(2)
APB_MARGIN = 8
# Cycles with both release lanes on one cell that the pair case must produce
MIN_SAME_CELL_PAIRS = 20


class ReleaseLanes:
    """Cycles in which both release lanes carry an address, and those that carry the same one."""

    def __init__(self, env, hooks):
        self.env = env
        self.cell_w = env.num_cells.bit_length() - 1
        self.both = 0
        self.same = 0
        hooks.samplers.append(self._sample)

    def _sample(self, cycle):
        dut = self.env.dut
        if read(dut.rel_valid) == 0b11:
            self.both += 1
            cells = read(dut.rel_cell)
            mask = (1 << self.cell_w) - 1
            if cells & mask == (cells >> self.cell_w) & mask:
                self.same += 1
        return False


class PortEmits:
    def __init__(self, env):
        self.cells = [0] * 8
        on_emit = env.scoreboard.on_emit

        def counted(cycle, port, cell, sop, eop, length, tc, ce, tag):
            self.cells[port] += 1
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        env.scoreboard.on_emit = counted


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def multicast_across_halves(dut):
    """8x50G: multicast from ingress ports of both lanes to masks that reach one half, the other
    or both, mixed with unicast, at every length. Every replica leaves on its own half and every
    cell is freed once after its last release."""
    env, multicast = await start_multicast(dut, 611, MODE_8X50G)
    rng = random.Random(611)
    factory = PacketFactory()
    emits = PortEmits(env)
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 24)
    masks = [0x03, 0x0C, 0x55, 0xAA, 0xFF, 0x81, 0x3C, 0x06]
    for round_index in range(4):
        plans = []
        for index in range(60):
            src_port = rng.randrange(8)
            if rng.random() < 0.6:
                mask = masks[(index + round_index) % len(masks)]
                plans += factory.packet(rng.randint(1, 9216), port_mask=mask, tc=rng.randrange(8), src_port=src_port,
                                        pri=rng.randrange(8))
            else:
                plans += factory.packet(rng.randint(1, 4000), port=rng.randrange(8), tc=rng.randrange(8),
                                        src_port=src_port, pri=rng.randrange(8))
        env.ingress.send(plans)
        await multicast.quiet()
    if not all(emits.cells):
        raise ScoreboardError(f"cells emitted per port {emits.cells}: a port of one half sent nothing")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def last_port_down_mid_replication(dut):
    """8x50G: single-cell unicast on both lanes to ports 0 to 6 every cycle, a multicast packet to
    all eight ports from lane 1, and port 7 (half 1), its last port, goes down while its replica
    waits. The port does not read as drained meanwhile, the replica is freed inside once appended,
    every cell is freed once, and the port comes back."""
    env, multicast = await start_multicast(dut, 612, MODE_8X50G)
    model = env.model
    factory = PacketFactory()
    env.egress.set_mode("fast")
    env.egress.release_delay = (1, 16)
    saturating = Saturating(factory, range(7), lanes=env.lanes)
    env.ingress.stats.clear()
    env.ingress.source = saturating
    await env.cycles(200)
    saturating.front.append(factory.packet(300, port_mask=0xFF, tc=2, src_port=3, pri=1))
    await env.wait_until(lambda: any(packet.eop_cycle is not None for packet in model.mcast.values()),
                         200, "multicast packet received")
    packet = sorted(model.mcast.values(), key=lambda item: item.pid)[0]
    await env.cycles(16)
    await env.set_port_enable(0x7F)
    checked = 0
    for wait in (0, 300):
        await env.cycles(wait)
        spare = model.spare_cycles(packet.eop_cycle + APPEND_LATENCY, env.cycle + APB_MARGIN, lane=packet.lane)
        if spare >= packet.rcount:
            continue
        drained = await env.apb.read_ok(regs.PORT_DRAINED)
        if drained & 0x80:
            raise ScoreboardError(f"PORT_DRAINED 0x{drained:02x} while port 7's replica waits ({spare} spare cycles)")
        checked += 1
    if not checked:
        raise ScoreboardError("the unicast stream left the replicator of lane 1 spare cycles, so the drained rule "
                              "was never checked")
    if env.ingress.stats.ready_low:
        raise ScoreboardError(f"enq_ready low in {env.ingress.stats.ready_low} cycles of single-cell unicast")
    saturating.running = False
    await wait_drained(env, 0x80, 20_000)
    await env.finish_flushes(ports=[7])
    await multicast.quiet()
    if packet.pid in model.mcast:
        raise ScoreboardError(f"multicast packet {packet.serial} still holds cells: releases {packet.releases}")
    await env.set_port_enable(0xFF)
    env.ingress.send(factory.packet(2000, port_mask=0xFF, tc=2, src_port=3, pri=1))
    env.ingress.send(factory.packet(2000, port_mask=0xFF, tc=2, src_port=4, pri=1))
    await multicast.quiet()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def same_cell_on_both_release_lanes(dut):
    """8x50G: multicast to one port of each half with idle ports and a fixed release delay, so
    the two replicas of a cell often come back in the same cycle, one on each release lane.
    Exactly one of the two frees the cell, at the second release, which the ownership checks
    of the quiet points see."""
    env, multicast = await start_multicast(dut, 613, MODE_8X50G)
    rng = random.Random(613)
    factory = PacketFactory()
    hooks = CycleHooks(env)
    lanes = ReleaseLanes(env, hooks)
    env.egress.set_mode("fast")
    env.egress.release_delay = (6, 6)
    for round_index in range(6):
        plans = []
        for _ in range(20):
            mask = rng.choice([0x0C, 0x30, 0x03, 0xC0])
            plans += factory.packet(rng.choice([256, 1024, 4096, 9216]), port_mask=mask, tc=1,
                                    src_port=rng.randrange(8), pri=2)
        env.ingress.send(plans)
        await multicast.quiet()
    env.log.info("both release lanes busy in %d cycles, on one cell in %d", lanes.both, lanes.same)
    if lanes.same < MIN_SAME_CELL_PAIRS:
        raise ScoreboardError(f"only {lanes.same} cycles released one cell on both lanes, the case needs "
                              f"{MIN_SAME_CELL_PAIRS}")
