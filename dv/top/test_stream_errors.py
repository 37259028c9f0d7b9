"""Every error of the enqueue stream: no leaked cell, exact counters and events (DR-6)."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.params import Event, Mode
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory

A, C, N, I = Event.ADMIT, Event.CELL_COUNT, Event.NO_SOP, Event.SOP_INSIDE
L, E, P, D = Event.BAD_LEN, Event.EMPTY_MASK, Event.PORT_DOWN, Event.DISCARD


def cases(factory):
    """(name, beats, expected events). Port 0 is up, port 1 is disabled, ports 2 to 7 are
    enabled but outside 2x100G."""
    good = factory.packet
    return [
        ("orphan beat", factory.orphan(1) + good(100), [N, A]),
        ("three orphan beats", factory.orphan(3) + good(700, tc=1), [N, N, N, A]),
        ("early eop, 36-cell packet after 2 beats", good(9216, tc=2, beats=2) + good(300, tc=2),
         [A, C, A]),
        ("early eop on the first beat", good(600, src_port=3, pri=1, beats=1) + good(64), [A, C, A]),
        ("missing eop, then an orphan", good(512, tc=4, beats=3, eop_at=2) + good(64, tc=4),
         [A, C, N, A]),
        ("missing eop on a single-cell packet", good(200, beats=2, eop_at=1) + good(64), [A, C, N, A]),
        ("sop inside after one beat", good(1000, tc=5)[:1] + good(300, tc=5), [A, I, A]),
        ("sop inside in place of the last beat", good(1000, tc=5)[:3] + good(64, tc=5), [A, I, A]),
        ("sop inside after 35 beats", good(9216, tc=6, src_port=7, pri=7)[:35] + good(256, tc=6),
         [A, I, A]),
        ("length zero", good(0) + good(64), [L, A]),
        ("length 9217", good(9217, beats=2) + good(64), [L, A]),
        ("largest length field", good(16383, beats=1) + good(64), [L, A]),
        ("bad length wins over empty mask and discard", good(0, port_mask=0, discard=1) + good(64),
         [L, A]),
        ("empty mask", good(500, port_mask=0) + good(64), [E, A]),
        ("multicast mask with no port in the mode", good(500, port_mask=0b1100) + good(64), [P, A]),
        ("multicast mask with its ports down or outside the mode", good(300, port_mask=0b110)
         + good(64), [P, A]),
        ("port disabled", good(700, port=1) + good(64), [P, A]),
        ("port outside the mode", good(700, port=5) + good(64), [P, A]),
        ("port down wins over discard", good(64, port=1, discard=1) + good(64), [P, A]),
        ("discard", good(2000, discard=1) + good(64), [D, A]),
        ("dropped packet, beat count not checked", good(0, beats=3) + good(64), [L, A]),
        ("dropped packet, early eop", good(5000, port=1, beats=2) + good(64), [P, A]),
    ]


async def run_case(env, name, beats, expected):
    env.scoreboard.beat_log.clear()
    env.ingress.send(beats)
    await env.quiet(queues="all", groups="touched")
    events = [event for _, _, _, beat_events in env.scoreboard.beat_log for event in beat_events]
    if events != expected:
        raise ScoreboardError(f"{name}: the model gave {[e.name for e in events]}, the test "
                              f"expects {[e.name for e in expected]}")
    await env.apb.write_ok(regs.INT_STATUS, regs.INT_STATUS_MASK)
    env.model.clear_status(regs.INT_STATUS_MASK)


async def error_env(dut, seed):
    env = LtmEnv(dut, seed=seed, max_cycles=200_000)
    await env.start_and_init()
    await env.set_mode(Mode.M2X100G)
    await env.set_port_enable(0b11111101)
    env.scoreboard.keep_logs = True
    env.ingress.gap_prob = 0.3
    env.egress.set_mode("rate", rate=0.5)
    return env


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def each_stream_error(dut):
    env = await error_env(dut, seed=51)
    for name, beats, expected in cases(PacketFactory()):
        env.log.info("case: %s", name)
        await run_case(env, name, beats, expected)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def failures_among_departures(dut):
    """Admitted packets fail while older packets of the same queue and group leave and are
    released, so the reversal meets counters that departures have changed (DR-6)."""
    env = await error_env(dut, seed=52)
    env.egress.set_mode("fast")
    factory = PacketFactory()
    rng = env.rng
    for round_index in range(12):
        beats = []
        for _ in range(rng.randint(2, 5)):
            beats += factory.packet(rng.randint(1, 9216), tc=1, src_port=4, pri=2)
        length = rng.randint(257, 9216)
        cells = (length + 255) // 256
        if round_index % 3 == 0:
            beats += factory.packet(length, tc=1, src_port=4, pri=2, eop_at=rng.randrange(cells - 1))
        elif round_index % 3 == 1:
            beats += factory.packet(length, tc=1, src_port=4, pri=2)[:rng.randint(1, cells - 1)]
        else:
            beats += factory.packet(length, tc=1, src_port=4, pri=2, beats=cells, eop_at=cells)
        beats += factory.packet(64, tc=1, src_port=4, pri=2)
        env.ingress.send(beats)
        await env.wait_until(env.ingress.idle, 5_000, "round sent")
    await env.quiet(queues="all", groups="all")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def dropped_packet_ended_by_sop(dut):
    """A dropped packet ends at its last beat or at the next first beat, without an error."""
    env = await error_env(dut, seed=53)
    good = PacketFactory().packet
    await run_case(env, "discarded packet without eop, then a packet",
                   good(700, discard=1, beats=2, eop_at=5) + good(64), [D, A])
    await run_case(env, "packet to a disabled port without eop, then a packet",
                   good(9000, port=1, beats=1, eop_at=5) + good(64), [P, A])
