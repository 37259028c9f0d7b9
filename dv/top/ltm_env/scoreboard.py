"""Checks of emitted cells against the model, and of the registers at quiet points."""
from . import regs
from .model import WRONG_LANE, ModelError
from .params import NUM_GROUPS, NUM_PORTS, NUM_QUEUES, ports_of_mode

# Cycles after a port is disabled in which a cell already on its way may still leave
PORT_DOWN_GRACE = 8

# Cycles a quiet point waits for the free count, enough for a 36-cell partial chain freed
# in one cycle of eight
FREE_SETTLE_CYCLES = 1024


class ScoreboardError(AssertionError):
    pass


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.reset()

    def reset(self):
        self.slot_phase = None
        self.half_phase = {}
        self.beat_log = []
        self.emit_log = []
        self.keep_logs = False
        self.touched_queues = set()
        self.touched_groups = set()
        # Serials of packets sent on lane 1 (two-lane build)
        self.beat_lanes = {}
        # Packets started per queue while rx_pause of its class was driven high (DR-12)
        self.starts_while_paused = {}

    def new_mode(self):
        self.slot_phase = None
        self.half_phase = {}

    # Enqueue side

    def on_beat(self, cycle, plan, cell, events, lane=0):
        if plan.sop and plan.port_mask and not plan.port_mask & (plan.port_mask - 1):
            self.touched_queues.add((plan.port_mask.bit_length() - 1) * 8 + plan.tc)
        if plan.sop:
            self.touched_groups.add(plan.src_port * 8 + plan.pri)
        if self.keep_logs:
            self.beat_log.append((cycle, plan, cell, events))
        if lane:
            self.beat_lanes[plan.serial] = lane

    # Egress side

    def _fail(self, cycle, message):
        raise ScoreboardError(f"cycle {cycle}: {message}")

    def _check_slot(self, cycle, port):
        model = self.env.model
        ports = ports_of_mode(model.config.mode)
        if port >= ports:
            self._fail(cycle, f"cell for port {port}, outside breakout mode {model.config.mode.name}")
        if self.env.lanes > 1:
            self._check_half_slot(cycle, port, ports)
        else:
            phase = (cycle - port) % ports
            if self.slot_phase is None:
                self.slot_phase = phase
            elif phase != self.slot_phase:
                self._fail(cycle, f"cell for port {port} outside its slot (slot phase {phase}, "
                                  f"earlier cells had {self.slot_phase})")
        if not model.config.port_up(port):
            down_since = self.env.port_down_cycle.get(port)
            if down_since is None or cycle > down_since + PORT_DOWN_GRACE:
                self._fail(cycle, f"cell for port {port}, which is disabled")

    def _check_half_slot(self, cycle, port, ports):
        """Each half runs the one-lane sequence of its own ports (h, h + 2, ...), so port p
        has a slot every ports / 2 cycles at a phase of its own half's calendar."""
        lanes = self.env.lanes
        half = port % lanes
        local = port // lanes
        period = ports // lanes
        phase = (cycle - local) % period
        seen = self.half_phase.setdefault(half, phase)
        if phase != seen:
            self._fail(cycle, f"cell for port {port} outside the slot of half {half} (phase {phase}, "
                              f"earlier cells of the half had {seen})")

    def on_emit(self, cycle, port, cell, sop, eop, length, tc, ce, tag):
        """One emitted cell; returns the signature its read must find and its index."""
        model = self.env.model
        self._check_slot(cycle, port)
        try:
            if sop:
                packet = model.start_packet(port, tc)
                if (self.env.link.level >> packet.queue) & 1:
                    self.starts_while_paused[packet.queue] = self.starts_while_paused.get(packet.queue, 0) + 1
            else:
                packet = model.in_progress[port]
                if packet is None:
                    self._fail(cycle, f"port {port} cell {cell} without egr_sop outside a packet")
            index = packet.emitted
            expected_cell = packet.cells[index]
            last = index == packet.ncells - 1
            seen = dict(cell=cell, sop=sop, eop=eop, len=length, tc=tc, ce=ce, tag=tag)
            expected = dict(cell=expected_cell, sop=int(index == 0), eop=int(last), len=packet.length,
                            tc=packet.tc, ce=packet.ce, tag=packet.tag(index).pack())
            if seen != expected:
                wrong = ", ".join(f"{name} {seen[name]} (expected {expected[name]})"
                                  for name in seen if seen[name] != expected[name])
                self._fail(cycle, f"port {port} queue {packet.queue} packet {packet.serial} cell {index}: {wrong}")
            model.emit_cell(port, cell)
        except ModelError as error:
            self._fail(cycle, f"port {port} cell {cell} tc {tc} sop {sop}: {error}")
        if self.keep_logs:
            self.emit_log.append((cycle, port, packet.queue, packet.serial, index))
        return (packet.serial, index), index

    # Quiet points

    def expected_drained(self):
        env = self.env
        mask = 0
        for port in range(NUM_PORTS):
            receiving = any(open_packet.packet is not None and open_packet.packet.port == port
                            for open_packet in env.model.open_packets())
            if env.model.port_idle(port) and env.egress.ports[port].outstanding == 0 and not receiving:
                mask |= 1 << port
        return mask

    async def check_quiet(self, queues=None, groups=None):
        """Every counter and status against the model; all differences in one error."""
        env = self.env
        apb = env.apb
        model = env.model
        problems = []

        def compare(what, seen, expected):
            if seen != expected:
                problems.append(f"{what}: read {seen}, expected {expected}")

        if queues is None:
            queues = range(NUM_QUEUES)
        if groups is None:
            groups = range(NUM_GROUPS)

        status = await apb.read_ok(regs.STATUS)
        compare("STATUS.INIT_DONE", status & regs.STATUS_INIT_DONE, regs.STATUS_INIT_DONE)
        compare("STATUS.POOL_EMPTY", status & regs.STATUS_POOL_EMPTY, 0)

        # Internal frees of failed and flushed packets take a while, so the count may still rise
        expected_free = model.expected_free()
        deadline = env.cycle + FREE_SETTLE_CYCLES
        free = await apb.read_ok(regs.FREE_CELLS)
        while free < expected_free and env.cycle < deadline:
            free = await apb.read_ok(regs.FREE_CELLS)
        compare("FREE_CELLS (free plus held plus queued plus at egress must be NUM_CELLS)",
                free, expected_free)

        for queue in queues:
            packets, resv, shared = await apb.read_stats_queue(queue)
            try:
                model.sync_pops(queue, packets)
            except ModelError as error:
                problems.append(f"queue {queue}: {error}")
                continue
            compare(f"queue {queue} (resv, shared)", (resv, shared), model.queue_counts(queue))

        for group in groups:
            compare(f"group {group} (resv, shared, headroom)", tuple(await apb.read_stats_group(group)),
                    model.group_counts(group))

        counters = [await apb.read_ok(regs.counter(index)) for index in range(regs.NUM_COUNTERS)]
        for name, seen, expected in zip(regs.COUNTER_NAMES, counters, model.event_counts()):
            compare(name, seen, expected)

        int_status = await apb.read_ok(regs.INT_STATUS)
        if env.lanes == 1:
            compare("INT_STATUS", f"0x{int_status:03x}", f"0x{model.status:03x}")
        else:
            expected = model.status | (regs.INT_WRONG_LANE if model.wrong_lane_status else 0)
            compare("INT_STATUS", f"0x{int_status:04x}", f"0x{expected:04x}")
            compare("CNT_WRONG_LANE", await apb.read_ok(regs.counter(regs.CNT_WRONG_LANE)),
                    model.events[WRONG_LANE])

        drained = await apb.read_ok(regs.PORT_DRAINED)
        compare("PORT_DRAINED", f"0x{drained:02x}", f"0x{self.expected_drained():02x}")

        flush_lo = await apb.read_ok(regs.FLUSH_DONE_LO)
        flush_hi = await apb.read_ok(regs.FLUSH_DONE_HI)
        compare("FLUSH_DONE", f"0x{flush_hi:08x}{flush_lo:08x}", "0x" + "f" * 16)

        env.check_pfc_idle(problems)

        if problems:
            raise ScoreboardError(f"quiet point at cycle {env.cycle}:\n  " + "\n  ".join(problems))
        env.log.info("quiet point at cycle %d: %d queues and %d groups match, %d cells free",
                     env.cycle, len(queues), len(groups), free)
