"""Pause-storm watchdog: a lossless class held by rx_pause with packets waiting is declared
in storm, flushed and dropped at admission until its pause has been clear long enough."""
import cocotb

from ltm_env import regs
from ltm_env.counters import Q_DROP_BYTES, Q_DROP_STORM, Q_ENQ_PKTS, DirectReads, QueueCounters, wd_bit
from ltm_env.egress import FRAME_OVERHEAD_BYTES
from ltm_env.env import LtmEnv
from ltm_env.maintenance import FreedEarly, free_queue, poll
from ltm_env.multicast import Multicast
from ltm_env.params import Mode, cells_of_len, group_of, line_rate_bytes_per_cycle, queue_of
from ltm_env.pins import read
from ltm_env.regs import (CNT_WD_DROP, INT_STORM, WD_MAX, WD_RESTORE, WD_STATUS_HI, WD_STATUS_LO,
                          WD_TIMEOUT)
from ltm_env.sched_model import AgedHeads, AgingBounds
from ltm_env.scoreboard import ScoreboardError
from ltm_env.sources import PacedSource
from ltm_env.thresholds import bring_up
from ltm_env.traffic import PacketFactory

# The timer sees a paused queue's first packet from its append, four cycles after its last
# beat is accepted. From there the storm's irq must come within WD_TIMEOUT plus our bound
# WD_LATENCY, because the register map times a storm only from rx_pause.
APPEND_CYCLES = 4
WD_LATENCY = 16
# irq follows the STORM status bit of a storm entered in cycle t from t + 1 to t + 4
IRQ_AFTER_STORM = (1, 4)
# The lossy class must keep this part of its rate during the storm and its flush
RATE_KEPT = 0.98
LOSSY_LOAD = 0.9


def fail_if(problems, what):
    if problems:
        raise ScoreboardError(f"{what}:\n  " + "\n  ".join(problems))


async def closing_checks(env, admission, counters, problems):
    """The drained quiet point and every counter, their findings added to the others."""
    try:
        await admission.quiet(queues="all", groups="all")
    except ScoreboardError as error:
        problems.append(str(error))
    problems += counters.cross_check()
    await counters.check(problems)


class PinLog:
    """Cycles in which irq rose and in which rx_pause changed, and emitted cells per queue."""

    def __init__(self, env, hooks):
        self.env = env
        self.irq_rises = []
        self.irq = 0
        self.pause_changes = []
        self.pause = env.link.level
        self.cells = {}
        hooks.samplers.append(self._sample)
        on_emit = env.scoreboard.on_emit

        def counted(cycle, port, cell, sop, eop, length, tc, ce, tag):
            queue = queue_of(port, tc)
            self.cells[queue] = self.cells.get(queue, 0) + 1
            return on_emit(cycle, port, cell, sop, eop, length, tc, ce, tag)

        env.scoreboard.on_emit = counted

    def _sample(self, cycle):
        irq = read(self.env.dut.irq)
        if irq and not self.irq:
            self.irq_rises.append(cycle)
        self.irq = irq
        if self.env.link.level != self.pause:
            self.pause = self.env.link.level
            self.pause_changes.append((cycle, self.pause))
        return False

    def rises_after(self, cycle):
        return [rise for rise in self.irq_rises if rise > cycle]

    def last_clear(self, bit):
        """Last cycle in which a pause bit was driven low."""
        return max(cycle for cycle, level in self.pause_changes if not (level >> bit) & 1)


async def clear_pause(env, pins, port, tc):
    """Drops a pause bit in a planned cycle a few cycles ahead and returns that cycle."""
    due = env.cycle + 8
    env.link.pause(port, tc, False, due)
    await env.wait_until(lambda: not (pins.pause >> wd_bit(port, tc)) & 1, 32, "pause cleared")
    cleared = pins.last_clear(wd_bit(port, tc))
    if cleared != due:
        raise ScoreboardError(f"pause planned to clear in cycle {due} cleared in {cleared}")
    return cleared


async def wd_status(env):
    return await env.apb.read_ok(WD_STATUS_LO) | (await env.apb.read_ok(WD_STATUS_HI) << 32)


async def set_watchdog(env, admission, counters, timeout, restore):
    await counters.wd_write(WD_TIMEOUT, timeout)
    await counters.wd_write(WD_RESTORE, restore)
    await admission.commit()


async def enable_storm_irq(env):
    await env.apb.write_ok(regs.INT_ENABLE, INT_STORM)
    env.int_enable = INT_STORM


def lossy_rate(mode, length):
    """Cells per cycle of one port at LOSSY_LOAD of its line rate."""
    return LOSSY_LOAD * line_rate_bytes_per_cycle(mode) / (length + FRAME_OVERHEAD_BYTES) * cells_of_len(length)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def storm_beside_lossy_line_rate(dut):
    """A pause storm on one lossless class of port 0 alongside lossy traffic at 90% of
    line rate on the same port. The watchdog fires within WD_TIMEOUT plus WD_LATENCY,
    flushes and counts the queue, drops and counts arrivals instead of taking headroom,
    and the class recovers once its pause has been clear for WD_RESTORE cycles in a row.
    The lossy class keeps its rate and the other lossless class of the port drops nothing."""
    mode = Mode.M2X100G
    env = LtmEnv(dut, seed=351, max_cycles=150_000)
    admission = await bring_up(env, mode)
    reads = DirectReads(env)
    pins = PinLog(env, reads.hooks)
    counters = QueueCounters(env)
    freed = FreedEarly(env)
    factory = PacketFactory()
    port, storm_tc, lossy_tc, other_tc = 0, 3, 1, 5
    storm_queue = queue_of(port, storm_tc)
    lossy_queue = queue_of(port, lossy_tc)
    storm_group = group_of(0, storm_tc)
    timeout, restore = 3_000, 600

    # The storm group passes seven shared cells and then takes headroom; the lossy class
    # is reserved, so it moves no pool
    await admission.apply([(regs.lossless(port), (1 << storm_tc) | (1 << other_tc)), (regs.INGRESS_POOL, 1000),
                           (regs.g_alpha(storm_group), 0), (regs.g_headroom(storm_group), 200),
                           (regs.q_min(lossy_queue), 300)])
    await set_watchdog(env, admission, counters, timeout, restore)
    await enable_storm_irq(env)
    env.egress.set_mode("line", [0])
    env.egress.set_mode("fast", [1])

    source = PacedSource(env, seed=351, factory=factory)
    source.add(port, lossy_tc, rate=lossy_rate(mode, 1500), cap=60, lengths=(1500, 1500), src_port=1, pri=1)
    source.add(port, other_tc, rate=0.01, cap=30, lengths=(64, 512), src_port=0, pri=other_tc)
    source.add(1, 2, rate=0.05, cap=60, lengths=(64, 3000), src_port=2, pri=0)
    env.ingress.source = source
    await env.cycles(1_000)

    async def lossy_window(cycles):
        start_cycle, start_cells = env.cycle, pins.cells.get(lossy_queue, 0)
        await env.cycles(cycles)
        return (pins.cells.get(lossy_queue, 0) - start_cells) / (env.cycle - start_cycle)

    before = await lossy_window(3_000)

    # Pause the class, then fill its queue
    env.link.pause(port, storm_tc, True, env.cycle)
    await env.cycles(8)
    freed.queues.add(storm_queue)
    first = factory.serial + 1
    for _ in range(10):
        env.ingress.send(factory.packet(1500, port=port, tc=storm_tc, src_port=0, pri=storm_tc))
    await env.wait_until(lambda: first in env.ingress.last_beat_cycle, 500, "first storm packet sent")
    held_from = env.ingress.last_beat_cycle[first] + APPEND_CYCLES
    problems = []

    # Not before the timeout
    early = await reads.transfer_at(WD_STATUS_LO, held_from + timeout - 64)
    if (early["data"] >> wd_bit(port, storm_tc)) & 1:
        problems.append(f"WD_STATUS bit set {early['setup'] - held_from} cycles after the queue held a "
                        f"paused packet, before WD_TIMEOUT {timeout}")
    await env.wait_until(lambda: pins.rises_after(held_from), timeout + 400, "irq from the storm")
    fired = pins.rises_after(held_from)[0]
    counters.storm_begins(storm_queue)
    start_cycle, start_cells = env.cycle, pins.cells.get(lossy_queue, 0)
    env.log.info("storm irq %d cycles after the queue held a paused packet", fired - held_from)
    if not held_from + timeout - 1 <= fired <= held_from + timeout + WD_LATENCY:
        problems.append(f"irq rose {fired - held_from} cycles after the queue held a paused packet, "
                        f"expected {timeout} to {timeout + WD_LATENCY}")
    status = await wd_status(env)
    if status != 1 << wd_bit(port, storm_tc):
        problems.append(f"WD_STATUS 0x{status:016x} in the storm, expected bit {wd_bit(port, storm_tc)} alone")
    int_status = await env.apb.read_ok(regs.INT_STATUS)
    if not int_status & INT_STORM:
        problems.append(f"INT_STATUS 0x{int_status:04x} without STORM in the storm")

    # The queue is flushed while arrivals to it are dropped
    for _ in range(8):
        env.ingress.send(factory.packet(1500, port=port, tc=storm_tc, src_port=0, pri=storm_tc))
    await poll(env, lambda: env.apb.read_ok(regs.queue_stats(storm_queue)[0]), lambda packets: packets == 0,
               5_000, f"queue {storm_queue} flushed by the watchdog")
    await env.cycles(2_000)
    during = (pins.cells.get(lossy_queue, 0) - start_cells) / (env.cycle - start_cycle)
    free_queue(env.model, storm_queue)
    freed.queues.discard(storm_queue)
    headroom = (await env.apb.read_stats_group(storm_group))[2]
    if headroom:
        problems.append(f"group {storm_group} holds {headroom} headroom cells in the storm, expected none")

    # Restore once the pause has been clear for WD_RESTORE cycles in a row: a short pause
    # halfway restarts the count
    env.link.pause(port, storm_tc, False, env.cycle)
    await env.cycles(restore // 2)
    env.link.pause(port, storm_tc, True, env.cycle)
    await env.cycles(10)
    cleared = await clear_pause(env, pins, port, storm_tc)
    still = await reads.transfer_at(WD_STATUS_LO, cleared + restore - 3)
    if not (still["data"] >> wd_bit(port, storm_tc)) & 1:
        problems.append(f"WD_STATUS clear {still['setup'] - cleared} cycles after the pause cleared, "
                        f"before WD_RESTORE {restore}")
    back = await reads.transfer_at(WD_STATUS_LO, cleared + restore + 1)
    if (back["data"] >> wd_bit(port, storm_tc)) & 1:
        problems.append(f"WD_STATUS still set {back['setup'] - cleared} cycles after the pause cleared, "
                        f"WD_RESTORE {restore}")
    counters.storm_ends(storm_queue)
    for _ in range(5):
        env.ingress.send(factory.packet(700, port=port, tc=storm_tc, src_port=0, pri=storm_tc))
    await env.cycles(500)

    source.stopped = True
    await closing_checks(env, admission, counters, problems)
    if counters.wd_drops != 8:
        problems.append(f"model: {counters.wd_drops} watchdog drops, the case sends 8")
    # The ten paused packets are drained by the storm and the eight sent in it are dropped
    for index, value in ((Q_ENQ_PKTS, 15), (Q_DROP_STORM, 18), (Q_DROP_BYTES, 18 * 1500)):
        seen = await counters.read(storm_queue, index)
        if seen != value:
            problems.append(f"{regs.QUEUE_COUNTER_NAMES[index]}{storm_queue} is {seen}, the case gives {value}")
    offered = lossy_rate(mode, 1500)
    if before < RATE_KEPT * offered:
        problems.append(f"lossy queue {lossy_queue} ran at {before:.4f} cells per cycle before the storm, "
                        f"below its offer {offered:.4f}")
    if during < RATE_KEPT * before:
        problems.append(f"lossy queue {lossy_queue} fell from {before:.4f} to {during:.4f} cells per cycle "
                        f"in the storm and its flush")
    env.log.info("lossy queue %d: %.4f cells per cycle before the storm, %.4f in it (offer %.4f); storm "
                 "irq %d cycles after the queue held a paused packet", lossy_queue, before, during, offered,
                 fired - held_from)
    fail_if(problems, "pause storm")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def pop_restarts_timer(dut):
    """Aging pops the head of a paused lossless queue about every 40 cycles while new
    packets keep it from emptying, so the timer restarts and no storm comes in several
    timeouts. With aging turned off the same queue goes into storm."""
    mode = Mode.M2X100G
    env = LtmEnv(dut, seed=352, max_cycles=120_000)
    admission = await bring_up(env, mode)
    reads = DirectReads(env)
    pins = PinLog(env, reads.hooks)
    counters = QueueCounters(env)
    tick, limit = 64, 2
    aged = AgedHeads(env, AgingBounds(tick, {4: limit}))
    counters.count_aging(aged)
    freed = FreedEarly(env)
    factory = PacketFactory()
    port, tc = 0, 4
    queue = queue_of(port, tc)
    timeout = 1_500
    await admission.apply([(regs.lossless(port), 1 << tc), (regs.AGE_TICK, tick), (regs.age_limit(tc), limit)])
    await set_watchdog(env, admission, counters, timeout, 0)
    await enable_storm_irq(env)

    env.link.pause(port, tc, True, env.cycle)
    await env.cycles(8)
    start = env.cycle
    problems = []
    while env.cycle < start + 4 * timeout:
        env.ingress.send(factory.packet(256, port=port, tc=tc, src_port=3, pri=1))
        await env.cycles(40)
        if pins.rises_after(start):
            problems.append(f"irq rose {pins.rises_after(start)[0] - start} cycles into the paused run "
                            f"while aging popped the queue")
            break
    status = await wd_status(env)
    if status:
        problems.append(f"WD_STATUS 0x{status:016x} while aging pops the paused queue")
    removed = len(aged.removed)
    packets = await env.apb.read_ok(regs.queue_stats(queue)[0])
    if not packets:
        problems.append(f"queue {queue} emptied, so the run does not show a pop restarting the timer")

    # Without pops the queue goes into storm
    await admission.apply([(regs.age_limit(tc), 0)])
    stopped = env.cycle
    await env.cycles(tick * (limit + 2) + 600)
    await aged.settle([queue])
    freed.queues.add(queue)
    await env.wait_until(lambda: pins.rises_after(stopped), timeout + 1_200, "irq from the storm without pops")
    counters.storm_begins(queue)
    await poll(env, lambda: env.apb.read_ok(regs.queue_stats(queue)[0]), lambda count: count == 0,
               5_000, f"queue {queue} flushed by the watchdog")
    await env.cycles(200)
    free_queue(env.model, queue)
    env.link.pause(port, tc, False, env.cycle)
    await env.cycles(16)
    counters.storm_ends(queue)
    await closing_checks(env, admission, counters, problems)
    env.log.info("%d packets aged in the paused run, storm %d cycles after aging stopped", removed,
                 pins.rises_after(stopped)[0] - stopped)
    problems += aged.problems
    fail_if(problems, "pops restart the timer")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def off_shadowed_and_lossless_only(dut):
    """The watchdog registers and their rules; timeout 0 is off; a setting acts only once
    committed; a lossy class is never watched; restore 0 ends a storm after one cycle
    without pause. The classes are on port 5, in WD_STATUS_HI."""
    env = LtmEnv(dut, seed=353, max_cycles=120_000)
    admission = await bring_up(env, Mode.M8X25G)
    reads = DirectReads(env)
    pins = PinLog(env, reads.hooks)
    counters = QueueCounters(env)
    freed = FreedEarly(env)
    apb = env.apb
    problems = []

    # Registers
    for addr, name in ((WD_TIMEOUT, "WD_TIMEOUT"), (WD_STATUS_LO, "WD_STATUS_LO"), (WD_STATUS_HI, "WD_STATUS_HI"),
                       (WD_RESTORE, "WD_RESTORE"), (regs.counter(CNT_WD_DROP), "CNT_WD_DROP")):
        value, error = await apb.read(addr)
        if error or value:
            problems.append(f"{name} after reset: 0x{value:x} pslverr {error}, expected 0")
    for addr in (WD_STATUS_LO, WD_STATUS_HI, regs.counter(CNT_WD_DROP)):
        if not await apb.write(addr, 1):
            problems.append(f"write to read-only 0x{addr:04x} without pslverr")
    for addr in (0x1810, 0x1900, 0x1FFC, 0x1802):
        _, error = await apb.read(addr)
        if not error:
            problems.append(f"read of unmapped 0x{addr:04x} without pslverr")
    for addr in (WD_TIMEOUT, WD_RESTORE):
        for value in (WD_MAX + 1, 0x80000000):
            await counters.wd_write(addr, value)
        await counters.wd_write(addr, WD_MAX)
        seen = await apb.read_ok(addr)
        if seen != WD_MAX:
            problems.append(f"0x{addr:04x} reads 0x{seen:x} after a write of 0x{WD_MAX:x}")
    await counters.wd_write(WD_TIMEOUT, 0)
    await counters.wd_write(WD_RESTORE, 0)
    await admission.commit()
    await enable_storm_irq(env)

    # Timeout 0 is off
    # Port 5, so the storm shows in WD_STATUS_HI
    port, lossless_tc, lossy_tc = 5, 2, 6
    factory = PacketFactory()
    await admission.apply([(regs.lossless(port), 1 << lossless_tc)])
    for tc in (lossless_tc, lossy_tc):
        env.link.pause(port, tc, True, env.cycle)
    await env.cycles(8)
    for index in range(5):
        for tc in (lossless_tc, lossy_tc):
            env.ingress.send(factory.packet(300 * (index + 1), port=port, tc=tc, src_port=4, pri=index))
    start = env.cycle
    await env.cycles(4_000)

    # A timeout written but not committed does nothing
    timeout = 500
    await counters.wd_write(WD_TIMEOUT, timeout)
    await env.cycles(2 * timeout)
    if pins.rises_after(start):
        problems.append(f"irq rose {pins.rises_after(start)[0] - start} cycles into the paused run with the "
                        f"live WD_TIMEOUT at 0")
    status = await wd_status(env)
    if status:
        problems.append(f"WD_STATUS 0x{status:016x} with the live WD_TIMEOUT at 0")
    for tc in (lossless_tc, lossy_tc):
        packets = await apb.read_ok(regs.queue_stats(queue_of(port, tc))[0])
        if packets != 5:
            problems.append(f"queue {queue_of(port, tc)} holds {packets} packets, expected the 5 paused ones")

    # Committed: the lossless class goes into storm, the lossy one never
    freed.queues.add(queue_of(port, lossless_tc))
    await admission.commit()
    committed = env.cycle
    await env.wait_until(lambda: pins.rises_after(committed), timeout + 64, "irq after the commit")
    counters.storm_begins(queue_of(port, lossless_tc))
    fired = pins.rises_after(committed)[0]
    env.log.info("storm irq %d cycles after the commit that raised WD_TIMEOUT from 0 to %d", fired - committed,
                 timeout)
    if fired > committed + timeout + WD_LATENCY:
        problems.append(f"irq rose {fired - committed} cycles after the commit, WD_TIMEOUT {timeout}")
    await poll(env, lambda: apb.read_ok(regs.queue_stats(queue_of(port, lossless_tc))[0]),
               lambda count: count == 0, 5_000, "lossless queue flushed by the watchdog")
    await env.cycles(4 * timeout)
    status = await wd_status(env)
    if status != 1 << wd_bit(port, lossless_tc):
        problems.append(f"WD_STATUS 0x{status:016x}, expected bit {wd_bit(port, lossless_tc)} alone: "
                        f"the lossy class is not watched")
    packets = await apb.read_ok(regs.queue_stats(queue_of(port, lossy_tc))[0])
    if packets != 5:
        problems.append(f"lossy queue {queue_of(port, lossy_tc)} holds {packets} packets after "
                        f"{4 * timeout} cycles, expected its 5")
    free_queue(env.model, queue_of(port, lossless_tc))

    # Restore 0 ends the storm as soon as the pause clears
    cleared = await clear_pause(env, pins, port, lossless_tc)
    back = await reads.transfer_at(WD_STATUS_HI, cleared + 2)
    if (back["data"] >> (wd_bit(port, lossless_tc) - 32)) & 1:
        problems.append(f"WD_STATUS still set {back['setup'] - cleared} cycles after the pause cleared "
                        f"with WD_RESTORE 0")
    counters.storm_ends(queue_of(port, lossless_tc))
    env.link.pause(port, lossy_tc, False, env.cycle)
    await closing_checks(env, admission, counters, problems)
    fail_if(problems, "watchdog settings")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def storm_timing_and_ends(dut):
    """Port 1 is stalled, so its queue keeps packets that nothing pops. With rx_pause high
    from cycle t the WD_STATUS bit is set from t + WD_TIMEOUT + 1, read one cycle either
    side in two storms. The first storm ends as the class leaves LOSSLESS, the second two
    cycles after WD_TIMEOUT 0 is committed. A third starts right after a commit lowers the
    timeout below the running timer."""
    env = LtmEnv(dut, seed=354, max_cycles=150_000)
    admission = await bring_up(env, Mode.M2X100G)
    reads = DirectReads(env)
    pins = PinLog(env, reads.hooks)
    counters = QueueCounters(env)
    freed = FreedEarly(env)
    factory = PacketFactory()
    port, tc = 1, 3
    queue = queue_of(port, tc)
    bit = wd_bit(port, tc)
    timeout = 1_000
    await admission.apply([(regs.lossless(port), 1 << tc)])
    await set_watchdog(env, admission, counters, timeout, 200)
    await enable_storm_irq(env)
    # One credit: a cell at the egress side and the port's committed cells stop its picks
    await env.set_credit_depth(port, 1)
    env.egress.set_mode("hold", [port])
    freed.queues.add(queue)
    problems = []

    async def fill(count):
        for _ in range(count):
            env.ingress.send(factory.packet(600, port=port, tc=tc, src_port=6, pri=1))
        await env.wait_until(env.ingress.idle, 2_000, "packets sent")
        await env.cycles(200)
        env.model.sync_pops(queue, await env.apb.read_ok(regs.queue_stats(queue)[0]))
        if env.model.unpopped(queue) < 2:
            raise ScoreboardError(f"queue {queue} keeps {env.model.unpopped(queue)} packets on the stalled "
                                  f"port, the case needs two or more")

    async def storm(read_offset, expect_set):
        env.link.pause(port, tc, True, env.cycle)
        await env.wait_until(lambda: (pins.pause >> bit) & 1, 16, "pause raised")
        raised = max(cycle for cycle, level in pins.pause_changes if (level >> bit) & 1)
        seen = await reads.transfer_at(WD_STATUS_LO, raised + timeout + read_offset)
        if bool((seen["data"] >> bit) & 1) != expect_set:
            problems.append(f"WD_STATUS bit {bit} is {(seen['data'] >> bit) & 1} in cycle t + "
                            f"{seen['setup'] - raised} with rx_pause high from t, WD_TIMEOUT {timeout}")
        await env.wait_until(lambda: pins.rises_after(raised), timeout + 64, "irq from the storm")
        entered = raised + timeout + 1
        low, high = IRQ_AFTER_STORM
        rise = pins.rises_after(raised)[0]
        if not entered + low <= rise <= entered + high:
            problems.append(f"irq rose in cycle t + {rise - raised}, the storm is entered in t + "
                            f"{timeout + 1}")
        counters.storm_begins(queue)
        await poll(env, lambda: env.apb.read_ok(regs.queue_stats(queue)[0]), lambda packets: packets == 0,
                   5_000, f"queue {queue} flushed by the watchdog")
        await env.cycles(200)
        free_queue(env.model, queue, keep=sum(1 for packet in env.model.pending[queue] if packet.popped))

    # First storm, read one cycle before the bit is due, ended by LOSSLESS
    await fill(8)
    await storm(0, False)
    await admission.apply([(regs.lossless(port), 0)])
    status = await wd_status(env)
    if status:
        problems.append(f"WD_STATUS 0x{status:016x} after the class left LOSSLESS")
    counters.storm_ends(queue)
    await admission.apply([(regs.lossless(port), 1 << tc)])
    await env.apb.write_ok(regs.INT_STATUS, INT_STORM)
    env.model.clear_status(INT_STORM)

    # Second storm, read in the cycle the bit is due, ended by a timeout of 0
    env.link.pause(port, tc, False, env.cycle)
    await env.cycles(16)
    await fill(6)
    await storm(1, True)
    await counters.wd_write(WD_TIMEOUT, 0)
    commit = await reads.transfer(regs.COMMIT, 1)
    env.model.commit()
    access = commit["end"] - 1
    ended = await reads.transfer_at(WD_STATUS_LO, access + 3)
    if (ended["data"] >> bit) & 1:
        problems.append(f"WD_STATUS bit {bit} still set {ended['setup'] - access} cycles after the access "
                        f"cycle of a commit of WD_TIMEOUT 0")
    counters.storm_ends(queue)

    # Third storm: a timeout lowered below a running timer fires after the commit
    await counters.wd_write(WD_TIMEOUT, 3 * timeout)
    await admission.commit()
    await env.apb.write_ok(regs.INT_STATUS, INT_STORM)
    env.model.clear_status(INT_STORM)
    env.link.pause(port, tc, False, env.cycle)
    await env.cycles(16)
    await fill(6)
    env.link.pause(port, tc, True, env.cycle)
    await env.cycles(timeout)
    await counters.wd_write(WD_TIMEOUT, timeout // 2)
    commit = await reads.transfer(regs.COMMIT, 1)
    env.model.commit()
    access = commit["end"] - 1
    fired = await reads.transfer_at(WD_STATUS_LO, access + 3)
    if not (fired["data"] >> bit) & 1:
        problems.append(f"WD_STATUS bit {bit} clear {fired['setup'] - access} cycles after the access cycle "
                        f"of a commit that lowered WD_TIMEOUT to {timeout // 2} below a timer near {timeout}")
    await env.wait_until(lambda: pins.rises_after(access), 64, "irq from the lowered timeout")
    rise = pins.rises_after(access)[0]
    if rise > access + 2 + IRQ_AFTER_STORM[1]:
        problems.append(f"irq rose {rise - access} cycles after the access cycle of the commit")
    counters.storm_begins(queue)
    await poll(env, lambda: env.apb.read_ok(regs.queue_stats(queue)[0]), lambda packets: packets == 0,
               5_000, f"queue {queue} flushed by the watchdog")
    await env.cycles(200)
    free_queue(env.model, queue, keep=sum(1 for packet in env.model.pending[queue] if packet.popped))
    await clear_pause(env, pins, port, tc)
    await env.cycles(300)
    counters.storm_ends(queue)

    env.egress.set_mode("fast", [port])
    await closing_checks(env, admission, counters, problems)
    fail_if(problems, "storm timing")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def storm_port_leaves_multicast_mask(dut):
    """Multicast packets to a class of 4x50G whose queue on port 0 is in a pause storm: port
    0 leaves each mask before the threshold rules, the packet keeps its other replicas (one
    replica left stays a packet of its own), the storm queue counts a storm drop for each
    and CNT_WD_DROP counts each packet. A mask of the storm port alone is a watchdog drop."""
    env = LtmEnv(dut, seed=355, max_cycles=150_000)
    Multicast(env)
    admission = await bring_up(env, Mode.M4X50G)
    reads = DirectReads(env)
    pins = PinLog(env, reads.hooks)
    counters = QueueCounters(env)
    freed = FreedEarly(env)
    factory = PacketFactory()
    port, tc = 0, 3
    storm_queue = queue_of(port, tc)
    timeout, restore = 1_000, 200
    await admission.apply([(regs.lossless(port), 1 << tc)])
    await set_watchdog(env, admission, counters, timeout, restore)
    await enable_storm_irq(env)
    env.egress.set_mode("fast")
    problems = []

    # Storm on queue 3 of port 0
    env.link.pause(port, tc, True, env.cycle)
    await env.cycles(8)
    freed.queues.add(storm_queue)
    raised = env.cycle
    for _ in range(4):
        env.ingress.send(factory.packet(600, port=port, tc=tc, src_port=6, pri=1))
    await env.wait_until(lambda: pins.rises_after(raised), timeout + 400, "irq from the storm")
    counters.storm_begins(storm_queue)
    await poll(env, lambda: env.apb.read_ok(regs.queue_stats(storm_queue)[0]), lambda packets: packets == 0,
               5_000, f"queue {storm_queue} flushed by the watchdog")
    await env.cycles(200)
    free_queue(env.model, storm_queue)
    freed.queues.discard(storm_queue)

    # Masks with the storm port, and the replicas each leaves by our own count
    masks = [0b0111, 0b1111, 0b1101, 0b0011, 0b0001, 0b1110, 0b0111, 0b1011]
    kept = {queue_of(p, tc): 0 for p in range(4)}
    watchdog_drops = 0
    for index, mask in enumerate(masks):
        env.ingress.send(factory.packet(300 + 500 * index, port_mask=mask, tc=tc, src_port=4, pri=0))
        await env.wait_until(env.ingress.idle, 2_000, "packet sent")
        await env.cycles(40)
        if mask & 1:
            watchdog_drops += 1
        for p in range(1, 4):
            if (mask >> p) & 1:
                kept[queue_of(p, tc)] += 1
    await env.cycles(500)
    if counters.wd_drops != watchdog_drops:
        problems.append(f"model: {counters.wd_drops} watchdog drops, the masks give {watchdog_drops}")
    for queue, count in kept.items():
        if queue == storm_queue:
            continue
        seen = await counters.read(queue, Q_ENQ_PKTS)
        if seen != count:
            problems.append(f"Q_ENQ_PKTS{queue} is {seen}, the masks give {count} replicas")
    seen = await counters.read(storm_queue, Q_DROP_STORM)
    if seen != 4 + watchdog_drops:
        problems.append(f"Q_DROP_STORM{storm_queue} is {seen}, the case gives {4 + watchdog_drops}")

    await clear_pause(env, pins, port, tc)
    await env.cycles(restore + 16)
    counters.storm_ends(storm_queue)

    # The sums over the queues count replicas, so the unicast cross-check is left out
    try:
        await admission.quiet(queues="all", groups="all")
    except ScoreboardError as error:
        problems.append(str(error))
    await counters.check(problems)
    fail_if(problems, "storm port in a multicast mask")
