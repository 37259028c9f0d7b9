"""Port down in mid-traffic: the block frees what it holds for the port, the egress side
discards its entries, and the port comes back only once drained (DR-7, DR-9)."""
import random
from dataclasses import replace

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.maintenance import FreedEarly, free_port, wait_drained
from ltm_env.params import Event, Mode, ports_of_mode
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.traffic import PacketFactory

# Cycles kept free of first beats to a port around a write of its enable bit, because
# the decision of a packet in the admission pipeline at the write may see either value
GUARD_CYCLES = 24


async def expect_register(env, addr, expected, what, mask=0xFFFFFFFF):
    value = await env.apb.read_ok(addr) & mask
    if value != expected:
        raise ScoreboardError(f"{what}: read 0x{value:x}, expected 0x{expected:x}")


async def check_credit_depth(env, port, factory):
    """Credits are back at the programmed depth: a held port takes exactly that many cells."""
    depth = env.model.config.credit_depth[port]
    env.egress.set_mode("hold", [port])
    plans = []
    for _ in range(depth + 8):
        plans += factory.packet(64, port=port, tc=1, src_port=6, pri=6)
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 2_000, "single-cell packets sent")
    await env.cycles(200)
    outstanding = env.egress.ports[port].outstanding
    if outstanding != depth:
        raise ScoreboardError(f"port {port} took {outstanding} cells without a credit back, "
                              f"expected its depth {depth} (DR-9)")
    env.log.info("port %d took exactly its credit depth of %d cells", port, depth)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def port_down_with_half_sent_packet(dut):
    """Port 1 goes down holding a half-sent jumbo, queued packets and a packet still being
    received. Re-enable and a mode change are refused until it is drained."""
    env = LtmEnv(dut, seed=81, max_cycles=120_000)
    freed_early = FreedEarly(env)
    await env.start_and_init()
    await env.bring_up(Mode.M2X100G)
    rng = random.Random(81)
    factory = PacketFactory()
    env.egress.set_mode("fast", [0])
    env.egress.set_mode("hold", [1])
    env.egress.release_delay = (1, 16)

    # Port 1 out of credit in the middle of a jumbo, with packets queued behind it
    plans = factory.packet(9216, port=1, tc=2, src_port=3, pri=3)
    for _ in range(4):
        plans += factory.packet(2000, port=1, tc=5, src_port=4, pri=0)
    for tc in (0, 7, 0, 7, 0, 7):
        plans += factory.packet(64, port=1, tc=tc, src_port=5, pri=tc)
    for _ in range(30):
        plans += factory.packet(rng.randint(1, 9216), port=0, tc=rng.randrange(8),
                                src_port=rng.randrange(8), pri=rng.randrange(8))
    env.ingress.send(plans)
    await env.wait_until(env.ingress.idle, 5_000, "packets sent")
    await env.cycles(300)
    half_sent = env.model.in_progress[1]
    if env.egress.ports[1].outstanding != 16 or half_sent is None or half_sent.length != 9216:
        raise ScoreboardError(f"port 1 has {env.egress.ports[1].outstanding} cells outstanding, "
                              f"expected 16 of the jumbo packet")

    # A jumbo for port 1 is admitted and its last beats arrive after the port went down
    late = factory.packet(9216, port=1, tc=3, src_port=2, pri=2)
    late_start = env.cycle + 4
    late_end = late_start + 1_200
    late[10:] = [replace(plan, not_before=late_end) for plan in late[10:]]
    env.ingress.send(late)
    await env.wait_until(lambda: env.model.open is not None, 200, "late jumbo started")
    await env.cycles(GUARD_CYCLES)

    freed_early.ports.add(1)
    await env.set_port_enable(0b01)
    await env.cycles(300)
    await expect_register(env, regs.PORT_DRAINED, 0, "PORT_DRAINED bit 1 with port 1 owing 16 credits",
                          mask=0b10)

    # Refused with pslverr before drained, and nothing changes
    await env.set_port_enable(0b11, refused=True)
    await expect_register(env, regs.PORT_ENABLE, 0b01, "PORT_ENABLE after a refused re-enable")
    await env.set_mode(Mode.M4X50G, refused=True)
    await expect_register(env, regs.MODE, int(Mode.M2X100G), "MODE after a refused change")

    # The egress side discards its 16 entries; the late jumbo still keeps the port busy
    env.egress.set_mode("fast", [1])
    await env.wait_until(lambda: env.egress.ports[1].outstanding == 0, 500, "egress entries discarded")
    await env.cycles(64)
    if env.cycle < late_end:
        await expect_register(env, regs.PORT_DRAINED, 0,
                              "PORT_DRAINED bit 1 while a packet for port 1 is being received",
                              mask=0b10)
        await env.set_port_enable(0b11, refused=True)
    else:
        raise ScoreboardError("the late jumbo ended before the drained check could run")
    await wait_drained(env, 0b10, 5_000)
    packets, rest = free_port(env.model, 1)
    freed_early.ports.discard(1)
    env.log.info("port 1 drained: %d packets and %d unsent cells of the half-sent jumbo freed "
                 "inside, %d freed before the test asked", packets, rest, freed_early.packets)

    # A packet to the port while it is down is dropped
    env.ingress.send(factory.packet(700, port=1, tc=4, src_port=1, pri=1))
    await env.quiet(queues="all", groups="all")

    # Back up once drained, with every credit there
    await env.set_port_enable(0b11)
    await check_credit_depth(env, 1, factory)
    env.egress.set_mode("fast", [1])
    await env.quiet(queues="all", groups="all")

    # A mode change needs every port of both modes drained
    await env.set_port_enable(0b00)
    await wait_drained(env, 0x0F, 1_000)
    await env.set_mode(Mode.M4X50G)
    await env.set_port_enable(0x0F)
    env.egress.set_mode("fast")
    for _ in range(60):
        env.ingress.send(factory.packet(rng.randint(1, 9216), port=rng.randrange(4),
                                        tc=rng.randrange(8), src_port=rng.randrange(8),
                                        pri=rng.randrange(8)))
    await env.quiet(queues="all", groups="all")

    # Port 3 goes down with packets queued, and the mode that leaves it no slot must wait
    env.egress.set_mode("hold", [3])
    for _ in range(80):
        env.ingress.send(factory.packet(rng.randint(1, 2048), port=3, tc=rng.randrange(8),
                                        src_port=rng.randrange(8), pri=rng.randrange(8)))
    await env.wait_until(env.ingress.idle, 5_000, "packets to port 3 sent")
    await env.cycles(GUARD_CYCLES)
    freed_early.ports.add(3)
    await env.set_port_enable(0b0111)
    await env.cycles(100)
    await env.set_mode(Mode.M2X100G, refused=True)
    await expect_register(env, regs.MODE, int(Mode.M4X50G), "MODE after a refused change")
    env.egress.set_mode("fast", [3])
    await wait_drained(env, 0x08, 5_000)
    packets, rest = free_port(env.model, 3)
    freed_early.ports.discard(3)
    env.log.info("port 3 drained: %d packets and %d unsent cells freed inside", packets, rest)
    await env.set_port_enable(0b0000)
    await wait_drained(env, 0x0F, 1_000)
    await env.set_mode(Mode.M2X100G)
    await env.set_port_enable(0b11)
    env.ingress.send(factory.packet(3000, port=1, tc=2, src_port=0, pri=0))
    await env.quiet(queues="all", groups="all")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def ports_down_in_random_traffic(dut):
    """8x25G under random traffic: ports go down one after another while they send, the
    egress side discards what it holds, and each comes back once drained."""
    env = LtmEnv(dut, seed=82, max_cycles=160_000)
    freed_early = FreedEarly(env)
    await env.start_and_init()
    mode = Mode.M8X25G
    ports = ports_of_mode(mode)
    await env.bring_up(mode)
    rng = random.Random(82)
    drain_modes = {}
    for port in range(ports):
        drain_modes[port] = rng.choice(["line", "rate"])
        env.egress.set_mode(drain_modes[port], [port], rate=0.1, stall_prob=0.002,
                            stall_cycles=(50, 400))
    env.egress.release_delay = (1, 40)
    source = PacedSource(env, seed=82)
    flows = {port: [source.add(port, 2, rate=0.03, cap=200, lengths=(257, 9216), src_port=port, pri=2),
                    source.add(port, 6, rate=0.02, cap=60, lengths=(1, 512), src_port=7 - port, pri=6)]
             for port in range(ports)}
    env.ingress.source = source
    await env.cycles(3_000)

    def set_flows(port, enabled):
        for flow in flows[port]:
            flow.enabled = enabled

    async def guard(port):
        set_flows(port, False)
        await env.cycles(GUARD_CYCLES)
        await env.wait_until(lambda: not any(plan.sop and plan.port_mask == 1 << port
                                             for plan in env.ingress.plans),
                             2_000, f"no first beat to port {port} waiting")

    enabled = (1 << ports) - 1
    refused_checks = 0
    for port in rng.sample(range(ports), 6):
        # Down while it sends; the egress side holds its entries for the refused re-enable
        await guard(port)
        env.egress.set_mode("hold", [port])
        freed_early.ports.add(port)
        enabled &= ~(1 << port)
        await env.set_port_enable(enabled)
        set_flows(port, True)
        await env.cycles(16)
        if env.egress.ports[port].outstanding:
            await env.set_port_enable(enabled | 1 << port, refused=True)
            refused_checks += 1

        # Discard, drain, and back up
        env.egress.set_mode("fast", [port])
        await wait_drained(env, 1 << port, 10_000)
        packets, rest = free_port(env.model, port)
        freed_early.ports.discard(port)
        env.log.info("port %d drained: %d packets and %d cells of a half-sent packet freed inside",
                     port, packets, rest)
        await guard(port)
        enabled |= 1 << port
        await env.set_port_enable(enabled)
        env.egress.set_mode(drain_modes[port], [port])
        set_flows(port, True)
        await env.cycles(rng.randint(500, 2_000))

    source.stopped = True
    await env.quiet(queues="all", groups="all")
    if refused_checks < 3:
        raise ScoreboardError(f"only {refused_checks} ports owed credits when they went down")
    env.log.info("%d ports went down under traffic, %d refused re-enables checked, %d packets "
                 "dropped while a port was down", 6, refused_checks, env.model.events[Event.PORT_DOWN])
