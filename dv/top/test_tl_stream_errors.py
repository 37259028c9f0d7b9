"""Every error of the enqueue stream on each lane of the two-lane build: no leaked cell, exact
counters and events."""
import cocotb

from ltm_env import regs
from ltm_env.env import LtmEnv
from ltm_env.params import MODE_4X100G, Event
from ltm_env.scoreboard import ScoreboardError
from ltm_env.traffic import PacketFactory, on_lane
from test_stream_errors import run_case

A, C, N, I = Event.ADMIT, Event.CELL_COUNT, Event.NO_SOP, Event.SOP_INSIDE
L, E, P, D = Event.BAD_LEN, Event.EMPTY_MASK, Event.PORT_DOWN, Event.DISCARD
# Ports 0, 2 and 3 are up, port 1 is disabled, ports 4 to 7 are enabled but outside 4x100G
PORT_ENABLE = 0b11111101


def cases(factory, src_port):
    """(name, beats, expected events), every packet from one ingress port and so on its lane."""
    lane = src_port % 2

    def good(length, **fields):
        return factory.packet(length, src_port=src_port, pri=src_port, **fields)

    def orphan(count):
        return on_lane(factory.orphan(count), lane)

    return [
        ("orphan beat", orphan(1) + good(100), [N, A]),
        ("three orphan beats", orphan(3) + good(700, tc=1), [N, N, N, A]),
        ("early eop, 36-cell packet after 2 beats", good(9216, tc=2, beats=2) + good(300, tc=2), [A, C, A]),
        ("early eop on the first beat", good(600, port=2, beats=1) + good(64), [A, C, A]),
        ("missing eop, then an orphan", good(512, tc=4, beats=3, eop_at=2) + good(64, tc=4), [A, C, N, A]),
        ("sop inside after one beat", good(1000, tc=5)[:1] + good(300, tc=5), [A, I, A]),
        ("sop inside after 35 beats", good(9216, tc=6, port=3)[:35] + good(256, tc=6), [A, I, A]),
        ("length zero", good(0) + good(64), [L, A]),
        ("length 9217", good(9217, beats=2) + good(64), [L, A]),
        ("bad length wins over empty mask and discard", good(0, port_mask=0, discard=1) + good(64), [L, A]),
        ("empty mask", good(500, port_mask=0) + good(64), [E, A]),
        ("multicast mask with no port in the mode", good(500, port_mask=0b110000) + good(64), [P, A]),
        ("multicast mask with its ports down or outside the mode", good(300, port_mask=0b100010) + good(64),
         [P, A]),
        ("port disabled", good(700, port=1) + good(64), [P, A]),
        ("port outside the mode", good(700, port=5) + good(64), [P, A]),
        ("discard", good(2000, discard=1) + good(64), [D, A]),
    ]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def each_stream_error_on_both_lanes(dut):
    """4x100G: each error case from ingress port 2 on lane 0 and from ingress port 3 on lane 1.
    The model's events must be those the interface gives for the case, and the quiet point
    after each checks the counters and that every cell came back."""
    env = LtmEnv(dut, seed=691, max_cycles=200_000)
    if env.lanes != 2:
        raise ScoreboardError(f"the top has {env.lanes} lane(s); this case needs the two-lane build")
    await env.start_and_init()
    await env.set_mode(MODE_4X100G)
    await env.set_port_enable(PORT_ENABLE)
    env.scoreboard.keep_logs = True
    env.ingress.gap_prob = 0.3
    env.egress.set_mode("rate", rate=0.5)
    factory = PacketFactory()
    for src_port in (2, 3):
        for name, beats, expected in cases(factory, src_port):
            what = f"{name}, ingress port {src_port}"
            env.log.info("case: %s", what)
            await run_case(env, what, beats, expected)
    await env.apb.write_ok(regs.INT_STATUS, regs.INT_STATUS_MASK)
