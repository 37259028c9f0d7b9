"""Multicast reference model checks, run without driving the block."""
import cocotb

from ltm_env import regs
from ltm_env.model import LOSSLESS_DROP, Beat, ModelError
from ltm_env.multicast import McastModel, Replica
from ltm_env.params import Event, Mode, Tag, group_of, queue_of

NUM_CELLS = 2048


class Clock:
    def __init__(self):
        self.cycle = 100

    def __call__(self):
        return self.cycle


def _model(ports=0xFF, mode=Mode.M8X25G):
    clock = Clock()
    model = McastModel(NUM_CELLS, clock=clock)
    model.config.mode = mode
    model.config.port_enable = ports
    return model, clock


def _send(model, clock, length, gap=1, **fields):
    cells = [cell for cell in range(NUM_CELLS) if cell not in model.owner][:max(1, (length + 255) // 256)]
    for cell in cells:
        model.on_alloc(cell)
    events = []
    for index, cell in enumerate(cells):
        clock.cycle += gap
        events += model.on_beat(Beat(cell=cell, sop=int(index == 0), eop=int(index == len(cells) - 1),
                                     length=length, **fields))
    return events, cells


def _set(model, settings):
    for addr, value in settings:
        assert model.register_write(addr, value), hex(addr)
    model.commit()


def _emit(model, port, tc, cells):
    """Start, emit every cell of the next packet of a queue; returns the tags seen."""
    model.start_cell = cells[0]
    packet = model.start_packet(port, tc)
    tags = []
    for index, cell in enumerate(cells):
        model.emit_cell(port, cell)
        tags.append(packet.tag(index))
    return packet, tags


def _release(model, cells, tags):
    for cell, tag in zip(cells, tags):
        model.on_release(cell, tag.pack())


def test_mask_reduction():
    model, clock = _model(ports=0b0111, mode=Mode.M4X50G)
    # Ports 3 (disabled) and 5 (outside the mode) are taken out
    events, _ = _send(model, clock, 100, port_mask=0b101000)
    assert events == [Event.PORT_DOWN]
    events, cells = _send(model, clock, 600, port_mask=0b101100, tc=4)
    assert events == [Event.ADMIT] and model.mcast_stats["one_port_left"] == 1
    assert isinstance(model.pending[queue_of(2, 4)][0], object) and not model.mcast
    packet, tags = _emit(model, 2, 4, cells)
    assert all(tag.mcast == 0 and tag.rcount_m1 == 0 for tag in tags)
    events, _ = _send(model, clock, 64, port_mask=0b011, discard=1)
    assert events == [Event.DISCARD]
    events, _ = _send(model, clock, 0, port_mask=0b011)
    assert events == [Event.BAD_LEN]


def test_one_port_left_takes_queue_minimum():
    model, clock = _model(ports=0b01, mode=Mode.M2X100G)
    _set(model, [(regs.q_min(queue_of(0, 1)), 2)])
    events, cells = _send(model, clock, 700, port_mask=0b11, tc=1)
    assert events == [Event.ADMIT]
    assert model.queue_counts(queue_of(0, 1)) == (2, 1)
    _, tags = _emit(model, 0, 1, cells)
    assert [tag.resv for tag in tags] == [1, 1, 0]


def test_replicas_charged_and_freed_at_last_release():
    model, clock = _model()
    events, cells = _send(model, clock, 700, port_mask=0b1001_0010, tc=3, src_port=2, pri=5)
    assert events == [Event.ADMIT]
    group = group_of(2, 5)
    queues = [queue_of(port, 3) for port in (1, 4, 7)]
    assert [model.queue_counts(queue) for queue in queues] == [(0, 3)] * 3
    assert model.group_counts(group) == (0, 3, 0)
    assert model.expected_free() == NUM_CELLS - 3
    releases = []
    for port in (4, 1, 7):
        replica, tags = _emit(model, port, 3, cells)
        assert isinstance(replica, Replica)
        assert all(tag == Tag(mcast=1, rcount_m1=2, src_port=2, pri=5, resv=0) for tag in tags)
        releases.append(tags)
    assert [model.queue_counts(queue) for queue in queues] == [(0, 0)] * 3
    _release(model, cells, releases[0])
    _release(model, cells, releases[1])
    assert model.expected_free() == NUM_CELLS - 3 and model.group_counts(group) == (0, 3, 0)
    try:
        model.on_alloc(cells[0])
    except ModelError:
        pass
    else:
        raise AssertionError("cell handed out before its last release not caught")
    _release(model, cells, releases[2])
    assert model.expected_free() == NUM_CELLS and model.group_counts(group) == (0, 0, 0)
    assert not model.mcast and model.idle()
    try:
        model.on_release(cells[0], releases[2][0].pack())
    except ModelError:
        return
    raise AssertionError("a fourth release not caught")


def test_append_order():
    model, clock = _model()
    # Unicast A ends before the multicast packet M, unicast B after it
    _, first = _send(model, clock, 64, port_mask=0b10, tc=0)
    _, mcast = _send(model, clock, 64, port_mask=0b11, tc=0)
    _, later = _send(model, clock, 64, port_mask=0b10, tc=0)
    # B may leave ahead of M's replica, but M never ahead of A
    model.start_cell = mcast[0]
    try:
        model.start_packet(1, 0)
    except ModelError:
        pass
    else:
        raise AssertionError("replica ahead of an older unicast packet not caught")
    model.start_cell = None
    model.in_progress[1] = None
    for cells in (first, later, mcast):
        packet, _ = _emit(model, 1, 0, cells)
        assert packet.cells[0] == cells[0]


def test_single_replica_and_none_by_thresholds():
    model, clock = _model()
    _set(model, [(regs.EGRESS_POOL, 1000), (regs.q_alpha(queue_of(0, 2)), 0), (regs.q_min(queue_of(1, 2)), 4)])
    # Queue 2 allows 7 shared cells, queue 10 has no limit: one replica, all shared, mcast clear
    events, cells = _send(model, clock, 10 * 256, port_mask=0b11, tc=2)
    assert events == [Event.ADMIT] and model.mcast_stats["single_replica"] == 1
    assert model.queue_counts(queue_of(1, 2)) == (0, 10) and model.queue_counts(queue_of(0, 2)) == (0, 0)
    _, tags = _emit(model, 1, 2, cells)
    assert all(tag.mcast == 0 and tag.resv == 0 for tag in tags)
    # No pool room for 2,000 cells: no replica
    events, _ = _send(model, clock, 4 * 256, port_mask=0b1100, tc=2)
    assert events == [Event.ADMIT]
    _set(model, [(regs.EGRESS_POOL, 2)])
    events, _ = _send(model, clock, 4 * 256, port_mask=0b1100, tc=2)
    assert events == [Event.THRESHOLD]


def test_group_check_and_headroom():
    model, clock = _model()
    group = group_of(3, 1)
    _set(model, [(regs.INGRESS_POOL, 1000), (regs.g_alpha(group), 0), (regs.g_headroom(group), 30)])
    events, _ = _send(model, clock, 10 * 256, port_mask=0b11, src_port=3, pri=1)
    assert events == [Event.THRESHOLD]
    _set(model, [(regs.lossless(3), 1 << 1), (regs.EGRESS_POOL, 1)])
    # Lossless: headroom, every replica kept whatever the queue checks say
    events, _ = _send(model, clock, 10 * 256, port_mask=0b111, src_port=3, pri=1)
    assert events == [Event.ADMIT]
    assert model.group_counts(group) == (0, 0, 10)
    assert [model.queue_counts(queue_of(port, 0)) for port in range(3)] == [(0, 10)] * 3
    events, _ = _send(model, clock, 30 * 256, port_mask=0b11, src_port=3, pri=1)
    assert events == [LOSSLESS_DROP]


def test_doubtful_packets():
    model, clock = _model()
    _set(model, [(regs.MC_ID_POOL, 4)])
    _, first = _send(model, clock, 64, port_mask=0b11)
    _, second = _send(model, clock, 64, port_mask=0b11)
    # Full pool: the third waits on a pop the model has not seen
    _, third = _send(model, clock, 64, port_mask=0b11)
    packets = sorted(model.mcast.values(), key=lambda packet: packet.pid)
    assert [packet.maybe_dropped for packet in packets] == [False, False, True]
    assert packets[2].drop_kind == Event.MCAST and model.ids_used() == 6
    # Its cell handed out again shows it was dropped, and its charge goes back
    model.on_alloc(third[0])
    assert model.events[Event.MCAST] == 1 and model.events[Event.ADMIT] == 2
    assert model.ids_used() == 4 and model.group_counts(0) == (0, 2, 0)
    # A pop seen just now may not be counted yet by the next decision
    _emit(model, 0, 0, first)
    model.in_progress[0] = None
    assert model.ids_used() == 3
    _, fourth = _send(model, clock, 64, port_mask=0b11)
    assert model.mcast[max(model.mcast)].maybe_dropped
    model.resolve(model.mcast[max(model.mcast)], False)
    assert model.ids_used() == 5
    # With every queue frozen and the pops old enough, the decision is certain
    model.queue_frozen = lambda queue: True
    clock.cycle += 10
    events, _ = _send(model, clock, 64, port_mask=0b11)
    assert events == [Event.MCAST] and model.ids_used() == 5


def test_ids_run_out():
    model, clock = _model()
    model.queue_frozen = lambda queue: True
    for _ in range(model.num_replicas // 8):
        _send(model, clock, 64, port_mask=0xFF)
    assert not any(packet.maybe_dropped for packet in model.mcast.values())
    assert model.ids_used() == model.num_replicas
    events, _ = _send(model, clock, 64, port_mask=0xFF)
    assert events == [Event.MCAST]
    # Not frozen, any replica may have left unseen
    model.queue_frozen = lambda queue: False
    events, _ = _send(model, clock, 64, port_mask=0xFF)
    assert events == [Event.ADMIT] and model.mcast[max(model.mcast)].maybe_dropped


def test_id_registers():
    model, _ = _model()
    count = model.num_replicas
    assert model.config.mc_id_pool == count and model.config.mc_id_limit == [count] * 64
    assert model.config.mc_id_headroom == [0] * 64
    assert model.register_write(regs.MC_ID_POOL, count) and not model.register_write(regs.MC_ID_POOL, count + 1)
    group = 9
    for value, accepted in ((regs.g_mc_ids_value(count, count), True), (regs.g_mc_ids_value(count + 1, 0), False),
                            (regs.g_mc_ids_value(0, count + 1), False), (1 << 14, False), (1 << 31, False),
                            (regs.g_mc_ids_value(12, 34), True)):
        assert model.register_write(regs.g_mc_ids(group), value) == accepted, hex(value)
    assert model.config.mc_id_limit[group] == count
    model.commit()
    assert (model.config.mc_id_limit[group], model.config.mc_id_headroom[group]) == (12, 34)
    assert model.config.mc_id_pool == count


def _held_lossless(pool, limit, headroom, group_port=2, pri=3):
    model, clock = _model()
    model.queue_frozen = lambda queue: True
    group = group_of(group_port, pri)
    _set(model, [(regs.lossless(group_port), 1 << pri), (regs.MC_ID_POOL, pool),
                 (regs.g_mc_ids(group), regs.g_mc_ids_value(limit, headroom))])
    return model, clock, group


def test_shared_then_headroom_and_xoff():
    model, clock, group = _held_lossless(200, 40, 32)
    bit = 1 << group
    sent = []
    for _ in range(4):
        events, cells = _send(model, clock, 64, port_mask=0xFF, tc=1, src_port=2, pri=3)
        assert events == [Event.ADMIT]
        sent.append(cells)
    # Room 8 is neither below 8 nor 16 or more: the state is kept
    assert model.id_counts(group) == (32, 0) and model.expected_pfc_xoff() == (0, 0)
    events, cells = _send(model, clock, 64, port_mask=0b11, tc=1, src_port=2, pri=3)
    sent.append(cells)
    assert model.id_counts(group) == (34, 0) and model.expected_pfc_xoff() == (bit, bit)
    for _ in range(4):
        events, cells = _send(model, clock, 64, port_mask=0xFF, tc=1, src_port=2, pri=3)
        assert events == [Event.ADMIT]
        sent.append(cells)
    assert model.id_counts(group) == (34, 32) and model.peak_id_headroom[group] == 32
    events, _ = _send(model, clock, 64, port_mask=0xFF, tc=1, src_port=2, pri=3)
    assert events == [LOSSLESS_DROP] and model.id_counts(group) == (34, 32)
    # Pops of ports 0 to 3: headroom first
    for port in range(4):
        for cells in sent:
            if any(isinstance(entry, Replica) and entry.cells == cells for entry in model.pending[queue_of(port, 1)]):
                _emit(model, port, 1, cells)
                model.in_progress[port] = None
    assert model.id_counts(group) == (32, 0)
    model.settle_xoff()
    assert model.expected_pfc_xoff() == (bit, bit)
    for cells in sent[:4] + sent[5:]:
        _emit(model, 4, 1, cells)
        model.in_progress[4] = None
    assert model.id_counts(group) == (24, 0)
    clock.cycle += 10
    model.settle_xoff()
    assert model.expected_pfc_xoff() == (0, 0)


def test_lossy_limit_and_shared_pool():
    model, clock = _model()
    model.queue_frozen = lambda queue: True
    limited, other, third = group_of(1, 1), group_of(4, 0), group_of(5, 6)
    _set(model, [(regs.MC_ID_POOL, 48), (regs.g_mc_ids(limited), regs.g_mc_ids_value(16, 0))])
    outcomes = []
    for _ in range(3):
        outcomes += _send(model, clock, 64, port_mask=0xFF, src_port=1, pri=1)[0]
    for _ in range(5):
        outcomes += _send(model, clock, 64, port_mask=0xFF, src_port=4, pri=0)[0]
    outcomes += _send(model, clock, 64, port_mask=0b11, src_port=5, pri=6)[0]
    A, M = Event.ADMIT, Event.MCAST
    assert outcomes == [A, A, M, A, A, A, A, M, M]
    assert [model.id_counts(group) for group in (limited, other, third)] == [(16, 0), (32, 0), (0, 0)]
    assert model.ids_used() == 48


def test_broken_partition():
    model, clock = _model()
    model.queue_frozen = lambda queue: True
    group = group_of(3, 2)
    _set(model, [(regs.lossless(3), 1 << 2), (regs.g_mc_ids(group), regs.g_mc_ids_value(model.num_replicas, 64))])
    for _ in range(model.num_replicas // 8 - 1):
        _send(model, clock, 64, port_mask=0xFF, src_port=0, pri=0)
    events = _send(model, clock, 64, port_mask=0xFF, src_port=3, pri=2)[0]
    events += _send(model, clock, 64, port_mask=0xFF, src_port=3, pri=2)[0]
    assert events == [Event.ADMIT, Event.MCAST] and model.id_counts(group) == (8, 0)


def test_failed_packet_gives_ids_back():
    model, clock, group = _held_lossless(100, 16, 8)
    for _ in range(2):
        _send(model, clock, 64, port_mask=0xFF, tc=1, src_port=2, pri=3)
    cells = [cell for cell in range(NUM_CELLS) if cell not in model.owner][:2]
    for cell in cells:
        model.on_alloc(cell)
    events = model.on_beat(Beat(cell=cells[0], sop=1, eop=0, length=600, port_mask=0xFF, tc=1, src_port=2, pri=3))
    assert model.id_counts(group) == (16, 8)
    events += model.on_beat(Beat(cell=cells[1], sop=0, eop=1, length=600, port_mask=0xFF, tc=1, src_port=2, pri=3))
    assert events == [Event.ADMIT, Event.CELL_COUNT] and model.id_counts(group) == (16, 0)
    events, _ = _send(model, clock, 64, port_mask=0xFF, tc=1, src_port=2, pri=3)
    assert events == [Event.ADMIT] and model.id_counts(group) == (16, 8)


def test_flushed_replica_released_inside():
    model, clock = _model()
    _, cells = _send(model, clock, 300, port_mask=0b111, tc=5)
    tags = {}
    for port in (0, 2):
        _, tags[port] = _emit(model, port, 5, cells)
        _release(model, cells, tags[port])
    model.flush(queue_of(1, 5))
    assert model.expected_free() == NUM_CELLS - 2
    assert model.settle_flushes() == 2
    assert model.expected_free() == NUM_CELLS and model.idle() and not model.mcast
    assert model.group_counts(0) == (0, 0, 0) and model.queue_counts(queue_of(1, 5)) == (0, 0)


def test_port_down_mid_replica():
    model, clock = _model()
    _, cells = _send(model, clock, 600, port_mask=0b1100_0000, tc=1)
    replica, tags = None, []
    model.start_cell = cells[0]
    replica = model.start_packet(7, 1)
    model.emit_cell(7, cells[0])
    model.config.port_enable = 0x7F
    model.port_down(7)
    assert model.settle_flushes() == 2
    assert model.expected_free() == NUM_CELLS - 3
    _, tags = _emit(model, 6, 1, cells)
    _release(model, cells, tags)
    assert model.expected_free() == NUM_CELLS - 1
    model.on_release(cells[0], replica.tag(0).pack())
    assert model.expected_free() == NUM_CELLS and not model.mcast


def test_failed_multicast_packet():
    model, clock = _model()
    cells = [cell for cell in range(NUM_CELLS) if cell not in model.owner][:3]
    for cell in cells:
        model.on_alloc(cell)
    events = model.on_beat(Beat(cell=cells[0], sop=1, eop=0, length=600, port_mask=0b11))
    events += model.on_beat(Beat(cell=cells[1], sop=1, eop=1, length=64, port_mask=0b100))
    assert events == [Event.ADMIT, Event.SOP_INSIDE, Event.ADMIT]
    assert model.queue_counts(0) == (0, 0) and model.queue_counts(8) == (0, 0)
    assert model.group_counts(0) == (0, 1, 0) and not model.mcast
    assert model.expected_free() == NUM_CELLS - 2


TESTS = [value for name, value in sorted(globals().items()) if name.startswith("test_")]


def run_all():
    for test in TESTS:
        test()
    return len(TESTS)


@cocotb.test()
async def multicast_reference_model(dut):
    count = run_all()
    dut._log.info("%d multicast model checks passed", count)


if __name__ == "__main__":
    print(f"{run_all()} multicast model checks passed")
