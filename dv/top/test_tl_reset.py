"""Reset of the two-lane block alone in mid-traffic, with every port accessed right after it."""
import random

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, start_hold_monitor
from ltm_env.model import STATUS_BIT
from ltm_env.params import MAX_PKT_BYTES, MODE_4X100G, MODE_8X50G, Mode, ports_of_mode
from ltm_env.partition import reset_ingress_pool
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory
from ltm_env.two_lane import bring_up, quiet
from test_reset import FIRST_MOVE_LIMIT, ResetPulses, since

EARLY_STATUS = (1 << STATUS_BIT["REL_EARLY"]) | (1 << STATUS_BIT["CREDIT_EARLY"])
BOTH = 0b11


def random_packets(rng, ports, count, factory):
    for _ in range(count):
        length = rng.randint(1, 256) if rng.random() < 0.4 else rng.randint(257, MAX_PKT_BYTES)
        yield factory.packet(length, port=rng.randrange(ports), tc=rng.randrange(8),
                             src_port=rng.randrange(8), pri=rng.randrange(8),
                             discard=int(rng.random() < 0.05))


def outside_addresses(env):
    egress = [(cell, tag) for port in env.egress.ports for cell, tag, _, _ in port.fifo]
    egress += [(cell, tag) for _, _, cell, tag in env.egress.releases]
    ingress = list(env.ingress.held) + [entry[1] for entry in env.ingress.currents if entry is not None]
    return egress, ingress


class LanePulses(ResetPulses):
    """The one-lane pulses on both lanes: two beats, two pointers taken and two releases a
    cycle, each counted."""

    def during_reset(self):
        super().during_reset()
        self.env.ingress.alloc_ready.set(BOTH)

    def _beat(self):
        ingress = self.env.ingress
        cells = [self.beat_cell, self.second_cell()]
        packed = dict(cell=cells[0] | (cells[1] << self.env.cell_width), sop=BOTH, eop=BOTH,
                      length=64 | (64 << 14), port_mask=1 | (2 << 8), tc=0, discard=0,
                      src_port=0 | (1 << 3))
        for name, value in packed.items():
            ingress.fields[name].set(value)
        ingress.enq_valid.set(BOTH)

    def second_cell(self):
        cells = [cell for cell, _ in self.egress_cells if cell != self.beat_cell]
        return cells[0] if cells else (self.beat_cell + 1) % self.env.num_cells

    def _release(self, index, count=True):
        egress = self.env.egress
        first = self.egress_cells[index % len(self.egress_cells)]
        second = self.egress_cells[(index + 1) % len(self.egress_cells)]
        egress.rel_valid.set(BOTH)
        egress.rel_cell.set(first[0] | (second[0] << self.env.cell_width))
        egress.rel_tag.set(first[1] | (second[1] << 11))
        if count:
            self.releases += 2

    def drive(self, cycle):
        done = super().drive(cycle)
        if not done:
            self.env.ingress.alloc_ready.set(BOTH)
        return done


async def reset_with_pulses(env, hooks, rng, int_enable, what, after_release=None):
    egress_cells, ingress_cells = outside_addresses(env)
    pulses = LanePulses(env, hooks, egress_cells, ingress_cells, rng, int_enable)
    monitors = []

    def during_reset():
        pulses.during_reset()
        monitors.append(start_hold_monitor(env, lambda: read(env.dut.init_done), what))

    await env.reset(first_cycle=during_reset)
    env.int_enable = int_enable
    if after_release is not None:
        after_release()
    await env.wait_init()
    held_cycles = await monitors[0]
    await env.cycles(FIRST_MOVE_LIMIT + 2)
    problems = pulses.check()
    if problems:
        raise ScoreboardError(f"{what}:\n  " + "\n  ".join(problems))
    env.log.info("%s: %d pre-reset addresses outside, %d releases and %d credits in the sweep, "
                 "ports held for %d cycles, first pointer taken %s and first beat %s cycles after "
                 "init_done", what, len(egress_cells) + len(ingress_cells), pulses.releases,
                 pulses.credits, held_cycles, since(pulses.alloc_cycle, env.init_cycle),
                 since(pulses.beat_cycle, env.init_cycle))
    return pulses


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def reset_in_mid_traffic(dut):
    """Reset while both lanes hold a half-enqueued packet and a port is half-sent, with
    every input driven on both lanes from the first cycle after it. Afterwards the mode is
    4x100G, code 0 is refused and traffic runs clean in both modes."""
    env = LtmEnv(dut, seed=161, max_cycles=300_000)
    hooks = CycleHooks(env)
    rng = random.Random(161)
    factory = PacketFactory()
    admission = await bring_up(env, MODE_8X50G)
    env.egress.set_mode("rate", rate=0.5, stall_prob=0.01, stall_cycles=(20, 200))
    env.egress.release_delay = (1, 40)
    env.egress.release_lanes = "random"
    env.ingress.lane_gap_prob = [0.1, 0.1]
    env.ingress.source = random_packets(rng, 8, 10_000, factory)
    await env.cycles(3_000)
    model = env.model
    await env.wait_until(lambda: (all(entry is not None and entry.packet is not None and entry.beats >= 2
                                      for entry in model.opens)
                                  and any(packet is not None and packet.emitted for packet in model.in_progress)),
                         30_000, "a packet half enqueued on each lane while another is half sent")

    def first_packets():
        env.ingress.source = random_packets(rng, 4, 20, factory)

    pulses = await reset_with_pulses(env, hooks, rng, EARLY_STATUS | (1 << STATUS_BIT["CREDIT_OVER"]),
                                     "reset in mid-traffic", after_release=first_packets)
    if pulses.beat_cycle is None:
        raise ScoreboardError(f"no beat accepted within {FIRST_MOVE_LIMIT} cycles of init_done")
    env.egress.set_mode("fast", stall_prob=0.0)
    env.egress.release_lanes = "spread"
    env.ingress.lane_gap_prob = [0.0, 0.0]
    await quiet(env, admission)

    mode = await env.apb.read_ok(regs.MODE)
    if mode != MODE_4X100G:
        raise ScoreboardError(f"MODE reads {mode} after reset, expected {int(MODE_4X100G)} (4x100G)")
    await env.set_port_enable(0)
    await env.set_mode(Mode.M2X100G, refused=True)
    await env.apb.write_ok(regs.INT_STATUS, (1 << 32) - 1)
    model.clear_status(~0)

    for mode in (MODE_4X100G, MODE_8X50G):
        if mode != model.config.mode:
            await env.set_port_enable(0)
            await env.finish_flushes(ports=range(8))
            await env.set_mode(mode)
        await env.bring_up(mode)
        env.ingress.source = random_packets(rng, ports_of_mode(mode), 1_500, factory)
        await quiet(env, admission, limit=100_000)
    env.log.info("after the reset: %d beats on lane 0 and %d on lane 1, %d and %d cells on the halves",
                 env.ingress.lane_stats[0].beats, env.ingress.lane_stats[1].beats, *env.egress.half_emitted)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def register_resets(dut):
    """Every register of the two-lane map at its reset value after init_done: MODE 4x100G,
    the two-lane INGRESS_POOL and CNT_WRONG_LANE among them."""
    env = LtmEnv(dut, seed=162)
    if env.lanes != 2:
        raise ScoreboardError(f"the top has {env.lanes} enqueue lane(s); this test needs the two-lane build")
    await env.start_and_init()
    problems = []
    pool = reset_ingress_pool(env.num_cells, env.lanes)
    registers = {reg.name: reg for reg in regs.register_list(env.num_cells, env.lanes)}
    if registers["INGRESS_POOL"].reset != pool or registers["MODE"].reset != int(MODE_4X100G):
        problems.append("register map: INGRESS_POOL or MODE reset is not the two-lane one")
    for reg in registers.values():
        if reg.reset is None or reg.access == "WO":
            continue
        data, error = await env.apb.read(reg.addr)
        if error:
            problems.append(f"{reg.name} read answered with pslverr")
        elif data != reg.reset:
            problems.append(f"{reg.name} after reset reads 0x{data:x}, expected 0x{reg.reset:x}")
    if problems:
        raise ScoreboardError("two-lane register values:\n  " + "\n  ".join(problems))
    env.log.info("%d registers at their reset values, INGRESS_POOL %d", len(registers), pool)
