"""Checks of the two-lane reference model alone, without a simulator (pytest or run_all)."""
import random

from . import regs
from .ecn_draws import fit_two_lane_offsets, lfsr_sequence, two_lane_index
from .model import LOSSLESS_DROP, WRONG_LANE, Beat, RefModel
from .params import (MODE_4X100G, MODE_8X50G, Event, Mode, cells_of_len, line_rate_bytes_per_cycle,
                     mode_legal, reset_mode)
from .sched_model import half_sequence, slot_period

NUM_CELLS = 64


def _model(ports=0b1111):
    model = RefModel(NUM_CELLS, lanes=2)
    model.config.port_enable = ports
    model.config.ingress_pool = NUM_CELLS
    return model


class Lanes:
    """Beats of several packets, lane 0 before lane 1 in each cycle."""

    def __init__(self, model):
        self.model = model
        self.cycle = 0
        self.free = [cell for cell in range(NUM_CELLS)]

    def cells(self, count):
        taken, self.free = self.free[:count], self.free[count:]
        for cell in taken:
            self.model.on_alloc(cell)
        return taken

    def packet(self, length, **fields):
        cells = self.cells(max(1, cells_of_len(length)))
        return [Beat(cell=cell, sop=int(index == 0), eop=int(index == len(cells) - 1), length=length, **fields)
                for index, cell in enumerate(cells)]

    def run(self, lane0=(), lane1=()):
        """One beat per lane per cycle until both lists are sent; events per lane."""
        events = ([], [])
        lane0, lane1 = list(lane0), list(lane1)
        while lane0 or lane1:
            for lane, beats in ((0, lane0), (1, lane1)):
                if beats:
                    serial = beats[0].cell
                    events[lane].extend(self.model.on_beat(beats.pop(0), serial=serial, lane=lane,
                                                           cycle=self.cycle))
            self.cycle += 1
        return events


def test_modes_and_calendars():
    assert reset_mode(2) == MODE_4X100G and reset_mode(1) == Mode.M2X100G
    assert not mode_legal(Mode.M2X100G, 2) and mode_legal(MODE_4X100G, 2) and mode_legal(MODE_8X50G, 2)
    assert _model().config.mode == MODE_4X100G
    assert half_sequence(MODE_4X100G, 0) == [0, 2] and half_sequence(MODE_4X100G, 1) == [1, 3]
    assert half_sequence(MODE_8X50G, 1) == [1, 3, 5, 7]
    assert slot_period(MODE_4X100G, 2) == 2 and slot_period(MODE_8X50G, 2) == 4
    # 100 Gb/s at 384 MHz is 32.55 bytes per cycle, in either build
    assert abs(line_rate_bytes_per_cycle(MODE_4X100G, 2) - line_rate_bytes_per_cycle(Mode.M2X100G)) < 1e-9


def test_lane_one_counts_lane_zero_at_largest_charge():
    """A lane-0 packet dropped at the egress pool still counts for lane 1 of its cycle, and
    not for lane 1 of the next cycle."""
    model = _model()
    model.config.egress_pool = 10
    lanes = Lanes(model)
    big = lanes.packet(12 * 256, tc=1, src_port=0)
    small = lanes.packet(5 * 256, tc=2, src_port=1)
    events = lanes.run(big[:1], small[:1])
    assert events[0] == [Event.THRESHOLD] and events[1] == [Event.THRESHOLD], events
    lanes.run(big[1:], small[1:])

    big = lanes.packet(12 * 256, tc=1, src_port=0)
    events = lanes.run(big[:1])
    small = lanes.packet(5 * 256, tc=2, src_port=1)
    events += lanes.run((), small[:1])
    assert events[0] == [Event.THRESHOLD] and events[3] == [Event.ADMIT], events
    lanes.run(big[1:], small[1:])
    assert model.occ.egress_used() == 5


def test_admitted_lane_zero_counts_exactly():
    model = _model()
    model.config.egress_pool = 10
    lanes = Lanes(model)
    first = lanes.packet(6 * 256, src_port=0)
    second = lanes.packet(4 * 256, src_port=1, tc=3)
    events = lanes.run(first, second)
    assert events == ([Event.ADMIT], [Event.ADMIT]), events
    assert model.occ.egress_used() == 10


def test_reserved_split_is_exact():
    """The queue minimum's split selects on lane 0's outcome: a dropped lane-0 packet leaves
    the whole minimum to lane 1, an admitted one takes its share."""
    model = _model()
    queue = 2
    model.config.queue_min[queue] = 4
    model.config.egress_pool = 5
    lanes = Lanes(model)
    dropped = lanes.packet(10 * 256, tc=2, src_port=0)
    after = lanes.packet(3 * 256, tc=2, src_port=1)
    events = lanes.run(dropped, after)
    assert events[0] == [Event.THRESHOLD] and events[1] == [Event.ADMIT], events
    assert model.queue_counts(queue) == (3, 0)
    _, packet = max(model.packets.items())
    assert (packet.queue_resv, packet.queue_shared) == (3, 0)

    model = _model()
    model.config.queue_min[queue] = 4
    lanes = Lanes(model)
    events = lanes.run(lanes.packet(3 * 256, tc=2, src_port=0), lanes.packet(3 * 256, tc=2, src_port=1))
    assert events == ([Event.ADMIT], [Event.ADMIT]), events
    assert model.queue_counts(queue) == (4, 2)


def test_queue_limit_of_same_queue():
    """A dynamic queue limit: lane 1 to the same queue sees lane 0's shared cells even when
    lane 0 was dropped by its own group limit."""
    model = _model()
    queue = 1
    model.config.queue_alpha[queue] = 7  # limit equal to the free count
    model.config.egress_pool = 20
    model.config.group_alpha[0] = 0  # group 0 may hold free / 128, nothing here
    lanes = Lanes(model)
    events = lanes.run(lanes.packet(8 * 256, tc=1, src_port=0), lanes.packet(8 * 256, tc=1, src_port=1))
    # Lane 1 sees 8 cells used and 8 queued: 8 + 8 > 20 - 8
    assert events == ([Event.THRESHOLD], [Event.THRESHOLD]), events
    events = lanes.run((), lanes.packet(8 * 256, tc=1, src_port=1))
    assert events == ([], [Event.ADMIT]), events


def test_headroom_counts_in_ingress_pool_for_lane_one():
    model = _model()
    model.config.lossless[0] = 1
    model.config.headroom[0] = 20
    model.config.ingress_pool = 10
    model.config.group_alpha[0] = 0
    lanes = Lanes(model)
    events = lanes.run(lanes.packet(6 * 256, src_port=0, pri=0), lanes.packet(6 * 256, src_port=1, tc=1))
    # Lane 0 goes to headroom, lane 1 still sees its six cells in the ingress pool
    assert events == ([Event.ADMIT], [Event.THRESHOLD]), events
    assert model.group_counts(0) == (0, 0, 6)


def test_lane_zero_dropped_before_storm_counts_nothing():
    """A lane-0 first beat dropped for its length, its discard bit, its ports or its lane
    leaves lane 1 decided as if lane 0 had no first beat."""
    for fields in (dict(length=0), dict(length=12 * 256, discard=1), dict(length=12 * 256, port_mask=0b10000),
                   dict(length=12 * 256, src_port=1)):
        model = _model()
        model.config.egress_pool = 10
        lanes = Lanes(model)
        length = fields.pop("length")
        fields.setdefault("src_port", 0)
        first = lanes.packet(length, **fields)
        events = lanes.run(first[:1], lanes.packet(10 * 256, src_port=1, tc=1)[:1])
        assert events[1] == [Event.ADMIT], (fields, events)
        assert all(packet.pending_drop is None for packet in model.packets.values())


def test_lane_zero_reserved_cells_count_for_lane_one():
    """Lane 0's cells that its queue minimum takes still count in the egress and ingress
    pools for lane 1, while lane 1's own split sees them as reserved."""
    model = _model()
    model.config.queue_min[0] = 4
    model.config.egress_pool = 10
    lanes = Lanes(model)
    events = lanes.run(lanes.packet(4 * 256, src_port=0), lanes.packet(7 * 256, src_port=1, tc=1))
    assert events == ([Event.ADMIT], [Event.THRESHOLD]), events
    events = lanes.run((), lanes.packet(7 * 256, src_port=1, tc=1))
    assert events == ([], [Event.ADMIT]), events

    model = _model()
    model.config.queue_min[0] = 4
    model.config.ingress_pool = 10
    lanes = Lanes(model)
    events = lanes.run(lanes.packet(4 * 256, src_port=0), lanes.packet(7 * 256, src_port=1, tc=1))
    assert events == ([Event.ADMIT], [Event.THRESHOLD]), events

    # Same queue, lane 0 admitted and lane 1 still taking reserved cells: lane 1's queue count
    # takes lane 0's exact split, so its four reserved cells are not shared
    model = _model()
    model.config.queue_min[0] = 5
    model.config.queue_alpha[0] = 7
    model.config.egress_pool = 10
    lanes = Lanes(model)
    events = lanes.run(lanes.packet(4 * 256, src_port=0), lanes.packet(4 * 256, src_port=1))
    # Lane 1: 1 reserved and 3 shared, 0 + 3 <= limit 10 - 4
    assert events == ([Event.ADMIT], [Event.ADMIT]), events
    assert model.queue_counts(0) == (5, 3), model.queue_counts(0)


def test_lane_zero_first_beat_failure_counts_for_lane_one():
    """A lane-0 packet that fails at its own first beat is never charged, yet lane 1 of its
    cycle counts it at its largest charge and takes the reserved cells it left."""
    model = _model()
    model.config.egress_pool = 10
    lanes = Lanes(model)
    single = [Beat(cell=lanes.cells(1)[0], sop=1, eop=1, length=5 * 256, src_port=0)]
    events = lanes.run(single, lanes.packet(6 * 256, src_port=1, tc=1))
    assert events == ([Event.ADMIT, Event.CELL_COUNT], [Event.THRESHOLD]), events
    assert model.occ.egress_used() == 0 and model.occ.ingress_used() == 0 and not model.owner

    model = _model()
    model.config.queue_min[0] = 3
    model.config.queue_min[1] = 3
    lanes = Lanes(model)
    lanes.run((), lanes.packet(5 * 256, src_port=1, tc=1))
    model.config.queue_min[1] = 6
    lone = [Beat(cell=lanes.cells(1)[0], sop=1, eop=1, length=512, src_port=2, tc=1)]
    lanes.run(lone)
    assert model.queue_counts(1) == (3, 2)
    first = [Beat(cell=lanes.cells(1)[0], sop=1, eop=1, length=512, src_port=0)]
    events = lanes.run(first, lanes.packet(512, src_port=1))
    assert events == ([Event.ADMIT, Event.CELL_COUNT], [Event.ADMIT]), events
    assert model.queue_counts(0) == (2, 0)


def test_lane_one_does_not_see_lane_zero_reversal():
    """A sop inside on lane 0 reverses its open packet in the cycle of lane 1's decision,
    which still counts the reversed cells."""
    model = _model()
    model.config.egress_pool = 12
    lanes = Lanes(model)
    failing = lanes.packet(6 * 256, src_port=0)
    lanes.run(failing[:2])
    closer = lanes.packet(256, src_port=2)
    events = lanes.run(closer, lanes.packet(6 * 256, src_port=1, tc=1))
    assert events == ([Event.SOP_INSIDE, Event.ADMIT], [Event.THRESHOLD]), events
    assert model.occ.egress_used() == 1
    events = lanes.run((), lanes.packet(6 * 256, src_port=1, tc=1))
    assert events == ([], [Event.ADMIT]), events

def test_release_seen_two_cycles_later():
    """The counts drop at the release, while a first beat accepted in cycle t is decided
    with the releases up to t - 2."""
    model = _model()
    model.config.ingress_pool = 4
    lanes = Lanes(model)
    model.release_clock = lambda: lanes.cycle
    lanes.run([beat for _ in range(4) for beat in lanes.packet(256)])
    packet = model.start_packet(0, 0)
    model.emit_cell(0, packet.cells[0])
    model.on_release(packet.cells[0], packet.tag(0).pack())
    assert model.occ.group_shared[0] == 3
    outcomes = [lanes.run(lanes.packet(256, src_port=2))[0] for _ in range(3)]
    assert outcomes == [[Event.THRESHOLD], [Event.THRESHOLD], [Event.ADMIT]], outcomes

def test_wrong_lane():
    model = _model()
    lanes = Lanes(model)
    wrong = lanes.packet(3 * 256, src_port=2)
    events = lanes.run((), wrong)
    assert events == ([], [WRONG_LANE]), events
    assert model.wrong_lane_status and model.events[WRONG_LANE] == 1
    assert not model.owner and model.occ.egress_used() == 0
    model.clear_status(regs.INT_STATUS_MASK)
    assert model.wrong_lane_status
    model.clear_status(~0)
    assert not model.wrong_lane_status


def test_lanes_keep_their_own_packets():
    """Beats of two packets interleave over the lanes without breaking either."""
    model = _model()
    lanes = Lanes(model)
    events = lanes.run(lanes.packet(3 * 256, src_port=0), lanes.packet(2 * 256, src_port=3))
    assert events == ([Event.ADMIT], [Event.ADMIT]), events
    assert [len(queue) for queue in model.pending][:1] == [2]


def test_append_order():
    """Appends follow the last beat, lane 0 first in a cycle, whatever the decision order."""
    model = _model()
    lanes = Lanes(model)
    long_packet = lanes.packet(3 * 256, src_port=1)
    short = lanes.packet(256, src_port=0)
    lanes.run(short[:0], long_packet[:1])
    lanes.run(short, long_packet[1:2])
    pair = (lanes.packet(256, src_port=0), long_packet[2:])
    lanes.run(*pair)
    order = [packet.serial for packet in model.pending[0]]
    assert order == [short[0].cell, pair[0][0].cell, long_packet[0].cell], order
    assert [packet.lane for packet in model.pending[0]] == [0, 0, 1]


def test_one_lane_signature_unchanged():
    model = RefModel(NUM_CELLS)
    assert model.lanes == 1 and model.config.mode == Mode.M2X100G
    model.config.port_enable = 0b11
    model.config.ingress_pool = NUM_CELLS
    cell = 5
    model.on_alloc(cell)
    # The one-lane build has no wrong lane: source port 1 on the only lane is admitted
    assert model.on_beat(Beat(cell=cell, src_port=1)) == [Event.ADMIT]
    assert model.pending[0][0].lane == 0


def test_two_lane_draws():
    """Outcomes drawn with lane 1 on the second value fit one offset; the same outcomes do
    not fit a model in which both lanes take one value."""
    sequence = lfsr_sequence()
    rng = random.Random(5)
    offset = 7
    outcomes = []
    for _ in range(200):
        cycle = rng.randrange(100, 40_000)
        for lane in (0, 1):
            draw = sequence[two_lane_index(cycle, offset, 3, lane)]
            outcomes.append((cycle, 3, lane, 32768, draw < 32768))
    assert fit_two_lane_offsets(outcomes, sequence) == [offset]
    same_value = [(cycle, port, 0, probability, happened)
                  for cycle, port, lane, probability, happened in outcomes]
    assert not fit_two_lane_offsets(same_value, sequence)
    agree = sum(1 for index in range(0, len(outcomes), 2) if outcomes[index][4] == outcomes[index + 1][4])
    assert 60 < agree < 140, agree


def test_agents_on_a_stub_block():
    """Lane drivers, half monitors and release lanes against the stand-in block: every good
    packet leaves in append order on its half, and the wrong-lane one is dropped."""
    from .stub_block import StubEnv
    from .traffic import PacketFactory, on_lane

    for mode in (MODE_4X100G, MODE_8X50G):
        for release_lanes in ("spread", "random", 1):
            env = StubEnv(mode, seed=3, cell_width=11)
            env.egress.release_lanes = release_lanes
            env.egress.release_delay = (1, 6)
            rng = random.Random(4)
            factory = PacketFactory()
            ports = 4 if mode == MODE_4X100G else 8
            for _ in range(300):
                env.ingress.send(factory.packet(rng.randint(1, 1200), port=rng.randrange(ports),
                                                tc=rng.randrange(8), src_port=rng.randrange(8)))
            env.ingress.send(on_lane(factory.packet(300, port=1, src_port=2), 1))
            env.run(6_000)
            assert env.ingress.idle() and env.model.idle() and env.egress.idle(), env.model.pending
            assert env.model.events[WRONG_LANE] == 1 and env.block.dropped_wrong_lane == 1
            assert env.model.events[Event.ADMIT] == 300
            assert env.model.expected_free() == len(env.block.free) == env.num_cells - len(env.ingress.held)
            assert all(stats.beats for stats in env.ingress.lane_stats)
            assert all(env.egress.half_emitted)
            assert all(env.egress.lane_releases) or release_lanes == 1



def test_stub_with_lane_order_swapped_is_caught():
    """The same stand-in, but appending lane 1 before lane 0 in a cycle: two packets of one
    queue with their last beats in one cycle leave in the wrong order, which the scoreboard
    must report."""
    from .scoreboard import ScoreboardError
    from .stub_block import StubBlock, StubEnv
    from .traffic import PacketFactory, delayed

    class Swapped(StubBlock):
        def commit(self):
            valid = self.dut.enq_valid.stored
            self.dut.enq_valid.stored = 0
            super().commit()
            self.dut.enq_valid.stored = valid
            for lane in reversed(range(self.lanes)):
                if (valid >> lane) & 1:
                    self._beat(lane)

    env = StubEnv(MODE_4X100G, seed=5)
    env.block = Swapped(env.dut, env.cell_width, MODE_4X100G)
    factory = PacketFactory()
    for index in range(4):
        env.ingress.send(delayed(factory.packet(64, port=0, src_port=0), 10 + index))
        env.ingress.send(delayed(factory.packet(64, port=0, src_port=1), 10 + index))
    try:
        env.run(200)
    except ScoreboardError:
        return
    raise AssertionError("lane 1 appended ahead of lane 0 in one cycle went unnoticed")


# Multicast on two lanes

class McastLanes(Lanes):
    """Lanes into the multicast model, whose clock follows the beats' cycle."""

    def __init__(self, ports=0b1111):
        from .multicast import McastModel
        model = McastModel(NUM_CELLS, clock=lambda: self.cycle, lanes=2)
        model.config.port_enable = ports
        model.config.ingress_pool = NUM_CELLS
        super().__init__(model)

    def emit(self, port, tc, cells):
        """Start and emit one packet of a queue; returns it with its tags."""
        self.model.start_cell = cells[0]
        packet = self.model.start_packet(port, tc)
        tags = []
        for index, cell in enumerate(cells):
            self.model.emit_cell(port, cell)
            tags.append(packet.tag(index))
        return packet, tags


def _cells(beats):
    return [beat.cell for beat in beats]


def test_lane_one_counts_lane_zero_replica_ids():
    """A lane-0 multicast packet dropped by its group check still holds one id per port of
    its mask for lane 1 of its cycle."""
    lanes = McastLanes()
    model = lanes.model
    model.config.mc_id_pool = 5
    model.config.group_alpha[0] = 0
    dropped = lanes.packet(256, port_mask=0b1111, src_port=0, pri=0)
    pair = lanes.packet(256, port_mask=0b0011, src_port=1, pri=0, tc=1)
    events = lanes.run(dropped, pair)
    assert events == ([Event.THRESHOLD], [Event.MCAST]), events
    assert model.ids_used() == 0
    events = lanes.run((), lanes.packet(256, port_mask=0b0011, src_port=1, pri=0, tc=1))
    assert events == ([], [Event.ADMIT]), events
    assert model.ids_used() == 2


def test_lane_one_counts_lane_zero_ids_beyond_its_charge():
    """An admitted lane-0 packet that kept two of its four ports counts four ids for lane 1."""
    lanes = McastLanes()
    model = lanes.model
    model.config.mc_id_pool = 5
    model.config.egress_pool = 2
    model.config.lossless[1] = 1
    kept_two = lanes.packet(256, port_mask=0b1111, src_port=0, pri=0)
    lossless = lanes.packet(256, port_mask=0b1100, src_port=1, pri=0, tc=1)
    events = lanes.run(kept_two, lossless)
    # Lane 0 keeps ports 0 and 1 in the egress pool; lane 1 sees 2 + 2 + 2 ids > 5
    assert events == ([Event.ADMIT], [LOSSLESS_DROP]), events
    assert [packet.queues for packet in model.mcast.values()] == [[0, 8]] and model.ids_used() == 2
    events = lanes.run((), lanes.packet(256, port_mask=0b1100, src_port=1, pri=0, tc=1))
    assert events == ([], [Event.ADMIT]), events
    assert model.ids_used() == 4


def test_lane_one_counts_lane_zero_egress_times_ports():
    lanes = McastLanes()
    model = lanes.model
    model.config.egress_pool = 15
    model.config.group_alpha[0] = 0
    dropped = lanes.packet(3 * 256, port_mask=0b1111, src_port=0, pri=0)
    unicast = lanes.packet(4 * 256, port_mask=0b0010, src_port=1, tc=2)
    events = lanes.run(dropped[:1], unicast[:1])
    # 3 cells x 4 ports + 4 > 15
    assert events == ([Event.THRESHOLD], [Event.THRESHOLD]), events
    lanes.run(dropped[1:], unicast[1:])
    events = lanes.run((), lanes.packet(4 * 256, port_mask=0b0010, src_port=1, tc=2))
    assert events == ([], [Event.ADMIT]), events


def test_lane_one_queue_limit_beside_lane_zero_multicast():
    """Lane 1's queue sees lane 0's cells when lane 0's mask reaches that queue."""
    lanes = McastLanes()
    model = lanes.model
    queue = 1 * 8 + 0
    model.config.queue_alpha[queue] = 0
    model.config.egress_pool = 256
    model.config.group_alpha[0] = 0
    dropped = lanes.packet(256, port_mask=0b0011, src_port=0, pri=0)
    unicast = lanes.packet(256, port_mask=0b0010, src_port=1)
    # Limit (256 - 2 - 1) / 128 = 1 cell: lane 0's replica on queue 8 leaves no room
    events = lanes.run(dropped, unicast)
    assert events == ([Event.THRESHOLD], [Event.THRESHOLD]), events
    events = lanes.run((), lanes.packet(256, port_mask=0b0010, src_port=1))
    assert events == ([], [Event.ADMIT]), events


def test_replicators_per_lane():
    """Each lane's replicas keep their own order, and either lane's may lead the other."""
    from .model import ModelError

    lanes = McastLanes()
    model = lanes.model
    first = lanes.packet(256, port_mask=0b0011, src_port=0)
    lanes.run(first)
    other = lanes.packet(256, port_mask=0b0011, src_port=1)
    lanes.run((), other)
    later = lanes.packet(256, port_mask=0b0011, src_port=2)
    lanes.run(later)
    assert [packet.lane for packet in model.mcast.values()] == [0, 1, 0]
    # Lane 0's later packet ahead of its earlier one is wrong
    model.start_cell = later[0].cell
    try:
        model.start_packet(0, 0)
    except ModelError:
        pass
    else:
        raise AssertionError("lane 0's replicas out of their order not caught")
    model.in_progress[0] = None
    # Lane 1's packet ahead of lane 0's older one is allowed
    for port in (0, 1):
        for beats in (other, first, later):
            replica, _ = lanes.emit(port, 0, _cells(beats))
            assert replica.cells == _cells(beats)
    assert model.replication_end() is not None


def test_spare_cycles_per_lane():
    lanes = McastLanes()
    model = lanes.model
    lanes.run(lanes.packet(256, port_mask=0b0001, src_port=0), lanes.packet(256, port_mask=0b0010, src_port=1))
    lanes.run(lanes.packet(256, port_mask=0b0001, src_port=0))
    first = 4
    assert model.spare_cycles(first, first + 1, lane=0) == 0
    assert model.spare_cycles(first, first + 1, lane=1) == 1


def test_same_cycle_unicast_and_replica():
    """Last beats in one cycle: lane 0's unicast append leads lane 1's replicas, while lane 0's
    replica may lead or follow lane 1's unicast packet."""
    from .model import ModelError

    lanes = McastLanes()
    model = lanes.model
    unicast = lanes.packet(256, port_mask=0b0001, src_port=0)
    mcast = lanes.packet(256, port_mask=0b0011, src_port=1)
    lanes.run(unicast, mcast)
    model.start_cell = mcast[0].cell
    try:
        model.start_packet(0, 0)
    except ModelError:
        pass
    else:
        raise AssertionError("lane 1's replica ahead of lane 0's unicast packet of its cycle not caught")
    model.in_progress[0] = None

    lanes = McastLanes()
    model = lanes.model
    mcast = lanes.packet(256, port_mask=0b0011, src_port=0)
    unicast = lanes.packet(256, port_mask=0b0001, src_port=1)
    lanes.run(mcast, unicast)
    for beats in (mcast, unicast):
        packet, _ = lanes.emit(0, 0, _cells(beats))
        assert packet.cells == _cells(beats)


def test_same_cell_released_on_both_lanes():
    """Two replicas of one cell back in one cycle: lane 0's release counts first and lane 1's
    frees the cell."""
    lanes = McastLanes()
    model = lanes.model
    beats = lanes.packet(2 * 256, port_mask=0b0011, src_port=0)
    lanes.run(beats)
    cells = _cells(beats)
    tags = [lanes.emit(port, 0, cells)[1] for port in (0, 1)]
    free = model.expected_free()
    model.on_release(cells[0], tags[0][0].pack())
    assert model.expected_free() == free and model.owner[cells[0]][0] == "packet"
    model.on_release(cells[0], tags[1][0].pack())
    assert model.expected_free() == free + 1 and cells[0] not in model.owner
    for index in (0, 1):
        model.on_release(cells[1], tags[index][1].pack())
    assert not model.mcast and cells[1] not in model.owner


def test_two_lane_reset_values():
    from .partition import reset_ingress_pool
    from .regs import register_list

    assert reset_ingress_pool(16_384, 2) == 15_438 and reset_ingress_pool(2_048, 2) == 1_102
    assert reset_ingress_pool(16_384) == 16_384 - 473
    two_lane = {reg.name: reg for reg in register_list(16_384, 2)}
    one_lane = {reg.name: reg for reg in register_list(16_384)}
    assert two_lane["MODE"].reset == 1 and one_lane["MODE"].reset == 0
    assert two_lane["INGRESS_POOL"].reset == 15_438
    assert "CNT_WRONG_LANE" in two_lane and "CNT_WRONG_LANE" not in one_lane
    model = RefModel(2_048, lanes=2)
    assert model.config.ingress_pool == 1_102 and model.config.mode == MODE_4X100G


def test_wrong_lane_counts_stream_drops():
    """A wrong-lane multicast packet counts one stream drop on each port of its mask that is
    up, and a port-down drop on the others."""
    from types import SimpleNamespace

    from .counters import Q_DROP_PORT_DOWN, Q_DROP_STREAM, QueueCounters

    lanes = McastLanes(ports=0b0111)
    counters = QueueCounters(SimpleNamespace(model=lanes.model, cycle=0))
    events = lanes.run((), lanes.packet(600, port_mask=0b1110, tc=5, src_port=4))
    assert events == ([], [WRONG_LANE]), events
    assert [counters.counts[port * 8 + 5][Q_DROP_STREAM] for port in range(4)] == [0, 1, 1, 0]
    assert counters.counts[3 * 8 + 5][Q_DROP_PORT_DOWN] == 1
    events = lanes.run(lanes.packet(600, port_mask=0b0001, src_port=1))
    assert events == ([WRONG_LANE], []), events
    assert counters.counts[0][Q_DROP_STREAM] == 1 and lanes.model.events[WRONG_LANE] == 2
    assert counters.cross_check() == [], counters.cross_check()



def _multicast_on_stub(mode, seed, cell_width=11, block=None, packets=160):
    """Multicast across both halves with unicast between, on both lanes, released on both
    lanes after a fixed delay so that the replicas of one cell often come back together."""
    from .stub_block import StubEnv
    from .traffic import PacketFactory

    env = StubEnv(mode, seed=seed, cell_width=cell_width, multicast=True)
    if block is not None:
        env.block = block(env.dut, cell_width, mode)
    env.model.config.egress_pool = 1 << 14
    env.ingress.lane_gap_prob = [0.6, 0.6]
    env.egress.release_delay = (6, 6)
    ports = 4 if mode == MODE_4X100G else 8
    masks = [mask & ((1 << ports) - 1) for mask in (0x03, 0x0C, 0x05, 0x0A, 0xFF, 0x81, 0x3C, 0x06)]
    masks = [mask for mask in masks if mask]
    rng = random.Random(seed)
    factory = PacketFactory()
    for index in range(packets):
        if rng.random() < 0.6:
            plans = factory.packet(rng.randint(1, 2000), port_mask=masks[index % len(masks)], tc=rng.randrange(8),
                                   src_port=rng.randrange(8), pri=rng.randrange(8))
        else:
            plans = factory.packet(rng.randint(1, 2000), port=rng.randrange(ports), tc=rng.randrange(8),
                                   src_port=rng.randrange(8), pri=rng.randrange(8))
        env.ingress.send(plans)
    pairs = 0
    for _ in range(12_000):
        env.step()
        dut = env.dut
        mask = (1 << cell_width) - 1
        if dut.rel_valid.stored == 0b11 and dut.rel_cell.stored & mask == dut.rel_cell.stored >> cell_width:
            pairs += 1
    return env, pairs


def test_multicast_on_a_stub_block():
    """Every replica leaves on its own half, each lane's replicas in their order, and every
    cell is freed once, at its last release, also when two come back in one cycle."""
    for mode in (MODE_4X100G, MODE_8X50G):
        env, pairs = _multicast_on_stub(mode, seed=21)
        model = env.model
        assert env.ingress.idle() and model.idle() and env.egress.idle(), model.pending
        assert not model.mcast and model.mcast_stats["admitted"] > 50, model.mcast_stats
        assert model.expected_free() == len(env.block.free) == env.num_cells - len(env.ingress.held)
        assert all(env.egress.half_emitted) and all(env.egress.lane_releases)
        assert pairs > 20, pairs


def test_stub_freeing_at_first_release_is_caught():
    """The stand-in freeing a multicast cell at its first release hands it out again while
    other replicas still hold it, which the model must report."""
    from .model import ModelError
    from .stub_block import StubBlock

    class Early(StubBlock):
        def __init__(self, *args, **kwargs):
            super().__init__(*args, **kwargs)
            self.freed_early = set()

        def _release(self, cell):
            if cell not in self.releases_left:
                self.free.append(cell)
            elif cell not in self.freed_early:
                # Offered again soon, before the other replicas are back
                self.freed_early.add(cell)
                self.free.insert(min(12, len(self.free)), cell)
            else:
                self.releases_left[cell] -= 1
                if self.releases_left[cell] == 1:
                    del self.releases_left[cell]
                    self.freed_early.discard(cell)

    try:
        _multicast_on_stub(MODE_8X50G, seed=22, cell_width=8, block=Early, packets=80)
    except ModelError:
        return
    raise AssertionError("a multicast cell freed at its first release went unnoticed")


def test_lane_one_multicast_beside_lane_zero_bad_length():
    """Lane 0's bad length counts nothing, so a lane-1 multicast packet that fills the
    egress pool keeps both its replicas."""
    lanes = McastLanes()
    model = lanes.model
    model.config.egress_pool = 6
    events = lanes.run(lanes.packet(0, src_port=0), lanes.packet(3 * 256, port_mask=0b0011, src_port=1))
    assert events == ([Event.BAD_LEN], [Event.ADMIT]), events
    (packet,) = model.mcast.values()
    assert not packet.maybe_dropped and packet.queues == [0, 8]


def test_lane_one_counts_lane_zero_storm_ports_and_first_beat_failure():
    """A lane-0 multicast packet that fails at its own first beat takes no ids and no cells,
    yet lane 1 counts one id per port of its mask."""
    lanes = McastLanes()
    model = lanes.model
    model.config.mc_id_pool = 5
    single = [Beat(cell=lanes.cells(1)[0], sop=1, eop=1, length=512, port_mask=0b1111, src_port=0)]
    events = lanes.run(single, lanes.packet(256, port_mask=0b0011, src_port=1, tc=1))
    assert events == ([Event.ADMIT, Event.CELL_COUNT], [Event.MCAST]), events
    assert model.ids_used() == 0 and model.occ.egress_used() == 0 and not model.mcast


def test_stub_reoffering_early_is_caught():
    """The stand-in offering a released address again in the next cycle breaks t + 5."""
    from .model import ModelError
    from .stub_block import StubBlock, StubEnv
    from .traffic import PacketFactory

    class Eager(StubBlock):
        def _release(self, cell):
            self.free.appendleft(cell)

    env = StubEnv(MODE_4X100G, seed=6, cell_width=8)
    env.block = Eager(env.dut, env.cell_width, MODE_4X100G)
    env.egress.release_delay = (1, 1)
    env.ingress.max_hold = 2
    factory = PacketFactory()
    for index in range(40):
        env.ingress.send(factory.packet(64, port=index % 4, src_port=index % 8))
    try:
        env.run(400)
    except ModelError as error:
        assert "offered on stream" in str(error), error
        return
    raise AssertionError("an address offered one cycle after its release went unnoticed")


def test_port_receiving_on_either_lane():
    lanes = McastLanes()
    model = lanes.model
    first = lanes.packet(3 * 256, port_mask=0b0110, src_port=1)
    lanes.run((), first[:1])
    assert [model.port_receiving(port) for port in range(4)] == [False, True, True, False]
    other = lanes.packet(2 * 256, port_mask=0b1000, src_port=0)
    lanes.run(other[:1], first[1:2])
    assert model.port_receiving(3) and model.port_receiving(1)
    lanes.run(other[1:], first[2:])
    assert not any(model.port_receiving(port) for port in range(4))


def test_lane_one_arrival_counts_lane_zero_for_xoff():
    """Lane 1's arrival at the PFC generator sees lane 0's packet at its largest charge in
    the ingress pool, so XOFF may follow from either count."""
    from .params import group_of

    model = _model()
    model.config.ingress_pool = 24
    model.config.group_alpha[0] = 0
    group = group_of(1, 0)
    model.config.group_alpha[group] = 7
    model.config.lossless[1] = 1
    lanes = Lanes(model)
    events = lanes.run(lanes.packet(12 * 256, src_port=0), lanes.packet(8 * 256, src_port=1, tc=1))
    assert events == ([Event.THRESHOLD], [Event.ADMIT]), events
    assert model.group_counts(group) == (0, 8, 0) and model.xoff[group] == {False, True}, model.xoff[group]

    model = _model()
    model.config.ingress_pool = 24
    model.config.group_alpha[group] = 7
    model.config.lossless[1] = 1
    lanes = Lanes(model)
    lanes.run((), lanes.packet(8 * 256, src_port=1, tc=1))
    assert model.xoff[group] == {False}, model.xoff[group]

TESTS = [test_modes_and_calendars, test_lane_one_counts_lane_zero_at_largest_charge,
         test_admitted_lane_zero_counts_exactly, test_reserved_split_is_exact, test_queue_limit_of_same_queue,
         test_headroom_counts_in_ingress_pool_for_lane_one, test_lane_zero_dropped_before_storm_counts_nothing,
         test_lane_zero_reserved_cells_count_for_lane_one, test_lane_zero_first_beat_failure_counts_for_lane_one,
         test_lane_one_does_not_see_lane_zero_reversal,
         test_wrong_lane, test_lanes_keep_their_own_packets, test_append_order, test_one_lane_signature_unchanged,
         test_two_lane_draws, test_agents_on_a_stub_block,
         test_stub_with_lane_order_swapped_is_caught, test_lane_one_counts_lane_zero_replica_ids,
         test_lane_one_counts_lane_zero_ids_beyond_its_charge, test_lane_one_counts_lane_zero_egress_times_ports,
         test_lane_one_queue_limit_beside_lane_zero_multicast, test_replicators_per_lane, test_spare_cycles_per_lane,
         test_same_cycle_unicast_and_replica, test_same_cell_released_on_both_lanes, test_two_lane_reset_values,
         test_wrong_lane_counts_stream_drops, test_multicast_on_a_stub_block,
         test_stub_freeing_at_first_release_is_caught, test_lane_one_multicast_beside_lane_zero_bad_length,
         test_lane_one_counts_lane_zero_storm_ports_and_first_beat_failure,
         test_stub_reoffering_early_is_caught, test_port_receiving_on_either_lane,
         test_lane_one_arrival_counts_lane_zero_for_xoff, test_release_seen_two_cycles_later]


def run_all():
    for test in TESTS:
        test()
    return len(TESTS)


if __name__ == "__main__":
    print(f"{run_all()} two-lane model checks passed")
