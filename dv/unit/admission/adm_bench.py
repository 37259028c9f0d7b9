"""Admission testbench: the bench is every neighbour of the unit and checks every output."""
import logging
import os
import random
from collections import Counter, deque
from dataclasses import dataclass, field, replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

from adm_model import (EV_CELL_COUNT, EV_NO_SOP, EV_SOP_INSIDE, IDS_SEEN,
                       EVENT_NAMES, NUM_EVENTS, AdmissionModel, Context, FirstBeat, ModelError,
                       Settings, ports_of)
from ltm_env.model import alpha_limit
from ltm_env.params import NUM_QUEUES, cells_of_len
from ltm_env.pins import Drive, read

CLOCK_PS = 2604
ALPHA_W = 4
PROB_W = 16
TIER_DWRR = 2
# A report may come this many cycles late only after a stall
REPORT_LATENCY = 4
# Pending expectations older than this are missing outputs
MISSING_AFTER = 64

DESC_FIELDS = [("timestamp", 16), ("ce", 1), ("resv_cells", 6), ("rcount_m1", 3), ("mcast", 1),
               ("pri", 3), ("src_port", 3), ("len", 14)]


def fails_at_first_beat(beat):
    """A single beat whose length needs more cells, or a one-cell first beat without eop."""
    cells = cells_of_len(beat.length)
    return beat.sop and 0 < beat.length <= 9216 and ((beat.eop and cells > 1) or (not beat.eop and cells == 1))


# Decisions in a range of cycles logged in full, ADM_TRACE=first:last
TRACE = [int(value) for value in os.environ["ADM_TRACE"].split(":")] if os.environ.get("ADM_TRACE") else None


class BenchError(AssertionError):
    pass


def pack_fields(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


@dataclass
class Beat:
    cell: int
    sop: int = 1
    eop: int = 1
    length: int = 64
    src_port: int = 0
    pri: int = 0
    tc: int = 0
    mask: int = 1
    ect: int = 0
    discard: int = 0
    # Cycles enq_valid stays low before the beat is offered, and the first cycle it may be offered
    gap: int = 0
    at: int = None
    note: str = ""


@dataclass
class Open:
    """Packet being received, as the stream rules see it."""
    first: Beat
    verdict: object
    accept: int
    decision: int
    cells: list = field(default_factory=list)

    @property
    def admitted(self):
        return self.verdict is not None and self.verdict.admitted


@dataclass
class Queued:
    """Appended packet or replica waiting for the bench to pop it."""
    desc: dict
    cycle: int


class AdmissionBench:
    def __init__(self, dut, seed=1, name="bench"):
        self.dut = dut
        self.log = logging.getLogger(f"cocotb.adm.{name}")
        self.rng = random.Random(seed)
        self.cell_w = len(dut.enq_cell)
        self.num_cells = 1 << self.cell_w
        self.num_replicas = self.num_cells // 2
        self.occ_w = self.cell_w + 1
        self.ids_w = len(dut.mc_id_pool)
        self.model = AdmissionModel(self.num_cells, self.num_replicas)
        self.settings = Settings.reset(self.num_cells, self.num_replicas)
        self.port_up = 0
        self.storm = 0
        self.mode = 2
        self.cycle = 0
        self.errors = []
        self.stats = Counter()
        self.events_expected = [0] * NUM_EVENTS
        self.events_seen = [0] * NUM_EVENTS
        self.contexts = {}
        self.drive = {}
        for name in ["rst_n", "enq_valid", "enq_cell", "enq_sop", "enq_eop", "enq_len", "enq_src_port",
                     "enq_pri", "enq_tc", "enq_port_mask", "enq_ect", "enq_discard", "drop_ready",
                     "chain_ready", "discharge_valid", "discharge_tag0", "discharge_tag1", "done_valid",
                     "done_queue", "done_node", "done_desc", "done_tier", "port_up", "egress_pool",
                     "ingress_pool", "q_min", "q_alpha", "ecn_kmin", "ecn_kmax", "ecn_pmax", "ecn_slope",
                     "ecn_enable", "ecn_drop", "g_alpha", "g_headroom", "mc_id_pool", "g_mc_id_limit",
                     "g_mc_id_headroom", "lossless", "commit", "scan_group", "age_now",
                     "replica_available", "storm", "mode", "init_done", "stat_queue", "stat_group",
                     "stat_q_mark_clear", "stat_g_mark_clear"]:
            self.drive[name] = Drive(getattr(dut, name), 0)
        # Stimulus
        self.beats = deque()
        self.offer = None
        self.offer_gap = 0
        self.free_cells = deque(range(self.num_cells))
        self.traffic = None
        self.drop_ready_rate = 1.0
        self.chain_ready_rate = 1.0
        self.pop_rate = 0.0
        self.release_rate = 0.0
        self.scheduled_pops = {}
        self.scheduled_releases = {}
        self.queues = [deque() for _ in range(NUM_QUEUES)]
        self.last_pop = [-10] * NUM_QUEUES
        self.releasable = []
        self.mc_cells = {}
        self.commit_pending = False
        self.age_now = 0
        # Replica ids as the replicator would count them
        self.free_ids = self.num_replicas
        self.id_cap = None
        self.id_changes = deque()
        self.available_override = None
        # Expectations
        self.first_beats = deque()
        self.stream = deque()
        self.open = None
        self.links = deque()
        self.frees = deque()
        self.chains = deque()
        self.appends = deque()
        self.fails = deque()
        self.cancels = deque()
        self.reserves = {}
        self.arrivals = {}
        self.stall_cycles = set()
        self.decisions = []
        self.fail_charges = deque()
        self.running = False
        self.resetting = False
        self.quiet_points = 0

    # Errors

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.log.error(message)
        self.errors.append(message)
        if len(self.errors) > 40:
            raise BenchError("too many mismatches, first: " + self.errors[0])

    def check(self):
        if self.errors:
            raise BenchError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    # Start and reset

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        self.apply_settings(commit=False)
        self.drive["drop_ready"].set(1)
        self.drive["chain_ready"].set(1)
        self.drive["mode"].set(self.mode)
        self.drive["replica_available"].set(8)
        await FallingEdge(self.dut.clk)
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.drive["rst_n"].set(1)
        self.model.lfsr_origin = self.cycle_now()
        self.drive["init_done"].set(1)
        for _ in range(2):
            await FallingEdge(self.dut.clk)
        self.running = True
        cocotb.start_soon(self._loop())

    async def reset_mid_traffic(self, cycles=4, init_delay=8):
        """Reset of the unit alone: everything it held is void, and so is every expectation.
        A beat is offered from the first cycle after reset and must wait for init_done."""
        self.resetting = True
        self.drive["rst_n"].set(0)
        self.drive["init_done"].set(0)
        for name in ("enq_valid", "done_valid", "discharge_valid", "commit"):
            self.drive[name].set(0)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.model = AdmissionModel(self.num_cells, self.num_replicas)
        for pending in (self.beats, self.first_beats, self.stream, self.links, self.frees, self.chains,
                        self.appends, self.fails, self.cancels, self.fail_charges, self.id_changes):
            pending.clear()
        self.offer = None
        self.open = None
        self.reserves.clear()
        self.arrivals.clear()
        self.scheduled_pops.clear()
        self.scheduled_releases.clear()
        self.queues = [deque() for _ in range(NUM_QUEUES)]
        self.releasable = []
        self.mc_cells = {}
        self.free_cells = deque(range(self.num_cells))
        self.free_ids = self.num_replicas
        self.events_expected = [0] * NUM_EVENTS
        self.events_seen = [0] * NUM_EVENTS
        self.drive["rst_n"].set(1)
        self.model.lfsr_origin = self.cycle_now()
        self.resetting = False
        beats = self.packet(length=600, tc=1, mask=0x01, note="offered in the first cycle after reset")
        self.send(beats)
        for _ in range(init_delay):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if read(self.dut.enq_ready):
                self.error("enq_ready high before init_done")
        await FallingEdge(self.dut.clk)
        self.drive["init_done"].set(1)

    def cycle_now(self):
        return int(get_sim_time("ps")) // CLOCK_PS

    # Settings

    def apply_settings(self, commit=True):
        settings = self.settings
        occ, ids = self.occ_w, self.ids_w
        drive = self.drive
        drive["egress_pool"].set(settings.egress_pool)
        drive["ingress_pool"].set(settings.ingress_pool)
        drive["mc_id_pool"].set(settings.mc_id_pool)
        drive["q_min"].set(pack_fields(settings.q_min, occ))
        drive["q_alpha"].set(pack_fields(settings.q_alpha, ALPHA_W))
        drive["ecn_kmin"].set(pack_fields(settings.ecn_kmin, occ))
        drive["ecn_kmax"].set(pack_fields(settings.ecn_kmax, occ))
        drive["ecn_pmax"].set(pack_fields(settings.ecn_pmax, PROB_W))
        drive["ecn_slope"].set(pack_fields(settings.ecn_slope, PROB_W))
        drive["ecn_enable"].set(pack_fields(settings.ecn_enable, 1))
        drive["ecn_drop"].set(pack_fields(settings.ecn_drop, 1))
        drive["g_alpha"].set(pack_fields(settings.g_alpha, ALPHA_W))
        drive["g_headroom"].set(pack_fields(settings.g_headroom, occ))
        drive["g_mc_id_limit"].set(pack_fields(settings.g_id_limit, ids))
        drive["g_mc_id_headroom"].set(pack_fields(settings.g_id_headroom, ids))
        drive["lossless"].set(pack_fields(settings.lossless, 8))
        self.commit_pending = commit
        self.live = settings.copy()

    def commit(self, settings):
        """New live set from the next cycle, with the commit pulse in that cycle."""
        self.settings = settings
        self.pending_settings = True

    # Stimulus helpers

    def alloc(self):
        if not self.free_cells:
            raise BenchError("the bench ran out of cell addresses")
        return self.free_cells.popleft()

    def packet(self, length=64, src_port=0, pri=0, tc=0, mask=1, ect=0, discard=0, beats=None,
               gap=0, eop_at=None, note=""):
        """Beats of one packet; beats and eop_at break the stream rules on purpose."""
        count = beats if beats is not None else max(1, cells_of_len(length))
        out = []
        for index in range(count):
            eop = int(index == count - 1) if eop_at is None else int(index == eop_at)
            out.append(Beat(cell=self.alloc(), sop=int(index == 0), eop=eop, length=length,
                            src_port=src_port, pri=pri, tc=tc, mask=mask, ect=ect, discard=discard,
                            gap=gap if index == 0 else 0, note=note))
        return out

    def send(self, beats):
        self.beats.extend(beats)

    def schedule_pop(self, cycle, queue):
        self.scheduled_pops.setdefault(cycle, []).append(queue)

    def schedule_release(self, cycle, tag):
        self.scheduled_releases.setdefault(cycle, []).append(tag)

    # Cycle loop

    async def _loop(self):
        falling = FallingEdge(self.dut.clk)
        read_only = ReadOnly()
        while self.running:
            await falling
            self.cycle = int(get_sim_time("ps")) // CLOCK_PS
            if self.resetting:
                await read_only
                continue
            try:
                self._drive_cycle()
                await read_only
                self._sample_cycle()
            except (ModelError, BenchError) as failure:
                self.error(str(failure))
                self.running = False
        # The bench stops: nothing more is offered, popped or released
        for name in ("enq_valid", "done_valid", "discharge_valid", "commit"):
            self.drive[name].set(0)

    def _drive_cycle(self):
        cycle = self.cycle
        drive = self.drive
        if self.traffic is not None:
            self.traffic(self)
        # Settings: the new live set and the commit pulse in the same cycle
        commit = 0
        if getattr(self, "pending_settings", False):
            self.pending_settings = False
            self.apply_settings()
            commit = 1
        drive["commit"].set(commit)
        drive["port_up"].set(self.port_up)
        drive["storm"].set(self.storm)
        drive["mode"].set(self.mode)
        # The timestamp moves every cycle here, so a stamp from the wrong cycle shows
        self.age_now = cycle & 0xFFFF
        drive["age_now"].set(self.age_now)
        # Replica ids the replicator counts free
        while self.id_changes and self.id_changes[0][0] <= cycle:
            self.free_ids += self.id_changes.popleft()[1]
        free = self.free_ids if self.id_cap is None else min(self.free_ids, self.id_cap)
        counted = IDS_SEEN * self.model.lanes
        available = min(counted, max(0, free)) if self.available_override is None else self.available_override
        drive["replica_available"].set(available)
        self.contexts[cycle] = Context(self.live, self.port_up, self.storm, available)
        self.contexts.pop(cycle - 64, None)

        self._drive_offer()

        # Backpressure of the free port and the chain hand-over
        drive["drop_ready"].set(int(self.rng.random() < self.drop_ready_rate))
        drive["chain_ready"].set(int(self.rng.random() < self.chain_ready_rate))

        self._drive_pops()
        self._drive_releases()

    def _drive_offer(self):
        cycle = self.cycle
        drive = self.drive
        if self.offer is None and self.beats:
            beat = self.beats[0]
            if beat.at is not None and cycle < beat.at:
                pass
            elif self.offer_gap < beat.gap:
                self.offer_gap += 1
            else:
                self.offer = self.beats.popleft()
                self.offer_gap = 0
        beat = self.offer
        drive["enq_valid"].set(int(beat is not None))
        if beat is not None:
            drive["enq_cell"].set(beat.cell)
            drive["enq_sop"].set(beat.sop)
            drive["enq_eop"].set(beat.eop)
            drive["enq_len"].set(beat.length)
            drive["enq_src_port"].set(beat.src_port)
            drive["enq_pri"].set(beat.pri)
            drive["enq_tc"].set(beat.tc)
            drive["enq_port_mask"].set(beat.mask)
            drive["enq_ect"].set(beat.ect)
            drive["enq_discard"].set(beat.discard)

    def _drive_pops(self):
        cycle = self.cycle
        drive = self.drive
        entry = self.model.entry(cycle)
        queues = list(self.scheduled_pops.pop(cycle, []))
        if not queues and self.pop_rate and self.rng.random() < self.pop_rate:
            ready = [queue for queue in range(NUM_QUEUES) if self.queues[queue] and cycle - self.last_pop[queue] >= 2]
            if ready:
                queues.append(self.rng.choice(ready))
        popped = None
        for queue in queues[:1]:
            if not self.queues[queue]:
                raise BenchError(f"pop of queue {queue}, which holds nothing")
            popped = self.queues[queue].popleft()
            self.last_pop[queue] = cycle
            entry.pops.append((queue, popped.desc))
            self._popped(queue, popped.desc)
        drive["done_valid"].set(int(popped is not None))
        if popped is not None:
            drive["done_queue"].set(queues[0])
            drive["done_desc"].set(self._pack_desc(popped.desc))
            drive["done_node"].set(popped.desc["head"])
            drive["done_tier"].set(TIER_DWRR)

    def _drive_releases(self):
        """Releases, up to one per lane."""
        cycle = self.cycle
        drive = self.drive
        entry = self.model.entry(cycle)
        tags = list(self.scheduled_releases.pop(cycle, []))
        while len(tags) < 2 and self.releasable and self.release_rate and self.rng.random() < self.release_rate:
            tags.append(self.releasable.pop(self.rng.randrange(len(self.releasable))))
        if len(tags) > 2:
            raise BenchError("more than two releases in one cycle")
        entry.discharges.extend(tags)
        drive["discharge_valid"].set(sum(1 << lane for lane in range(len(tags))))
        for lane, tag in enumerate(tags):
            drive[f"discharge_tag{lane}"].set(self._pack_tag(tag))

    def _popped(self, queue, desc):
        """Cells of a popped packet can come back; a multicast cell once per replica, and the
        last release discharges it."""
        cells = cells_of_len(desc["len"])
        if desc["mcast"]:
            self.id_changes.append((self.cycle + 2, 1))
            for index in range(cells):
                key = (desc["head"], index)
                self.mc_cells[key] = self.mc_cells.get(key, desc["rcount_m1"] + 1) - 1
                if self.mc_cells[key] == 0:
                    del self.mc_cells[key]
                    self.releasable.append(dict(src_port=desc["src_port"], pri=desc["pri"], resv=0, mcast=1,
                                                rcount_m1=desc["rcount_m1"]))
        else:
            for index in range(cells):
                self.releasable.append(dict(src_port=desc["src_port"], pri=desc["pri"],
                                            resv=int(index < desc["resv_cells"]), mcast=0, rcount_m1=0))

    def _pack_tag(self, tag):
        return ((tag.get("mcast", 0) << 10) | (tag.get("rcount_m1", 0) << 7) | (tag["src_port"] << 4)
                | (tag["pri"] << 1) | tag["resv"])

    def _pack_desc(self, desc):
        word = desc["head"]
        for name, width in reversed(DESC_FIELDS):
            word = (word << width) | (desc[name] & ((1 << width) - 1))
        return word

    def _unpack_desc(self, word):
        desc = {}
        for name, width in DESC_FIELDS:
            desc[name] = word & ((1 << width) - 1)
            word >>= width
        desc["head"] = word
        return desc

    # Sampling and checks

    def _sample_cycle(self):
        cycle = self.cycle
        dut = self.dut
        ready = read(dut.enq_ready)
        drop_valid = read(dut.drop_valid)
        chain_valid = read(dut.chain_valid)
        if not ready or (drop_valid and not self.drive["drop_ready"].value) \
                or (chain_valid and not self.drive["chain_ready"].value):
            self.stall_cycles.add(cycle)
        self.stall_cycles.discard(cycle - 200)

        # Beat accepted this cycle
        if self.offer is not None and ready:
            beat = self.offer
            self.offer = None
            self.stream.append((beat, cycle))
            if beat.sop:
                self.first_beats.append((beat, cycle))

        # Decision report of the decision made in the cycle before. A packet with an empty
        # mask has no queue to count it, so it is not reported.
        dec_valid = read(dut.dec_valid)
        while self.first_beats and self.first_beats[0][0].mask == 0 \
                and (dec_valid or cycle >= self.first_beats[0][1] + REPORT_LATENCY):
            self._decision_report(self.model.committed + 1, reported=False)
        if dec_valid:
            self._decision_report(cycle - 1)
        if read(dut.reserve_valid):
            self.reserves[cycle] = read(dut.reserve_count)
        if read(dut.arr_valid):
            self.arrivals[cycle] = dict(group=read(dut.arr_group), shared=read(dut.arr_shared),
                                        headroom=read(dut.arr_headroom), limit=read(dut.arr_limit),
                                        ids=read(dut.arr_ids), room=read(dut.arr_id_room),
                                        id_headroom=read(dut.arr_id_headroom))
        self._resolve_stream()
        if read(dut.fail_valid):
            self._fail_report(cycle - 1)
        self.model.commit(cycle - 1)
        self._check_outputs()
        self._check_idle()
        event = read(dut.adm_event)
        if event:
            for bit in range(NUM_EVENTS):
                if (event >> bit) & 1:
                    self.events_seen[bit] += 1
        self._check_missing()

    def _decision_report(self, decision, reported=True):
        if not self.first_beats:
            self.error("decision report without a first beat")
            return
        beat, accept = self.first_beats.popleft()
        if reported and beat.mask == 0:
            self.error("decision report of a packet with an empty mask")
        if reported and decision != accept + REPORT_LATENCY - 1:
            stalled = any(c in self.stall_cycles for c in range(accept, decision + 1))
            if not stalled or decision < accept + REPORT_LATENCY - 1:
                self.error(f"decision of the first beat accepted in cycle {accept} made in cycle {decision}, "
                           f"expected {accept + REPORT_LATENCY - 1} with no stall")
            self.stats["late_decisions"] += 1
        context = self.contexts.get(accept + 1) or self.contexts[accept]
        beat.context = context
        first = FirstBeat(cell=beat.cell, length=beat.length, src_port=beat.src_port, pri=beat.pri,
                          tc=beat.tc, mask=beat.mask, ect=beat.ect, discard=beat.discard)
        # Storms are taken from the cycle before the decision, the free ids in the decision cycle
        storm = self.contexts[decision - 1].storm if decision - 1 in self.contexts else context.storm
        available = self.contexts[decision].available if decision in self.contexts else context.available
        verdict = self.model.decide(first, replace(context, available=available), decision, accept, storm)
        if self.model.lanes > 1 and reported and decision > accept + REPORT_LATENCY - 1:
            verdict = self._late_ramp(first, replace(context, available=available), decision, accept, storm, verdict)
        if verdict.admitted and fails_at_first_beat(beat):
            # Reported as admitted and failed, never charged
            verdict.own_fail = True
            verdict.charge = None
            verdict.reserve = 0
        dut = self.dut
        seen = (read(dut.dec_kept), read(dut.dec_threshold), read(dut.dec_lossless), read(dut.dec_stream),
                read(dut.dec_down), read(dut.dec_storm))
        seen_ce = read(dut.dec_ce)
        expected = verdict.masks()
        if not reported:
            seen, seen_ce = expected, 0
            self.stats["empty_mask_unreported"] += 1
        if seen != expected or reported and (read(dut.dec_class) != beat.tc or read(dut.dec_len) != beat.length) \
                or seen_ce != verdict.marks:
            self.error(f"decision of {self._describe(beat, accept)}: expected kept/threshold/lossless/stream/down/"
                       f"storm {self._masks(expected)} marks {verdict.marks:02x}, seen {self._masks(seen)} "
                       f"marks {seen_ce:02x} class {read(dut.dec_class)} len {read(dut.dec_len)}; events "
                       f"{[EVENT_NAMES[e] for e in verdict.events]}; seen by the model: {verdict.seen}")
        self.stats["ECN draws predicted"] = self.model.draws_used
        for what in set(self.model.near):
            self.stats["within one cell: " + what] += 1
        for event in verdict.events:
            self.events_expected[event] += 1
            self.stats[EVENT_NAMES[event]] += 1
        if verdict.mcast:
            self.stats["mcast_" + ("kept%d" % bin(verdict.kept).count("1"))] += 1
        self.model.set_charge(decision, verdict.charge)
        if TRACE and TRACE[0] <= decision <= TRACE[1]:
            self.log.info("trace: decision %d of %s: %s masks %s charge %s; %s", decision, self._describe(beat, accept),
                          [EVENT_NAMES[e] for e in verdict.events], self._masks(verdict.masks()), verdict.charge,
                          verdict.seen)
        self.decisions.append((beat, accept, decision, verdict))
        # Replica id reservation in the decision cycle
        seen_reserve = self.reserves.pop(decision, None)
        if verdict.reserve and seen_reserve != verdict.reserve:
            self.error(f"reservation of {verdict.reserve} ids expected in cycle {decision}, seen {seen_reserve}")
        if not verdict.reserve and seen_reserve is not None:
            self.error(f"reservation of {seen_reserve} ids in cycle {decision} for a packet that takes none")
        if verdict.reserve:
            self.id_changes.append((decision + 1, -verdict.reserve))
        # Group counts toward PFC in the decision cycle
        arrival = self.arrivals.pop(decision, None)
        if verdict.charge is not None:
            self._check_arrival(beat, decision, verdict, arrival)
        elif arrival is not None:
            self.error(f"PFC arrival in cycle {decision} for a packet that is not charged")
        beat.verdict = verdict
        beat.decision = decision

    def _late_ramp(self, first, context, decision, accept, storm, verdict):
        """A first beat decided late may have waited in the input skid, and its ECN ramps then
        take the queue counts of the cycle it entered the first stage, up to D - 2."""
        dut = self.dut
        seen = ((read(dut.dec_kept), read(dut.dec_threshold), read(dut.dec_lossless), read(dut.dec_stream),
                 read(dut.dec_down), read(dut.dec_storm)), read(dut.dec_ce))
        if seen == (verdict.masks(), verdict.marks):
            return verdict
        model = self.model
        draws = model.draws_used
        try:
            for cycle in range(accept + 1, decision - 2):
                if cycle not in model.log or model.log[cycle].queue_counts is None:
                    continue
                model.ramp_cycle = cycle
                other = model.decide(first, context, decision, accept, storm)
                if seen == (other.masks(), other.marks):
                    self.stats["ECN ramp of a later first-stage entry"] += 1
                    return other
        finally:
            model.ramp_cycle = None
            model.draws_used = draws
        # None fits, so the report compares with the first decision; its largest charge
        # for lane 1 is set again
        return model.decide(first, context, decision, accept, storm)

    def _check_arrival(self, beat, decision, verdict, arrival):
        model = self.model
        charge = verdict.charge
        group = charge.group
        settings = self.contexts.get(decision - 2, self.contexts.get(decision)).settings
        entry = model.log.get(decision - 1)
        states = [(model.g_shared[group], model.g_headroom[group])]
        if entry is not None and entry.group_counts is not None:
            states.append((entry.group_counts[0][group], entry.group_counts[1][group]))
        # Ids after the charge: as the decision saw them, or with pop returns it did not see yet
        views = [(model.view_shared[group], model.view_headroom[group]), (model.id_shared[group], model.id_headroom[group])]
        views = [(shared + (0 if charge.id_headroom else charge.ids), headroom + (charge.ids if charge.id_headroom else 0))
                 for shared, headroom in views]
        if arrival is None:
            self.error(f"no PFC arrival in the decision cycle {decision} of {self._describe(beat, None)}")
            return
        added = charge.cells - charge.resv
        options = [dict(group=group, shared=shared + (0 if charge.headroom else added),
                        headroom=headroom + (added if charge.headroom else 0)) for shared, headroom in states]
        seen = {key: arrival[key] for key in options[0]}
        if seen not in options:
            self.error(f"PFC arrival of {self._describe(beat, None)}: expected {options[0]}, seen {seen}")
        elif seen != options[0]:
            self.stats["arrival_before_departures"] += 1
        limits = set()
        entry = model.log.get(decision - 1)
        before = {model.ingress_used(), entry.ingress_for_limit if entry and entry.ingress_for_limit is not None
                  else model.ingress_used()}
        added = 0 if charge.headroom else charge.cells - charge.resv
        before = self._arrival_uses(decision, before)
        for used in {value + extra for value in before for extra in (0, added)}:
            limit = alpha_limit(settings.g_alpha[group], max(0, settings.ingress_pool - used))
            limits.add((1 << self.occ_w) - 1 if limit is None else min(limit, (1 << self.occ_w) - 1))
        if arrival["limit"] not in limits:
            self.error(f"PFC arrival limit of group {group}: seen {arrival['limit']}, expected one of {sorted(limits)} "
                       f"(alpha {settings.g_alpha[group]}, pool {settings.ingress_pool}, use {sorted(before)} "
                       f"and {added} charged)")
        late = sum(1 for _, returned in model.id_returns if returned == group)
        high_shared, high_headroom = views[0]
        low_shared = min(value[0] for value in views) - late
        low_headroom = min(value[1] for value in views) - late
        seen_ids = (arrival["ids"], arrival["id_headroom"])
        if not (low_shared <= seen_ids[0] <= high_shared and low_headroom <= seen_ids[1] <= high_headroom):
            self.error(f"PFC arrival ids of group {group}: expected shared {high_shared} headroom {high_headroom} "
                       f"or up to {high_shared + high_headroom - low_shared - low_headroom} fewer, seen {seen_ids}")

    def _arrival_uses(self, decision, uses):
        """Ingress pool uses that the limit of an arrival report may be formed from."""
        return uses

    def _fail_report(self, cycle):
        if not self.fail_charges:
            self.error("failure report without a failed packet")
            return
        open_packet, expected_cycle = self.fail_charges.popleft()
        dut = self.dut
        verdict = open_packet.verdict
        seen = (read(dut.fail_class), read(dut.fail_ports), read(dut.fail_len))
        expected = (open_packet.first.tc, verdict.kept, open_packet.first.length)
        if seen != expected:
            self.error(f"failure report of {self._describe(open_packet.first, open_packet.accept)}: expected "
                       f"class/ports/len {expected}, seen {seen}")
        self.model.set_reversal(cycle, verdict.charge)
        if verdict.charge is not None and verdict.charge.ids:
            self.cancels.append((verdict.charge.ids, cycle))
            self.id_changes.append((cycle + 2, verdict.charge.ids))

    def _masks(self, masks):
        return "/".join(f"{mask:02x}" for mask in masks)

    def _describe(self, beat, accept):
        text = (f"packet at cell {beat.cell} len {beat.length} group {beat.src_port}.{beat.pri} tc {beat.tc} "
                f"mask {beat.mask:02x} ect {beat.ect}")
        if beat.note:
            text += f" ({beat.note})"
        if accept is not None:
            text += f" accepted in cycle {accept}"
        context = getattr(beat, "context", None)
        if context is not None:
            text += f" with ports up {context.port_up:02x}, storms {context.storm:016x}"
        return text

    # Stream rules: expected links, frees, chains, appends and failures, in beat order

    def _resolve_stream(self):
        while self.stream:
            beat, accept = self.stream[0]
            if beat.sop and getattr(beat, "verdict", None) is None:
                return
            self.stream.popleft()
            self._stream_beat(beat, accept)

    def _stream_beat(self, beat, accept):
        open_packet = self.open
        if beat.sop:
            if open_packet is not None and open_packet.admitted:
                self._fail(open_packet, EV_SOP_INSIDE, beat.decision)
            self.open = None
            verdict = beat.verdict
            open_packet = Open(first=beat, verdict=verdict, accept=accept, decision=beat.decision)
            self.open = open_packet
            if not verdict.admitted:
                self.frees.append((beat.cell, accept))
                if beat.eop:
                    self.open = None
                return
            open_packet.cells.append(beat.cell)
        elif open_packet is None:
            self.events_expected[EV_NO_SOP] += 1
            self.stats["NO_SOP"] += 1
            self.frees.append((beat.cell, accept))
            return
        elif not open_packet.admitted:
            self.frees.append((beat.cell, accept))
            if beat.eop:
                self.open = None
            return
        else:
            self.links.append((open_packet.cells[-1], beat.cell, accept))
            open_packet.cells.append(beat.cell)
        count = len(open_packet.cells)
        expected = cells_of_len(open_packet.first.length)
        if (beat.eop and count < expected) or (count == expected and not beat.eop):
            self._fail(open_packet, EV_CELL_COUNT, accept + REPORT_LATENCY - 1)
            self.open = None
        elif beat.eop:
            self._append(open_packet, accept)
            self.open = None

    def _fail(self, open_packet, event, cycle):
        self.events_expected[event] += 1
        self.stats[EVENT_NAMES[event]] += 1
        if open_packet.verdict.own_fail:
            self.frees.append((open_packet.cells[0], open_packet.accept))
            self.stats["failed at the first beat"] += 1
        else:
            self.chains.append((open_packet.cells[0], len(open_packet.cells), open_packet.first, cycle))
        self.fail_charges.append((open_packet, cycle))

    def _append(self, open_packet, accept):
        verdict = open_packet.verdict
        first = open_packet.first
        charge = verdict.charge
        kept = ports_of(verdict.kept)
        desc = dict(head=open_packet.cells[0], len=first.length, src_port=first.src_port, pri=first.pri,
                    mcast=int(len(kept) > 1), rcount_m1=len(kept) - 1 if len(kept) > 1 else 0,
                    resv_cells=charge.resv, ce=int(bool(verdict.marks)) if len(kept) == 1 else None,
                    timestamp=None)
        queue = kept[0] * 8 + first.tc
        marks = verdict.marks if len(kept) > 1 else 0
        self.appends.append((queue, verdict.kept if len(kept) > 1 else 0, marks, desc, open_packet, accept))

    def _check_idle(self):
        """A port is not idle while an admitted packet to it is being received; the report may
        be one cycle late."""
        open_packet = self.open
        if open_packet is None or not open_packet.admitted or self.cycle < open_packet.decision + 2:
            return
        idle = read(self.dut.adm_idle)
        if idle & open_packet.verdict.kept:
            self.error(f"adm_idle {idle:02x} while {self._describe(open_packet.first, open_packet.accept)} "
                       f"is open on ports {open_packet.verdict.kept:02x}")

    def _check_outputs(self):
        dut = self.dut
        if read(dut.link_valid):
            seen = (read(dut.link_cell), read(dut.link_next))
            if not self.links:
                self.error(f"cell link write {seen} not expected")
            else:
                previous, cell, _ = self.links.popleft()
                self.stats["links_checked"] += 1
                if seen != (previous, cell):
                    self.error(f"cell link write {seen}, expected {(previous, cell)}")
        if read(dut.drop_valid) and self.drive["drop_ready"].value:
            ptr = read(dut.drop_ptr)
            charged = read(dut.drop_charged)
            if not self.frees:
                self.error(f"free of cell {ptr} not expected")
            else:
                cell, _ = self.frees.popleft()
                self.stats["frees_checked"] += 1
                if ptr != cell or charged:
                    self.error(f"free of cell {ptr} charged {charged}, expected cell {cell} uncharged")
                else:
                    self.free_cells.append(cell)
        if read(dut.chain_valid) and self.drive["chain_ready"].value:
            seen = (read(dut.chain_head), read(dut.chain_cells))
            if not self.chains:
                self.error(f"partial chain {seen} not expected")
            else:
                head, cells, first, _ = self.chains.popleft()
                if seen != (head, cells):
                    self.error(f"partial chain (head, cells) {seen}, expected {(head, cells)}")
        if read(dut.cancel_valid):
            count = read(dut.cancel_count)
            if not self.cancels:
                self.error(f"cancel of {count} ids not expected")
            else:
                expected, _ = self.cancels.popleft()
                if count != expected:
                    self.error(f"cancel of {count} ids, expected {expected}")
        if read(dut.app_valid):
            self._check_append()

    def _check_append(self):
        dut = self.dut
        queue = read(dut.app_queue)
        mask = read(dut.app_mask)
        desc = self._unpack_desc(read(dut.app_desc))
        if not self.appends:
            self.error(f"append to queue {queue} not expected")
            return
        exp_queue, exp_mask, exp_marks, exp_desc, open_packet, accept = self.appends.popleft()
        self.stats["appends_checked"] += 1
        if mask:
            queue_ok = (queue & 7) == (exp_queue & 7)
        else:
            queue_ok = queue == exp_queue
        decision = open_packet.decision
        stamps = {decision & 0xFFFF}
        problems = []
        if not queue_ok or mask != exp_mask:
            problems.append(f"queue {queue} mask {mask:02x}, expected {exp_queue} mask {exp_mask:02x}")
        marks = read(dut.app_marks)
        if marks != exp_marks:
            problems.append(f"marks {marks:02x}, expected {exp_marks:02x}")
        for name, value in exp_desc.items():
            if value is None and name == "ce":
                continue
            if name == "timestamp":
                if desc[name] not in stamps:
                    problems.append(f"timestamp {desc[name]} not from the decision cycle")
            elif desc[name] != value:
                problems.append(f"{name} {desc[name]}, expected {value}")
        if not mask and read(dut.app_node) != exp_desc["head"]:
            problems.append(f"node {read(dut.app_node)}, expected {exp_desc['head']}")
        if problems:
            self.error(f"append of {self._describe(open_packet.first, open_packet.accept)}: " + "; ".join(problems))
        if mask:
            for port in ports_of(mask):
                self.queues[port * 8 + (queue & 7)].append(Queued(dict(desc), self.cycle))
            for index in range(cells_of_len(desc["len"])):
                self.mc_cells[(desc["head"], index)] = bin(mask).count("1")
        else:
            self.queues[queue].append(Queued(dict(desc), self.cycle))

    def _check_missing(self):
        cycle = self.cycle
        for name, pending in (("decision", self.first_beats), ("cell link write", self.links),
                              ("free", self.frees), ("partial chain", self.chains),
                              ("failure report", self.fail_charges), ("id cancel", self.cancels)):
            if pending:
                item = pending[0]
                started = item[-1] if isinstance(item[-1], int) else item[1]
                if cycle - started > MISSING_AFTER and not self.stall_cycles.intersection(range(cycle - 8, cycle)):
                    self.error(f"{name} expected since cycle {started} did not come: {item}")
                    pending.popleft()
        if self.appends and cycle - self.appends[0][5] > MISSING_AFTER:
            self.error(f"append of {self._describe(self.appends[0][4].first, self.appends[0][5])} did not come")
            self.appends.popleft()

    # Quiet points

    def busy(self):
        return bool(self.beats or self.offer or self.first_beats or self.stream or self.links or self.frees
                    or self.chains or self.appends or self.fail_charges or self.cancels
                    or self.scheduled_pops or self.scheduled_releases)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def drain(self, limit=5000):
        for _ in range(limit):
            if not self.busy():
                break
            await FallingEdge(self.dut.clk)
        else:
            self.error(f"traffic did not end within {limit} cycles")
        await self.cycles(8)

    async def quiet_check(self, what="quiet point", full=True):
        """With no traffic, every count the unit reports against the model."""
        traffic, pop_rate, release_rate = self.traffic, self.pop_rate, self.release_rate
        self.traffic, self.pop_rate, self.release_rate = None, 0.0, 0.0
        await self.drain()
        model = self.model
        dut = self.dut
        await ReadOnly()
        for name, seen, expected in (("adm_idle", read(dut.adm_idle), 0xFF),
                                     ("egress_used", read(dut.egress_used),
                                      min(model.egress_used(), (1 << self.occ_w) - 1)),
                                     ("ingress_used", read(dut.ingress_used), model.ingress_used()),
                                     ("mc_ids_used", read(dut.mc_ids_used), model.ids_used())):
            if seen != expected:
                self.error(f"{what}: {name} is {seen}, expected {expected}")
        if self.events_seen != self.events_expected:
            diff = {EVENT_NAMES[bit]: (self.events_seen[bit], self.events_expected[bit])
                    for bit in range(NUM_EVENTS) if self.events_seen[bit] != self.events_expected[bit]}
            self.error(f"{what}: event counts (seen, expected) differ: {diff}")
            self.events_seen = list(self.events_expected)
        if full:
            indices = range(NUM_QUEUES)
        else:
            indices = sorted(self.rng.sample(range(NUM_QUEUES), 8))
        live = self.live
        clear = self.quiet_points % 2 == 1
        for index in indices:
            await FallingEdge(dut.clk)
            self.drive["stat_queue"].set(index)
            self.drive["stat_group"].set(index)
            self.drive["scan_group"].set(index)
            await FallingEdge(dut.clk)
            await ReadOnly()
            expected = dict(q_resv=model.q_resv[index], q_shared=model.q_shared[index],
                            g_resv=model.g_resv[index], g_shared=model.g_shared[index],
                            g_headroom=model.g_headroom[index], ids=model.id_shared[index],
                            id_headroom=model.id_headroom[index], q_mark=model.q_peak[index],
                            g_mark=model.g_peak[index])
            seen = dict(q_resv=read(dut.stat_q_resv), q_shared=read(dut.stat_q_shared),
                        g_resv=read(dut.stat_g_resv), g_shared=read(dut.stat_g_shared),
                        g_headroom=read(dut.stat_g_headroom), ids=read(dut.stat_g_ids),
                        id_headroom=read(dut.stat_g_id_headroom), q_mark=read(dut.stat_q_watermark),
                        g_mark=read(dut.stat_g_watermark))
            scan = dict(g_shared=read(dut.scan_shared), g_headroom=read(dut.scan_headroom),
                        ids=read(dut.scan_ids), id_headroom=read(dut.scan_id_headroom),
                        room=read(dut.scan_id_room))
            self.stats["stats_checked"] += 1
            if seen != expected:
                diff = {key: (seen[key], expected[key]) for key in seen if seen[key] != expected[key]}
                self.error(f"{what}: statistics of queue and group {index} (seen, expected) differ: {diff}")
            expected_scan = dict(g_shared=expected["g_shared"], g_headroom=expected["g_headroom"],
                                 ids=expected["ids"], id_headroom=expected["id_headroom"],
                                 room=model.id_room(live, index))
            if scan != expected_scan:
                diff = {key: (scan[key], expected_scan[key]) for key in scan if scan[key] != expected_scan[key]}
                self.error(f"{what}: scan answer of group {index} (seen, expected) differ: {diff}")
            # Every other quiet point reads the watermarks like software, which sets them to
            # the current counts
            if clear:
                await FallingEdge(dut.clk)
                self.drive["stat_q_mark_clear"].set(1)
                self.drive["stat_g_mark_clear"].set(1)
                await FallingEdge(dut.clk)
                self.drive["stat_q_mark_clear"].set(0)
                self.drive["stat_g_mark_clear"].set(0)
                model.q_peak[index] = model.q_resv[index] + model.q_shared[index]
                model.g_peak[index] = model.g_resv[index] + model.g_shared[index] + model.g_headroom[index]
        await FallingEdge(dut.clk)
        self.quiet_points += 1
        self.traffic, self.pop_rate, self.release_rate = traffic, pop_rate, release_rate

    async def empty_queues(self, limit=20000):
        """Pop every queued packet and release every cell, then a quiet check."""
        traffic = self.traffic
        self.traffic = None
        self.pop_rate, self.release_rate = 0.5, 0.9
        for _ in range(limit):
            if not self.busy() and not any(self.queues) and not self.releasable and not self.mc_cells:
                break
            await FallingEdge(self.dut.clk)
        else:
            self.error("queues did not empty")
        self.pop_rate, self.release_rate = 0.0, 0.0
        self.traffic = traffic
        await self.quiet_check("empty")
