"""Reset of the block alone in mid-traffic, from a random start state (DR-8)."""
import random

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb, start_hold_monitor
from ltm_env.model import STATUS_BIT
from ltm_env.params import MAX_PKT_BYTES, Mode
from ltm_env.pins import read
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory

EARLY_STATUS = (1 << STATUS_BIT["REL_EARLY"]) | (1 << STATUS_BIT["CREDIT_EARLY"])
# Cycles after init_done in which the first pointer and the first beat must have moved
FIRST_MOVE_LIMIT = 16


def random_packets(rng, ports, count, factory=None):
    factory = factory or PacketFactory()
    for _ in range(count):
        pick = rng.random()
        length = rng.randint(1, 256) if pick < 0.4 else rng.randint(257, MAX_PKT_BYTES)
        yield factory.packet(length, port=rng.randrange(ports), tc=rng.randrange(8),
                             src_port=rng.randrange(8), pri=rng.randrange(8),
                             discard=int(rng.random() < 0.05))


def outside_addresses(env):
    """(cell, tag) of every address the egress side holds, and the pointers ingress holds."""
    egress = [(cell, tag) for port in env.egress.ports for cell, tag, _, _ in port.fifo]
    egress += [(cell, tag) for _, _, cell, tag in env.egress.releases]
    ingress = list(env.ingress.held)
    if env.ingress.current is not None:
        ingress.append(env.ingress.current[1])
    return egress, ingress


def since(cycle, start):
    return "never" if cycle is None else str(int(cycle - start))


class ResetPulses:
    """Accesses on every input port from the first cycle after reset to the first cycle
    after init_done, with the model told what the block must ignore and count.

    While rst_n is low: alloc_ready, enq_valid, every egr_credit and rel_valid are high.
    First cycle after reset: the same, and an APB write of INT_ENABLE.
    Through the sweep: a returned pre-reset address in every cycle, random credits and
    alloc_ready. The beat is withdrawn after the first cycle, because the ingress side holds
    no pointer it could enqueue once the block has taken it.
    First cycle with init_done high: a credit on every port (nothing is outstanding, so it
    is ignored and sets CREDIT_OVER) and an APB read of STATUS. A release or a beat would
    need an address the block has handed out, and none is handed out before this cycle.
    """

    def __init__(self, env, hooks, egress_cells, ingress_cells, rng, int_enable):
        self.env = env
        self.hooks = hooks
        self.apb = DirectApb(env, hooks)
        self.egress_cells = egress_cells or [(0, 0)]
        self.beat_cell = ingress_cells[0] if ingress_cells else self.egress_cells[0][0]
        self.rng = rng
        self.int_enable = int_enable
        self.releases = 0
        self.credits = 0
        self.sweep_cycles = 0
        self.first_cycle = None
        self.init_cycle = None
        self.reset_apb = None
        self.init_apb = None
        self.alloc_cycle = None
        self.beat_cycle = None

    def during_reset(self):
        """Called by the environment's reset, after the agents have let go of the pins."""
        self.allocs = self.env.ingress.stats.allocs
        self.beats = self.env.ingress.stats.beats
        self._beat()
        self.env.ingress.alloc_ready.set(1)
        self._credit(0xFF, count=False)
        self._release(0, count=False)
        self.hooks.drivers.append(self.drive)
        self.hooks.samplers.append(self.sample)

    def _beat(self):
        fields = self.env.ingress.fields
        for name, value in (("cell", self.beat_cell), ("sop", 1), ("eop", 1), ("length", 64),
                            ("port_mask", 1), ("tc", 0), ("discard", 0)):
            fields[name].set(value)
        self.env.ingress.enq_valid.set(1)

    def _credit(self, mask, count=True):
        self.env.egress.credit.set(mask)
        if count:
            self.credits += bin(mask).count("1")

    def _release(self, index, count=True):
        cell, tag = self.egress_cells[index % len(self.egress_cells)]
        egress = self.env.egress
        egress.rel_valid.set(1)
        egress.rel_cell.set(cell)
        egress.rel_tag.set(tag)
        if count:
            self.releases += 1

    def drive(self, cycle):
        env = self.env
        if not read(env.dut.init_done):
            if self.first_cycle is None:
                self.first_cycle = cycle
                self._credit(0xFF)
                self.apb.start(regs.INT_ENABLE, self.int_enable, cycle=cycle)
                self._beat()
            else:
                self._credit(self.rng.getrandbits(8) if self.rng.random() < 0.4 else 0)
            self._release(self.sweep_cycles)
            env.ingress.alloc_ready.set(1)
            self.sweep_cycles += 1
            return False
        # First cycle with init_done high
        self.init_cycle = cycle
        self._credit(0xFF, count=False)
        env.model.set_status("CREDIT_OVER")
        env.model.before_init(self.releases, self.credits)
        self.apb.start(regs.STATUS, cycle=cycle)
        return True

    def sample(self, cycle):
        result = self.apb.result
        if result is not None and self.reset_apb is None:
            self.reset_apb = result
        if result is not None and self.init_cycle is not None and result["setup"] == self.init_cycle:
            self.init_apb = result
        stats = self.env.ingress.stats
        if self.alloc_cycle is None and stats.allocs != self.allocs:
            self.alloc_cycle = cycle
        if self.beat_cycle is None and stats.beats != self.beats:
            self.beat_cycle = cycle
        return self.init_cycle is not None and cycle > self.init_cycle + FIRST_MOVE_LIMIT

    def stop(self):
        """Take the pulses off the ports, for a reset before this one's sweep ends."""
        for hooks, method in ((self.hooks.drivers, self.drive), (self.hooks.samplers, self.sample)):
            if method in hooks:
                hooks.remove(method)

    def check(self):
        problems = []
        if self.first_cycle != self.env.reset_release_cycle - 1:
            problems.append(f"first access in cycle {self.first_cycle}, rst_n rose for cycle "
                            f"{self.env.reset_release_cycle - 1}")
        for name, result, error in (("INT_ENABLE write in the first cycle after reset", self.reset_apb, 0),
                                    ("STATUS read in the first cycle after init_done", self.init_apb, 0)):
            if result is None:
                problems.append(f"{name}: no answer")
                continue
            if result["error"] != error or result["wait_states"]:
                problems.append(f"{name}: pslverr {result['error']}, {result['wait_states']} wait states")
        if self.env.ingress.alloc_enabled and self.alloc_cycle is None:
            problems.append(f"no pointer taken within {FIRST_MOVE_LIMIT} cycles of init_done")
        if self.init_apb is not None and self.init_apb["data"] != regs.STATUS_INIT_DONE:
            problems.append(f"STATUS read in the first cycle after init_done gave "
                            f"0x{self.init_apb['data']:x}, expected INIT_DONE set and the pool not empty")
        return problems


async def reset_with_pulses(env, hooks, rng, int_enable, what, after_release=None):
    """Reset now, access every port from the first cycle after it, wait for init_done."""
    egress_cells, ingress_cells = outside_addresses(env)
    pulses = ResetPulses(env, hooks, egress_cells, ingress_cells, rng, int_enable)
    dut = env.dut
    monitors = []

    def during_reset():
        pulses.during_reset()
        monitors.append(start_hold_monitor(env, lambda: read(dut.init_done), what))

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


async def take_every_pointer(env):
    """With nothing in flight the pool must hand out every cell exactly once."""
    ingress = env.ingress
    ingress.max_hold = env.num_cells + 1
    await env.wait_until(lambda: len(ingress.held) >= env.num_cells, env.num_cells + 512,
                         "every pointer handed out")
    await env.cycles(64)
    held = sorted(ingress.held)
    if held != list(range(env.num_cells)):
        missing = sorted(set(range(env.num_cells)) - set(held))[:8]
        raise ScoreboardError(f"pool handed out {len(held)} pointers, missing for example {missing}")
    env.model.set_status("POOL_EXHAUSTED")
    status = await env.apb.read_ok(regs.STATUS)
    free = await env.apb.read_ok(regs.FREE_CELLS)
    if status != regs.STATUS_INIT_DONE | regs.STATUS_POOL_EMPTY or free != 0:
        raise ScoreboardError(f"every pointer held outside: STATUS 0x{status:x}, FREE_CELLS {free}, "
                              f"expected 0x3 and 0")
    env.log.info("the pool handed out all %d cells once each", env.num_cells)


async def run_traffic(env, rng, mode, count, drain=True):
    ports = {Mode.M2X100G: 2, Mode.M4X50G: 4, Mode.M8X25G: 8}[mode]
    env.ingress.source = random_packets(rng, ports, count)
    await env.quiet(drain=drain, limit=60_000, queues="all", groups="all")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def reset_in_mid_traffic(dut):
    """From a random start state: reset while a packet is half enqueued and another half
    sent, access every port at the reset and init_done boundaries, then every pointer is
    handed out once and traffic runs clean."""
    env = LtmEnv(dut, seed=61, max_cycles=260_000)
    hooks = CycleHooks(env)
    rng = random.Random(61)
    await env.start()

    # First reset, from the random start state
    await reset_with_pulses(env, hooks, rng, EARLY_STATUS, "reset from the random start state")
    await env.quiet(queues=[], groups="all")
    await env.apb.write_ok(regs.INT_STATUS, regs.INT_STATUS_MASK)
    env.model.clear_status(regs.INT_STATUS_MASK)

    # Traffic until a packet is half enqueued and another half sent
    await env.bring_up(Mode.M2X100G)
    env.egress.set_mode("line", [0])
    env.egress.set_mode("rate", [1], rate=0.3, stall_prob=0.01, stall_cycles=(20, 200))
    env.egress.release_delay = (1, 40)
    env.ingress.gap_prob = 0.1
    env.ingress.source = random_packets(rng, 2, 10_000)
    await env.cycles(3_000)
    model = env.model
    await env.wait_until(lambda: (model.open is not None and model.open.packet is not None
                                  and model.open.beats >= 2
                                  and any(p is not None and p.emitted for p in model.in_progress)),
                         20_000, "a packet half enqueued while another is half sent")

    # Reset in mid-traffic; the first packets after it go to ports that are still down
    def first_packets():
        env.ingress.source = random_packets(rng, 2, 20)

    pulses = await reset_with_pulses(env, hooks, rng, EARLY_STATUS | (1 << STATUS_BIT["CREDIT_OVER"]),
                                     "reset in mid-traffic", after_release=first_packets)
    if pulses.beat_cycle is None:
        raise ScoreboardError(f"no beat accepted within {FIRST_MOVE_LIMIT} cycles of init_done")
    await env.quiet(queues="all", groups="all")

    # Nothing returned before init_done entered the free list
    await take_every_pointer(env)

    # Traffic after init runs clean, starting with the pool empty
    env.ingress.max_hold = 32
    await env.bring_up(Mode.M2X100G)
    env.egress.set_mode("fast")
    first_beat = env.ingress.stats.beats
    env.ingress.source = random_packets(rng, 2, 10_000)
    await env.wait_until(lambda: len(env.ingress.held) <= 32, 40_000, "pointers given back")
    if env.ingress.stats.beats == first_beat:
        raise ScoreboardError("no beat accepted after init_done")
    env.ingress.source = None
    await env.quiet(queues="all", groups="all")
    env.log.info("traffic after the reset: %d beats, %d cells emitted", env.ingress.stats.beats,
                 env.egress.emitted)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def reset_in_sweep_and_with_pool_empty(dut):
    """A reset inside the sweep restarts it, and a reset while the ingress side holds every
    pointer gives them all back to the pool."""
    env = LtmEnv(dut, seed=62, max_cycles=200_000)
    hooks = CycleHooks(env)
    rng = random.Random(62)
    await env.start()
    await env.reset()
    await env.wait_init()

    # Reset again part way into the sweep
    egress_cells = [(rng.randrange(env.num_cells), rng.getrandbits(11)) for _ in range(64)]
    pulses = ResetPulses(env, hooks, egress_cells, [], rng, EARLY_STATUS)
    await env.reset(first_cycle=pulses.during_reset)
    await env.cycles(rng.randint(1_000, 6_000))
    pulses.stop()
    await reset_with_pulses(env, hooks, rng, EARLY_STATUS, "reset inside the sweep")
    await env.quiet(queues=[], groups="all")
    await env.apb.write_ok(regs.INT_STATUS, regs.INT_STATUS_MASK)
    env.model.clear_status(regs.INT_STATUS_MASK)

    # Reset while every pointer is held outside, with a packet half enqueued
    await take_every_pointer(env)
    await env.bring_up(Mode.M4X50G)
    env.egress.set_mode("hold")
    factory = PacketFactory()
    env.ingress.send(factory.packet(9216, port=2, tc=4, src_port=1, pri=1)[:20])
    await env.wait_until(env.ingress.idle, 200, "half a packet enqueued")
    env.ingress.max_hold = 32
    env.ingress.alloc_enabled = False
    await reset_with_pulses(env, hooks, rng, 0, "reset with the pool empty")
    free = await env.apb.read_ok(regs.FREE_CELLS)
    env.ingress.alloc_enabled = True
    if free != env.num_cells:
        raise ScoreboardError(f"FREE_CELLS {free} after reset, expected {env.num_cells}")
    await env.bring_up(Mode.M4X50G)
    env.egress.set_mode("fast")
    await run_traffic(env, rng, Mode.M4X50G, 300)
