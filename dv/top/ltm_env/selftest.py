"""Checks of the reference model alone, without a simulator (pytest or run_all)."""
from collections import deque

from . import twolane_selftest
from .dwrr import DwrrReference, share_errors, takes_part
from .model import Beat, ModelError, Occupancy, RefModel
from .params import Event, Mode, Tag

NUM_CELLS = 64


def _model(ports=0b11):
    model = RefModel(NUM_CELLS)
    model.config.port_enable = ports
    # A buffer this small leaves no reset pool inside the partition, so the checks open it
    model.config.ingress_pool = NUM_CELLS
    return model


def _alloc(model, count):
    cells = [cell for cell in range(NUM_CELLS) if cell not in model.owner][:count]
    for cell in cells:
        model.on_alloc(cell)
    return cells


def _send(model, cells, length, **fields):
    events = []
    for index, cell in enumerate(cells):
        events += model.on_beat(Beat(cell=cell, sop=int(index == 0), eop=int(index == len(cells) - 1),
                                     length=length, **fields))
    return events


def _drain(model, port, tc):
    """Emit and release every waiting packet of a queue."""
    while model.pending[port * 8 + tc]:
        packet = model.start_packet(port, tc)
        for index in range(packet.ncells):
            model.emit_cell(port, packet.cells[index])
            model.on_release(packet.cells[index], packet.tag(index).pack())


def test_admit_emit_release():
    model = _model()
    cells = _alloc(model, 3)
    assert _send(model, cells, 600, tc=2, port_mask=0b10, src_port=5, pri=3) == [Event.ADMIT]
    assert model.queue_counts(10) == (0, 3)
    assert model.group_counts(5 * 8 + 3) == (0, 3, 0)
    assert model.expected_free() == NUM_CELLS - 3
    packet = model.start_packet(1, 2)
    assert model.queue_counts(10) == (0, 0)
    for index in range(3):
        model.emit_cell(1, packet.cells[index])
    assert model.group_counts(43) == (0, 3, 0)
    for index in range(3):
        model.on_release(packet.cells[index], packet.tag(index).pack())
    assert model.group_counts(43) == (0, 0, 0)
    assert model.expected_free() == NUM_CELLS and model.idle()


def test_decision_precedence():
    model = _model(ports=0b01)
    cases = [
        (dict(length=0, port_mask=0, discard=1), Event.BAD_LEN),
        (dict(length=9217, port_mask=1), Event.BAD_LEN),
        (dict(length=100, port_mask=0, discard=1), Event.EMPTY_MASK),
        (dict(length=100, port_mask=0b11, discard=1), Event.DISCARD),
        (dict(length=100, port_mask=0b110, discard=1), Event.PORT_DOWN),
        (dict(length=100, port_mask=0b10, discard=1), Event.PORT_DOWN),
        (dict(length=100, port_mask=0b100, discard=1), Event.PORT_DOWN),
        (dict(length=100, port_mask=0b1, discard=1), Event.DISCARD),
        (dict(length=9216, port_mask=0b1), Event.ADMIT),
    ]
    for fields, expected in cases:
        length = fields["length"]
        beats = max(1, min(36, (length + 255) // 256))
        events = _send(model, _alloc(model, beats), **fields)
        assert events == [expected], (fields, events)
    # Dropped cells are free again, the admitted jumbo holds 36
    assert model.expected_free() == NUM_CELLS - 36
    model.config.mode = Mode.M4X50G
    assert model.decide(Beat(cell=0, length=64, port_mask=0b100)) == Event.PORT_DOWN
    model.config.port_enable = 0b100
    assert model.decide(Beat(cell=0, length=64, port_mask=0b100)) == Event.ADMIT


def test_stream_errors():
    model = _model()
    # Orphan beat
    cell = _alloc(model, 1)
    assert model.on_beat(Beat(cell=cell[0], sop=0, eop=1)) == [Event.NO_SOP]
    # Early eop: two beats of a three-cell packet, charge reversed
    cells = _alloc(model, 2)
    events = _send(model, cells, 700)
    assert events == [Event.ADMIT, Event.CELL_COUNT]
    assert model.queue_counts(0) == (0, 0) and model.group_counts(0) == (0, 0, 0)
    # Missing eop: the third beat fails the packet, the fourth is an orphan
    cells = _alloc(model, 4)
    events = []
    for index, cell in enumerate(cells):
        events += model.on_beat(Beat(cell=cell, sop=int(index == 0), eop=int(index == 3), length=700))
    assert events == [Event.ADMIT, Event.CELL_COUNT, Event.NO_SOP]
    # sop inside an admitted packet
    cells = _alloc(model, 3)
    events = model.on_beat(Beat(cell=cells[0], sop=1, eop=0, length=600))
    events += model.on_beat(Beat(cell=cells[1], sop=1, eop=0, length=300, tc=1))
    events += model.on_beat(Beat(cell=cells[2], sop=0, eop=1))
    assert events == [Event.ADMIT, Event.SOP_INSIDE, Event.ADMIT]
    assert model.queue_counts(0) == (0, 0) and model.queue_counts(1) == (0, 2)
    # sop after a dropped packet ends it without an error
    cells = _alloc(model, 2)
    events = model.on_beat(Beat(cell=cells[0], sop=1, eop=0, length=600, discard=1))
    events += model.on_beat(Beat(cell=cells[1], sop=1, eop=1, length=10))
    assert events == [Event.DISCARD, Event.ADMIT]
    assert model.expected_free() == NUM_CELLS - 3
    _drain(model, 0, 0)
    _drain(model, 0, 1)
    assert model.expected_free() == NUM_CELLS and model.idle()


def test_reversal_by_cell_total():
    """The example of the interface document: reversal takes headroom first, then shared."""
    occ = Occupancy()
    occ.group_shared[9] = 20
    occ.group_headroom[9] = 36
    for _ in range(20):
        occ.group_depart(9, 0, 1)
    assert (occ.group_headroom[9], occ.group_shared[9]) == (16, 20)
    occ.group_depart(9, 0, 36)
    assert (occ.group_headroom[9], occ.group_shared[9]) == (0, 0)


def test_queue_departure_shared_first():
    occ = Occupancy()
    occ.queue_resv[3] = 5
    occ.queue_shared[3] = 3
    occ.queue_depart(3, 4)
    assert (occ.queue_resv[3], occ.queue_shared[3]) == (4, 0)
    try:
        occ.queue_depart(3, 5)
    except ModelError:
        return
    raise AssertionError("underflow not caught")


def test_reserved_minimum_and_tags():
    model = _model()
    model.config.queue_min[0] = 2
    cells = _alloc(model, 3)
    _send(model, cells, 700)
    assert model.queue_counts(0) == (2, 1) and model.group_counts(0) == (2, 1, 0)
    packet = model.start_packet(0, 0)
    assert [packet.tag(index).resv for index in range(3)] == [1, 1, 0]
    assert model.queue_counts(0) == (0, 0)
    for index in range(3):
        model.emit_cell(0, packet.cells[index])
        model.on_release(packet.cells[index], packet.tag(index))
    assert model.group_counts(0) == (0, 0, 0)


def test_fifo_and_sync_pops():
    model = _model()
    serials = []
    for length in (100, 300, 50):
        _send(model, _alloc(model, (length + 255) // 256), length)
        serials.append(model.pending[0][-1].pid)
    model.sync_pops(0, 1)
    assert model.queue_counts(0) == (0, 1)
    assert [packet.popped for packet in model.pending[0]] == [True, True, False]
    assert model.start_packet(0, 0).pid == serials[0]
    try:
        model.sync_pops(0, 2)
    except ModelError:
        pass
    else:
        raise AssertionError("more packets than sent not caught")
    try:
        model.start_packet(0, 5)
    except ModelError:
        pass
    else:
        raise AssertionError("packet from an empty queue not caught")


def test_ownership():
    model = _model()
    cell = _alloc(model, 1)[0]
    try:
        model.on_alloc(cell)
    except ModelError:
        pass
    else:
        raise AssertionError("double allocation not caught")
    try:
        model.on_release(cell, 0)
    except ModelError:
        pass
    else:
        raise AssertionError("release of a held cell not caught")


def test_flush_and_port_down():
    model = _model()
    for length in (100, 600, 300):
        _send(model, _alloc(model, (length + 255) // 256), length, tc=4)
    _send(model, _alloc(model, 2), 400, port_mask=0b10, tc=1, src_port=1)
    model.flush(4)
    # The oldest packet was already scheduled and still leaves
    packet = model.start_packet(0, 4)
    model.emit_cell(0, packet.cells[0])
    model.on_release(packet.cells[0], packet.tag(0))
    assert model.settle_flushes() == 5
    assert model.queue_counts(4) == (0, 0) and model.group_counts(0) == (0, 0, 0)
    # Port 1 goes down with a half-sent packet
    packet = model.start_packet(1, 1)
    model.emit_cell(1, packet.cells[0])
    model.config.port_enable = 0b01
    model.port_down(1)
    assert model.settle_flushes() == 1
    model.on_release(packet.cells[0], packet.tag(0))
    assert model.group_counts(8) == (0, 0, 0)
    assert model.expected_free() == NUM_CELLS and model.idle()


def test_flushed_cell_handed_out_again():
    model = _model()
    cells = _alloc(model, 2)
    _send(model, cells, 400, tc=2)
    model.flush(2)
    model.on_alloc(cells[1])
    assert model.expected_free() == NUM_CELLS - 1 and model.idle()
    assert model.queue_counts(2) == (0, 0) and model.group_counts(0) == (0, 0, 0)


def test_tag_layout():
    tag = Tag(mcast=1, rcount_m1=5, src_port=6, pri=3, resv=1)
    assert tag.pack() == 0b1_101_110_011_1
    assert Tag.unpack(tag.pack()) == tag


def test_dwrr_sub_rounds_and_shares():
    for weight in range(1, 129):
        assert sum(takes_part(sub_round, weight) for sub_round in range(128)) == weight
    weights = [1, 2, 4, 8, 1, 1, 16, 128]
    reference = DwrrReference(weights, 18432)
    lengths = [deque([64 + 137 * queue]) for queue in range(8)]
    delivered = reference.run([list(queue) for queue in lengths], 200_000)
    errors = share_errors(delivered, weights, range(8))
    assert max(errors.values()) < 0.02, errors


TESTS = [value for name, value in sorted(globals().items()) if name.startswith("test_")]


def run_all():
    for test in TESTS:
        test()
    return len(TESTS) + twolane_selftest.run_all()


if __name__ == "__main__":
    print(f"{run_all()} model checks passed")
