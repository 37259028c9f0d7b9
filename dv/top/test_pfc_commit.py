"""PFC_QUANTA and PFC_REFRESH changed by a commit while priorities are in XOFF: the frame at
the commit, the refresh after it, and a link partner that stays paused throughout."""
import random

import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.hooks import CycleHooks, DirectApb
from ltm_env.params import MAX_PKT_BYTES, NUM_PORTS, Mode, group_of
from ltm_env.pfc import SEND_LAG, quantum_cycles
from ltm_env.thresholds import bring_up, fail_if, hold_classes
from ltm_env.traffic import PacketFactory

MODE = Mode.M8X25G
PRI = 2
PAUSED_PORTS = (1, 3, 6)
# Port 4 has the priority lossless too, but never reaches XOFF
QUIET_LOSSLESS_PORT = 4
# Cycles from pfc_send to the partner's reaction
PARTNER_DELAY = 40
# The frame of a commit comes exactly this many cycles after the COMMIT access cycle
COMMIT_FRAME_CYCLES = 2
START_QUANTA = 100
START_REFRESH = 300
MAX_PROBLEMS = 40


class FrameChecker:
    """Every pfc_send pulse against the frames the interface predicts, and the partner's
    pause of every priority in XOFF, cycle by cycle.

    A port in XOFF sends at its refresh time, or exactly two cycles after a commit that
    changed its PFC_QUANTA or PFC_REFRESH, and a port whose vector is zero sends nothing.
    """

    def __init__(self, env):
        self.env = env
        self.config = env.model.config
        self.problems = []
        self.xoff = 0
        self.last_pulse = [None] * NUM_PORTS
        self.commit_frame = [None] * NUM_PORTS
        self.vector_changed_at = [None] * NUM_PORTS
        self.resync = [False] * NUM_PORTS
        self.xoff_since = {}
        self.margin = None
        self.lapsed_since = {}
        self.lapses = []
        self.pulses = []
        env.link.listeners.append(self.sample)

    def problem(self, text):
        if len(self.problems) < MAX_PROBLEMS:
            self.problems.append(f"cycle {self.env.cycle}: {text}")

    def committed(self, access, changed_ports):
        for port in changed_ports:
            if self.vector(port):
                self.commit_frame[port] = access + COMMIT_FRAME_CYCLES

    def vector(self, port):
        return (self.xoff >> (8 * port)) & 0xFF

    def expected_at(self, port):
        if self.commit_frame[port] is not None:
            return self.commit_frame[port]
        if self.last_pulse[port] is None or not self.vector(port):
            return None
        return self.last_pulse[port] + self.config.pfc_refresh[port]

    def sample(self, cycle, xoff, send, quanta):
        changed = xoff ^ self.xoff
        self.xoff = xoff
        for bit in range(64):
            if (xoff >> bit) & 1:
                self.xoff_since.setdefault(bit, cycle)
            else:
                self.xoff_since.pop(bit, None)
        for port in range(NUM_PORTS):
            pulsed = (send >> port) & 1
            vector_changed = (changed >> (8 * port)) & 0xFF
            due = self.expected_at(port)
            if pulsed:
                frame_quanta = (quanta >> (16 * port)) & 0xFFFF
                self.pulses.append((cycle, port, self.vector(port), frame_quanta))
                if frame_quanta != self.config.pfc_quanta[port]:
                    self.problem(f"port {port} frame with quanta {frame_quanta}, PFC_QUANTA is "
                                 f"{self.config.pfc_quanta[port]}")
                recent = self.vector_changed_at[port] is not None and cycle - self.vector_changed_at[port] <= SEND_LAG
                if not vector_changed and not recent and due != cycle and not self.resync[port]:
                    self.problem(f"port {port} frame with vector 0x{self.vector(port):02x}, expected "
                                 f"{'none' if due is None else f'one at cycle {due}'}")
                self.last_pulse[port] = cycle
                self.commit_frame[port] = None
                self.resync[port] = False
            elif due is not None and cycle > due and not self.resync[port]:
                # After a missing frame the port's next frame sets the schedule again
                self.problem(f"port {port} sent no frame at cycle {due} with vector 0x{self.vector(port):02x}")
                self.resync[port] = True
            if vector_changed:
                self.vector_changed_at[port] = cycle
        self._check_partner(cycle)

    def _check_partner(self, cycle):
        """A priority in XOFF since its frame reached the partner must be paused there."""
        link = self.env.link
        for bit, since in self.xoff_since.items():
            if cycle < since + SEND_LAG + PARTNER_DELAY + 1:
                continue
            left = link.paused_until[bit] - cycle
            self.margin = left if self.margin is None else min(self.margin, left)
            if left <= 0:
                self.lapsed_since.setdefault(bit, cycle)
            elif bit in self.lapsed_since:
                self._lapse(bit, self.lapsed_since.pop(bit), cycle)

    def _lapse(self, bit, start, end):
        self.lapses.append((bit, start, end))
        self.problem(f"the partner's pause of port {bit // 8} priority {bit % 8} ran out from cycle {start} to "
                     f"{end} ({end - start} cycles) while the priority was in XOFF")

    def finish(self):
        for bit, start in list(self.lapsed_since.items()):
            self._lapse(bit, start, self.env.cycle)
        self.lapsed_since.clear()

    def take_margin(self):
        margin, self.margin = self.margin, None
        return margin


class Phases:
    def __init__(self, env, admission, checker):
        self.env = env
        self.admission = admission
        self.checker = checker
        self.hooks = CycleHooks(env)
        self.figures = []

    async def commit(self, writes):
        """Shadow writes in the given order, then a COMMIT at a known access cycle. Returns
        the access cycle."""
        for addr, value in writes:
            await self.admission.write(addr, value)
        direct = DirectApb(self.env, self.hooks)
        model = self.admission.model
        config = model.config

        # The model and the checker take the commit in its access cycle, ahead of its frame
        def committed(cycle):
            if direct.result is None:
                return False
            before = [(config.pfc_quanta[port], config.pfc_refresh[port]) for port in range(NUM_PORTS)]
            model.commit()
            self.checker.committed(cycle, [port for port in range(NUM_PORTS)
                                           if (config.pfc_quanta[port], config.pfc_refresh[port]) != before[port]])
            return True

        direct.start(regs.COMMIT, 1)
        self.hooks.samplers.append(committed)
        await self.env.wait_until(lambda: direct.result is not None, 32, "commit")
        return direct.result["end"] - 1

    async def run(self, name, writes, observe, offset):
        """A commit placed offset cycles after port 1's last frame, then observe cycles."""
        env = self.env
        checker = self.checker
        await env.wait_until(lambda: env.cycle - checker.last_pulse[PAUSED_PORTS[0]] >= offset,
                             20_000, f"{name}: {offset} cycles after a frame of port {PAUSED_PORTS[0]}")
        checker.take_margin()
        access = await self.commit(writes)
        await env.cycles(observe)
        frames = [(cycle - access, port, quanta) for cycle, port, _, quanta in checker.pulses
                  if access <= cycle <= access + observe]
        margin = checker.take_margin()
        self.figures.append(f"{name}: frames (cycles after the commit, port, quanta) {frames[:12]}"
                            f"{' ...' if len(frames) > 12 else ''}; least pause left at the partner {margin} cycles")
        return access


def pfc_writes(ports, quanta=None, refresh=None, refresh_first=True):
    quanta_writes = [] if quanta is None else [(regs.pfc_quanta(port), quanta) for port in ports]
    refresh_writes = [] if refresh is None else [(regs.pfc_refresh(port), refresh) for port in ports]
    return refresh_writes + quanta_writes if refresh_first else quanta_writes + refresh_writes


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def pause_kept_across_pfc_commits(dut):
    """8x25G, priority 2 of ports 1, 3 and 6 in XOFF with their packets held. Commits raise
    PFC_QUANTA and PFC_REFRESH together (both orders of the writes), lower them, change one
    port only, write back the live values and change only ports without XOFF. The partner
    acts on every frame and must stay paused."""
    env = LtmEnv(dut, seed=361, max_cycles=200_000)
    admission = await bring_up(env, MODE, hold=range(NUM_PORTS))
    env.link.follow_frames(PARTNER_DELAY, quantum_cycles(MODE))
    checker = FrameChecker(env)
    phases = Phases(env, admission, checker)
    factory = PacketFactory()
    all_ports = range(NUM_PORTS)
    every_port = list(all_ports)

    settings = [(regs.INGRESS_POOL, 2048)]
    settings += pfc_writes(every_port, START_QUANTA, START_REFRESH)
    for src_port in PAUSED_PORTS + (QUIET_LOSSLESS_PORT,):
        group = group_of(src_port, PRI)
        settings += [(regs.lossless(src_port), 1 << PRI), (regs.g_alpha(group), 0), (regs.g_headroom(group), 200)]
    await admission.apply(settings)

    # Each jumbo goes to headroom and puts its group in XOFF
    for src_port in PAUSED_PORTS:
        env.ingress.send(factory.packet(MAX_PKT_BYTES, port=(src_port + 1) % 8, tc=PRI, src_port=src_port, pri=PRI))
    await env.wait_until(env.ingress.idle, 500, "packets sent")
    await env.cycles(4 * START_REFRESH)

    quanta_cycles = quantum_cycles(MODE)
    rng = random.Random(361)
    # Both raised in one commit, refresh written first: the partner keeps 100 quanta (786
    # cycles) until the new frame, and the old refresh is 300
    await phases.run("quanta 100 to 400 and refresh 300 to 1500 in one commit, refresh written first",
                     pfc_writes(every_port, 400, 1_500), 3_400, rng.randint(150, 290))
    await phases.run("quanta 400 to 700 and refresh 1500 to 3000 in one commit, quanta written first",
                     pfc_writes(every_port, 700, 3_000, refresh_first=False), 6_400, rng.randint(1_000, 1_400))
    await phases.run("quanta of port 3 alone to 800",
                     pfc_writes([3], 800), 3_200, rng.randint(200, 2_000))
    await phases.run("the live values written back",
                     pfc_writes(every_port, 700, 3_000) + pfc_writes([3], 800), 3_200, rng.randint(200, 2_000))
    await phases.run("ports without XOFF only, quanta 900 and refresh 5000",
                     pfc_writes([port for port in all_ports if port not in PAUSED_PORTS], 900, 5_000),
                     3_200, rng.randint(200, 2_000))
    await phases.run("quanta to 60 and refresh to 250 in one commit",
                     pfc_writes(PAUSED_PORTS, 60, 250), 1_500, rng.randint(200, 2_000))
    env.log.info("PFC commits with priority %d of ports %s in XOFF, partner delay %d cycles, one quantum %.2f "
                 "cycles:\n  %s", PRI, PAUSED_PORTS, PARTNER_DELAY, quanta_cycles, "\n  ".join(phases.figures))

    checker.finish()
    env.log.info("%d lapses of the partner's pause", len(checker.lapses))
    hold_classes(env, all_ports, on=False)
    await admission.quiet(queues="all", groups="all")
    fail_if(checker.problems, "PFC frames at commits")
