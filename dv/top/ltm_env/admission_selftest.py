"""Checks of the admission part of the reference model alone (pytest or run_all)."""
from . import regs
from .model import (ECN_DROP, ECN_MARK, ECN_ONE, LOSSLESS_DROP, Beat, RefModel, ShadowRegisters,
                    alpha_limit, ecn_probability)
from .params import Event, group_of, queue_of

NUM_CELLS = 2048


def _model(ports=0b11):
    model = RefModel(NUM_CELLS)
    model.config.port_enable = ports
    return model


def _send(model, length, **fields):
    cells = [cell for cell in range(NUM_CELLS) if cell not in model.owner][:max(1, (length + 255) // 256)]
    for cell in cells:
        model.on_alloc(cell)
    events = []
    for index, cell in enumerate(cells):
        events += model.on_beat(Beat(cell=cell, sop=int(index == 0), eop=int(index == len(cells) - 1),
                                     length=length, **fields))
    return events


def _set(model, settings):
    for addr, value in settings:
        assert model.register_write(addr, value), hex(addr)
    model.commit()


def test_alpha_codes():
    assert alpha_limit(regs.ALPHA_NO_LIMIT, 5) is None
    assert alpha_limit(7, 1000) == 1000
    assert alpha_limit(0, 1000) == 7
    assert alpha_limit(10, 5) == 40
    assert alpha_limit(5, 130) == 32
    assert [alpha_limit(code, 128) for code in range(11)] == [1, 2, 4, 8, 16, 32, 64, 128, 256, 512, 1024]


def test_split_and_pools():
    model = _model()
    queue = queue_of(1, 2)
    _set(model, [(regs.q_min(queue), 5), (regs.EGRESS_POOL, 20), (regs.INGRESS_POOL, 100)])
    assert _send(model, 3 * 256, port_mask=0b10, tc=2) == [Event.ADMIT]
    assert model.queue_counts(queue) == (3, 0)
    # Two reserved, four shared
    assert _send(model, 6 * 256, port_mask=0b10, tc=2) == [Event.ADMIT]
    assert model.queue_counts(queue) == (5, 4)
    assert model.group_counts(0) == (5, 4, 0)
    # Egress pool has 16 free: 17 shared cells fail the free check with no alpha limit
    assert _send(model, 17 * 256, port_mask=0b10, tc=2) == [Event.THRESHOLD]
    assert _send(model, 16 * 256, port_mask=0b10, tc=2) == [Event.ADMIT]
    assert model.pool_free() == (0, 80)
    # A packet wholly inside the minimum needs no pool
    other = queue_of(0, 0)
    _set(model, [(regs.q_min(other), 2)])
    assert _send(model, 256, port_mask=0b01, tc=0) == [Event.ADMIT]
    assert _send(model, 256, port_mask=0b01, tc=0, src_port=3) == [Event.ADMIT]
    assert _send(model, 256, port_mask=0b01, tc=0) == [Event.THRESHOLD]
    assert model.events[Event.THRESHOLD] == 2


def test_dynamic_limits():
    model = _model()
    queue = queue_of(0, 1)
    group = group_of(2, 5)
    _set(model, [(regs.EGRESS_POOL, 1000), (regs.INGRESS_POOL, 1000), (regs.q_alpha(queue), 5),
                 (regs.g_alpha(group), 3)])
    # Group limit (1000 << 3) >> 7 = 62 before the charge
    assert _send(model, 36 * 256, tc=1, src_port=2, pri=5) == [Event.ADMIT]
    # Now 964 free: group limit 60, 36 + 36 > 60
    assert _send(model, 36 * 256, tc=1, src_port=2, pri=5) == [Event.THRESHOLD]
    assert _send(model, 24 * 256, tc=1, src_port=2, pri=5) == [Event.ADMIT]
    # Queue limit (940 << 5) >> 7 = 235 allows more from another group
    assert _send(model, 36 * 256, tc=1, src_port=3) == [Event.ADMIT]
    assert model.queue_counts(queue) == (0, 96)


def test_lossless_headroom_and_drop():
    model = _model()
    group = group_of(4, 3)
    queue = queue_of(0, 3)
    _set(model, [(regs.lossless(4), 1 << 3), (regs.g_alpha(group), 0), (regs.g_headroom(group), 40),
                 (regs.INGRESS_POOL, 1280), (regs.q_alpha(queue), 0), (regs.EGRESS_POOL, 10)])
    fields = dict(tc=3, src_port=4, pri=3)
    # Limit 10: the first 10 cells shared, skipping the queue check and its pool
    assert _send(model, 10 * 256, **fields) == [Event.ADMIT]
    assert model.group_counts(group) == (0, 10, 0)
    assert model.xoff[group] == {True}
    assert _send(model, 36 * 256, **fields) == [Event.ADMIT]
    assert model.group_counts(group) == (0, 10, 36)
    assert _send(model, 5 * 256, **fields) == [LOSSLESS_DROP]
    assert _send(model, 4 * 256, **fields) == [Event.ADMIT]
    assert model.status & regs.INT_LOSSLESS_DROP
    assert model.event_counts()[regs.CNT_LOSSLESS_DROP] == 1
    assert model.expected_pfc_xoff() == (1 << group, 1 << group)
    # The same packet from a lossy group fails at the queue
    assert _send(model, 36 * 256, tc=3, src_port=4, pri=2) == [Event.THRESHOLD]


def test_decision_order():
    model = _model()
    group = group_of(0, 1)
    _set(model, [(regs.lossless(0), 0b10), (regs.g_headroom(group), 0), (regs.g_alpha(group), 0),
                 (regs.INGRESS_POOL, 100), (regs.ecn_ctrl(0), 3), (regs.ecn_kmax(0), 0)])
    assert _send(model, 256, pri=1, discard=1) == [Event.DISCARD]
    assert _send(model, 256, pri=1, port_mask=0b100) == [Event.PORT_DOWN]
    assert _send(model, 2 * 256, pri=1) == [LOSSLESS_DROP]
    # Lossy, not ECN-capable, always on the ramp
    assert _send(model, 256, pri=2) == [ECN_DROP]
    _set(model, [(regs.INGRESS_POOL, 0)])
    assert _send(model, 256, pri=2) == [Event.THRESHOLD]
    _set(model, [(regs.INGRESS_POOL, 100)])
    assert _send(model, 256, pri=2, ect=1) == [Event.ADMIT]
    assert model.pending[0][-1].ce == 1 and model.events[ECN_MARK] == 1
    # A lossless packet is never dropped by ECN
    _set(model, [(regs.g_alpha(group), regs.ALPHA_NO_LIMIT)])
    assert _send(model, 256, pri=1) == [Event.ADMIT]


def test_ecn_ramp():
    assert ecn_probability(9, 10, 20, 1000, 100) == 0
    assert ecn_probability(10, 10, 20, 1000, 100) == 0
    assert ecn_probability(15, 10, 20, 1000, 100) == 500
    assert ecn_probability(19, 10, 20, 700, 100) == 700
    assert ecn_probability(20, 10, 20, 700, 100) == ECN_ONE
    model = _model()
    _set(model, [(regs.ecn_kmin(0), 1), (regs.ecn_kmax(0), 100), (regs.ecn_pmax(0), 60000),
                 (regs.ecn_slope(0), 600), (regs.ecn_ctrl(0), 1)])
    assert _send(model, 256, ect=1) == [Event.ADMIT]
    assert model.pending[0][-1].ce == 0
    assert _send(model, 256, ect=1) == [Event.ADMIT]
    assert model.pending[0][-1].ce == 0
    assert _send(model, 256, ect=1) == [Event.ADMIT]
    packet = model.pending[0][-1]
    assert packet.ce is None and packet.ecn_pending == (ECN_MARK, 600)
    model.resolve_mark(packet, True)
    assert model.events[ECN_MARK] == 1
    # A pending drop taken back
    _set(model, [(regs.ecn_ctrl(0), 2)])
    admitted = model.events[Event.ADMIT]
    assert _send(model, 256) == [Event.ADMIT]
    packet = model.pending[0][-1]
    assert packet.pending_drop == ECN_DROP
    model.resolve_drop(packet, True)
    assert model.events[Event.ADMIT] == admitted and model.events[ECN_DROP] == 1
    assert model.queue_counts(0) == (0, 3)


def test_xoff_rules():
    model = _model()
    group = group_of(1, 6)
    fields = dict(src_port=1, pri=6, tc=6)
    # SR-1: limit (2048 << 0) >> 7 = 16 with 36 cells of hysteresis
    _set(model, [(regs.lossless(1), 1 << 6), (regs.g_alpha(group), 0), (regs.g_xon_hyst(group), 36),
                 (regs.g_headroom(group), 100)])
    assert _send(model, 20 * 256, **fields) == [Event.ADMIT]
    assert model.group_counts(group) == (0, 0, 20)
    assert model.xoff[group] == {True}
    packet = model.start_packet(0, 6)
    for index in range(20):
        model.emit_cell(0, packet.cells[index])
        model.on_release(packet.cells[index], packet.tag(index).pack())
    model.settle_xoff()
    assert model.xoff[group] == {False}
    # Inside the band the state is kept: shared 10, limit 16, hysteresis 8
    _set(model, [(regs.g_xon_hyst(group), 8)])
    assert _send(model, 10 * 256, **fields) == [Event.ADMIT]
    assert model.xoff[group] == {False}
    assert _send(model, 6 * 256, **fields) == [Event.ADMIT]
    assert model.xoff[group] == {True}
    # Lossy groups keep a state but never show it on pfc_xoff
    _set(model, [(regs.lossless(1), 0)])
    assert model.expected_pfc_xoff() == (0, 0)


def test_shadow_rules():
    shadow = ShadowRegisters(NUM_CELLS)
    assert shadow.live[regs.EGRESS_POOL] == NUM_CELLS and shadow.live[regs.pfc_refresh(3)] == 65536
    assert not shadow.write(regs.EGRESS_POOL, NUM_CELLS + 1)
    assert shadow.write(regs.EGRESS_POOL, 7) and shadow.live[regs.EGRESS_POOL] == NUM_CELLS
    shadow.commit()
    assert shadow.live[regs.EGRESS_POOL] == 7
    assert not shadow.write(regs.lossless(2), 0x1F)
    assert shadow.write(regs.lossless(2), 0x10F) and shadow.shadow[regs.lossless(2)] == 0x0F
    assert [shadow.stored(regs.q_alpha(0), code) is not None for code in range(16)] == \
        [True] * 11 + [False] * 4 + [True]
    assert shadow.stored(regs.pfc_refresh(0), 0) is None
    assert shadow.stored(regs.pfc_refresh(0), (1 << 24) - 1) == (1 << 24) - 1
    assert shadow.stored(regs.pfc_quanta(0), 0x10000) is None
    assert shadow.stored(regs.ecn_ctrl(5), 0xFF) == 3
    assert shadow.stored(regs.ecn_pmax(5), 65536) is None
    assert shadow.stored(regs.AGE_TICK, 63) is None


TESTS = [test_alpha_codes, test_split_and_pools, test_dynamic_limits, test_lossless_headroom_and_drop,
         test_decision_order, test_ecn_ramp, test_xoff_rules, test_shadow_rules]


def run_all():
    for test in TESTS:
        test()
    return len(TESTS)
