"""Admission unit tests of the two-lane build, every decision of both lanes against the model."""
import random

import cocotb

from adm_bench_two_lane import LANES, TwoLaneBench
from adm_model import EVENT_NAMES, LFSR_LANE_STEP, LFSR_PERIOD, LFSR_VALUES
from ltm_env.pins import read
from test_admission import finish, random_packet, random_settings, settings_with

MODE_4X100G = 1
MODE_8X50G = 2


async def bring_up(dut, seed=1, name="bench", mode=MODE_8X50G, ports=0xFF):
    bench = TwoLaneBench(dut, seed=seed, name=name)
    bench.mode = mode
    bench.port_up = ports
    await bench.start()
    await bench.cycles(4)
    if read(dut.enq_ready) and not read(dut.enq_ready_l1):
        raise AssertionError("tb_admission was built without LTM_TWO_LANE, so lane 1 is absent")
    return bench


async def apply(bench, settings):
    bench.commit(settings)
    await bench.cycles(3)


def events_of(verdict):
    return sorted(EVENT_NAMES[event] for event in verdict.events)


def find_verdict(bench, beat):
    for first, accept, decision, verdict in bench.decisions:
        if first is beat:
            return accept, decision, verdict
    return None


async def pair(bench, expected, packets, lanes=(0, 1), note=""):
    """Two packets whose first beats are offered in one cycle, one on each lane, and the
    events the documents give for each."""
    start = bench.cycle + 4
    firsts = []
    for packet, lane in zip(packets, lanes):
        beats = bench.packet(**packet)
        beats[0].at = start
        beats[0].note = note
        firsts.append(beats[0])
        bench.send(beats, lane=lane)
    await bench.drain()
    found = [find_verdict(bench, first) for first in firsts]
    if any(item is None for item in found):
        bench.error(f"pair {note}: a first beat was never decided")
        return None
    if found[0][0] != found[1][0]:
        bench.error(f"pair {note}: first beats accepted in cycles {found[0][0]} and {found[1][0]}, not in one cycle")
    verdicts = [item[2] for item in found]
    for lane, (verdict, events) in enumerate(zip(verdicts, expected)):
        if events is not None and events_of(verdict) != sorted(events):
            bench.error(f"pair {note}: the model gives lane {lane} {events_of(verdict)}, the case expects "
                        f"{sorted(events)}")
    return verdicts


@cocotb.test()
async def test_tl_smoke(dut):
    bench = await bring_up(dut, name="tl_smoke")
    for index in range(6):
        bench.send(bench.packet(length=64 + 300 * index, src_port=2, pri=2, tc=index % 8, mask=1 << (index % 8)))
        bench.send(bench.packet(length=900 - 100 * index, src_port=3, pri=1, tc=(index + 3) % 8,
                                mask=1 << ((index + 5) % 8)))
    bench.send(bench.packet(length=600, src_port=4, mask=0x0F, tc=3))
    bench.send(bench.packet(length=600, src_port=5, mask=0xF0, tc=3))
    await bench.drain()
    await bench.quiet_check()
    await bench.empty_queues()
    bench.log.info("stats %s", dict(bench.stats))
    bench.check()


@cocotb.test()
async def test_tl_shared_counts(dut):
    """Lane 1 counts lane 0's packet of its cycle at the largest charge in the egress pool,
    the ingress pool and the shared replica ids, also when lane 0 is dropped."""
    bench = await bring_up(dut, name="tl_shared_counts")
    group_zero = 0

    # Egress pool of 10: lane 0 dropped by its group limit still takes 6 from lane 1's view
    await apply(bench, settings_with(bench, egress_pool=10, g_alpha={group_zero: 0}, ingress_pool=100))
    await pair(bench, [["THRESHOLD"], ["THRESHOLD"]],
               [dict(length=6 * 256, src_port=0, pri=0, mask=0x04), dict(length=6 * 256, src_port=1, pri=0, mask=0x08)],
               note="egress pool, lane 0 dropped")
    await pair(bench, [["ADMIT"], ["THRESHOLD"]],
               [dict(length=6 * 256, src_port=2, pri=0, mask=0x04), dict(length=6 * 256, src_port=1, pri=0, mask=0x08)],
               note="egress pool, lane 0 admitted")
    await bench.empty_queues()
    await pair(bench, [["ADMIT"], ["ADMIT"]],
               [dict(length=4 * 256, src_port=2, pri=0, mask=0x04), dict(length=6 * 256, src_port=1, pri=0, mask=0x08)],
               note="egress pool, both fit")
    await bench.empty_queues()

    # Ingress pool of 10 with lane 0 dropped at its queue
    await apply(bench, settings_with(bench, ingress_pool=10, egress_pool=100, q_alpha={2 * 8: 0}))
    await pair(bench, [["THRESHOLD"], ["THRESHOLD"]],
               [dict(length=6 * 256, src_port=0, pri=1, mask=0x04), dict(length=6 * 256, src_port=1, pri=1, mask=0x08)],
               note="ingress pool, lane 0 dropped")
    await bench.empty_queues()

    # Shared replica ids: lane 0's three candidates leave one of four for lane 1
    await apply(bench, settings_with(bench, mc_id_pool=4, g_id_limit={group_zero: 0}))
    await pair(bench, [["MCAST"], ["MCAST"]],
               [dict(length=64, src_port=0, pri=0, mask=0x07), dict(length=64, src_port=1, pri=0, mask=0x30)],
               note="ids, lane 0 dropped")
    await pair(bench, [["ADMIT"], ["MCAST"]],
               [dict(length=64, src_port=2, pri=0, mask=0x07), dict(length=64, src_port=1, pri=0, mask=0x30)],
               note="ids, lane 0 admitted")
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_tl_early_drop_counts(dut):
    """Lane 0's packet dropped for its own fields or its ports' enables takes nothing from lane
    1's counts, while ports whose queue is in a pause storm still count on lane 1's side."""
    bench = await bring_up(dut, name="tl_early_drop_counts")
    six = 6 * 256
    lane_one = dict(length=six, src_port=1, mask=0x08)

    # Egress pool of 10: lane 1's 6 cells fit only when lane 0's 6 count nothing
    await apply(bench, settings_with(bench, egress_pool=10))
    early = [("length 0", ["BAD_LEN"], dict(length=0, src_port=0, mask=0x04), ["ADMIT"]),
             ("length over 9,216", ["BAD_LEN"], dict(length=9300, src_port=0, mask=0x04), ["ADMIT"]),
             ("empty mask", ["EMPTY_MASK"], dict(length=six, src_port=0, mask=0), ["ADMIT"]),
             ("port down", ["PORT_DOWN"], dict(length=six, src_port=0, mask=0x20), ["ADMIT"]),
             ("discard", ["DISCARD"], dict(length=six, src_port=0, mask=0x04, discard=1), ["ADMIT"]),
             ("wrong lane", ["WRONG_LANE"], dict(length=six, src_port=3, mask=0x04), ["ADMIT"]),
             ("storm", ["WD_DROP"], dict(length=six, src_port=0, mask=0x04), ["THRESHOLD"])]
    for note, events, packet, outcome in early:
        bench.port_up = 0xFF & ~0x20
        bench.storm = 1 << (2 * 8) if note == "storm" else 0
        await bench.cycles(2)
        await pair(bench, [events, outcome], [packet, dict(lane_one)], note=f"lane 0 {note}")
        bench.storm = 0
        await bench.empty_queues()

    # Egress pool of 13: lane 1 fits beside one port of lane 0's packet, not beside two
    await apply(bench, settings_with(bench, egress_pool=13))
    bench.port_up = 0xFF & ~0x10
    await bench.cycles(2)
    await pair(bench, [["ADMIT"], ["ADMIT"]], [dict(length=six, src_port=0, mask=0x14), dict(lane_one)],
               note="lane 0 multicast left with one port up")
    await bench.empty_queues()
    bench.port_up = 0xFF
    bench.storm = 1 << (4 * 8)
    await bench.cycles(2)
    await pair(bench, [["ADMIT", "WD_DROP"], ["THRESHOLD"]], [dict(length=six, src_port=0, mask=0x14), dict(lane_one)],
               note="lane 0 multicast left with one port out of storm")
    bench.storm = 0
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_tl_early_drop_ids(dut):
    """Lane 1's free ids less lane 0's multicast candidates: ports down leave lane 0's count,
    ports in a pause storm stay in it."""
    bench = await bring_up(dut, name="tl_early_drop_ids")
    bench.available_override = 6
    lane_one = dict(length=64, src_port=1, mask=0x0F)

    # Ports 2 and 3 up of 2, 3 and 4: lane 0 counts 2 ids, so lane 1's 4 fit in 6
    bench.port_up = 0xFF & ~0x10
    await bench.cycles(2)
    await pair(bench, [["ADMIT"], ["ADMIT"]], [dict(length=64, src_port=0, mask=0x1C), dict(lane_one)],
               note="lane 0 multicast with one port down")
    await bench.empty_queues()

    # Port 4 in a storm: lane 0 keeps 2 replicas but counts 3 ids, so lane 1's 4 do not fit
    bench.port_up = 0xFF
    bench.storm = 1 << (4 * 8)
    await bench.cycles(2)
    await pair(bench, [["ADMIT", "WD_DROP"], ["MCAST"]], [dict(length=64, src_port=0, mask=0x1C), dict(lane_one)],
               note="lane 0 multicast with one port in a storm")
    bench.storm = 0
    bench.available_override = None
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_tl_reserved_split(dut):
    """Two packets of one cycle to one queue: lane 1's reserved part follows lane 0's outcome
    exactly."""
    bench = await bring_up(dut, name="tl_reserved_split")
    queue = 2 * 8
    # The ramp with ECN_KMIN and ECN_KMAX at 0 always drops lane 0's non-ECT packet, so lane 1
    # keeps all 4 reserved cells
    await apply(bench, settings_with(bench, q_min={queue: 4}, egress_pool=1, ecn_drop={queue: 1}))
    verdicts = await pair(bench, [["ECN_DROP"], ["ADMIT"]],
                          [dict(length=3 * 256, src_port=0, mask=0x04, ect=0),
                           dict(length=3 * 256, src_port=1, mask=0x04, ect=1)],
                          note="lane 0 dropped, lane 1 reserved in full")
    if verdicts and verdicts[1].charge is not None and verdicts[1].charge.resv != 3:
        bench.error(f"lane 1 charged {verdicts[1].charge.resv} reserved cells, the case expects 3")
    await bench.empty_queues()
    await pair(bench, [["ADMIT"], ["THRESHOLD"]],
               [dict(length=3 * 256, src_port=0, mask=0x04, ect=1), dict(length=3 * 256, src_port=1, mask=0x04, ect=1)],
               note="lane 0 admitted with 3 reserved, lane 1 gets 1 and needs 2 shared")
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_tl_split_beside_lane_zero(dut):
    """Only port 7 up, queue 56 with a minimum of 59 and alpha code 0: lane 0 takes 33
    reserved cells and lane 1 in the same cycle 26 reserved and 6 shared. Lane 1's limit counts
    lane 0's exact charge, so lane 1 is admitted."""
    bench = await bring_up(dut, name="tl_split_beside_lane_zero", ports=0x80)
    queue = 7 * 8
    await apply(bench, settings_with(bench, q_min={queue: 59}, q_alpha={queue: 0}, egress_pool=4096))
    verdicts = await pair(bench, [["ADMIT"], ["ADMIT"]],
                          [dict(length=33 * 256, src_port=0, mask=0x80), dict(length=32 * 256, src_port=1, mask=0x80)],
                          note="lane 0 all reserved, lane 1 split under the minimum")
    if verdicts:
        splits = [(verdict.charge.resv, verdict.charge.cells - verdict.charge.resv) if verdict.charge else None
                  for verdict in verdicts]
        if splits != [(33, 0), (26, 6)]:
            bench.error(f"reserved and shared cells {splits}, the case expects (33, 0) and (26, 6)")
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_tl_wrong_lane(dut):
    """A packet on the other lane than its ingress port's is dropped with its own event and its
    cells freed uncharged, on either lane and whatever its length."""
    bench = await bring_up(dut, name="tl_wrong_lane")
    await pair(bench, [["WRONG_LANE"], ["WRONG_LANE"]],
               [dict(length=64, src_port=1, mask=0x01), dict(length=3 * 256, src_port=4, mask=0x06)],
               lanes=(0, 1), note="both lanes wrong")
    await pair(bench, [["ADMIT"], ["WRONG_LANE"]],
               [dict(length=5 * 256, src_port=6, mask=0x80), dict(length=64, src_port=2, mask=0x80)],
               lanes=(0, 1), note="lane 1 wrong beside a good lane 0")
    for index in range(20):
        bench.send(bench.packet(length=64 + 97 * index, src_port=(index * 3) % 8, tc=index % 8,
                                mask=1 << (index % 8)), lane=index % 2)
    await bench.drain()
    await bench.quiet_check("wrong lanes")
    await finish(bench)


@cocotb.test()
async def test_tl_stalls_hold_both(dut):
    """A full chain hand-over on either half or a held free port on either lane stalls both lanes,
    and enq_ready is the same on both in every cycle."""
    bench = await bring_up(dut, name="tl_stalls_hold_both")
    rng = random.Random(21)
    bench.chain_ready_rate = 0.2
    bench.drop_ready_rate = 0.5
    await apply(bench, settings_with(bench, egress_pool=6))
    for index in range(60):
        for lane in range(LANES):
            length = rng.choice([64, 600, 2000, 4000])
            beats = bench.packet(length=length, src_port=lane + 2 * rng.randrange(4), tc=rng.randrange(8),
                                 mask=1 << rng.randrange(8))
            if rng.random() < 0.3 and len(beats) > 1:
                # Ends early, so the packet fails and its chain waits for the hand-over
                beats = beats[:rng.randrange(1, len(beats))]
                beats[-1].eop = 1
            bench.send(beats, lane=lane)
        if index % 10 == 9:
            await bench.drain()
            await bench.empty_queues()
    await bench.drain()
    bench.chain_ready_rate = bench.drop_ready_rate = 1.0
    if not bench.stats["stall cycles"]:
        bench.error("no stall was seen, so the case did not test what it names")
    await finish(bench)


@cocotb.test()
async def test_tl_decision_order(dut):
    """First beats of the two lanes are decided in the order they were accepted, by cycle and
    with both of one cycle in one cycle, while drops and failed packets stall admission."""
    bench = await bring_up(dut, name="tl_decision_order")
    bench.order_check = True
    rng = random.Random(24)
    bench.chain_ready_rate = 0.3
    bench.drop_ready_rate = 0.4
    await apply(bench, settings_with(bench, egress_pool=8))
    for index in range(400):
        for lane in range(LANES):
            if rng.random() < 0.7:
                length = rng.choice([64, 64, 300, 900])
                beats = bench.packet(length=length, src_port=lane + 2 * rng.randrange(4), tc=rng.randrange(8),
                                     mask=1 << rng.randrange(8), gap=rng.choice([0, 0, 0, 1, 3]))
                if rng.random() < 0.2 and len(beats) > 1:
                    beats = beats[:1]
                    beats[-1].eop = 1
                bench.send(beats, lane=lane)
        if index % 25 == 24:
            await bench.drain()
            await bench.empty_queues()
    await bench.drain()
    bench.chain_ready_rate = bench.drop_ready_rate = 1.0
    if bench.stats["decision order checked"] < 300 or not bench.stats["late_decisions"]:
        bench.error("too few decision pairs, or no late decision, so the case did not test what it names")
    await finish(bench)


@cocotb.test()
async def test_tl_ecn_two_draws(dut):
    """Two packets a cycle on ramps in the middle: lane 0 takes each LFSR's first value of the
    cycle and lane 1 the second, so the model predicts every mark and drop."""
    bench = await bring_up(dut, name="tl_ecn_two_draws")
    settings = settings_with(bench)
    for port in range(8):
        queue = port * 8 + 1
        settings.ecn_kmin[queue] = 0
        settings.ecn_kmax[queue] = 64
        settings.ecn_slope[queue] = 1024
        settings.ecn_pmax[queue] = 40000
        settings.ecn_enable[queue] = 1
        settings.ecn_drop[queue] = 1
    await apply(bench, settings)
    # Lane 0 and lane 1 of one cycle on one port draw one step apart
    first = [LFSR_VALUES[(2 * cycle) % LFSR_PERIOD] for cycle in range(4)]
    second = [LFSR_VALUES[(2 * cycle + 1) % LFSR_PERIOD] for cycle in range(4)]
    if first == second or LFSR_VALUES[LFSR_LANE_STEP] != 0xE27B:
        bench.error("the model's LFSR sequence is not the documented one")
    rng = random.Random(22)
    for _ in range(300):
        start = bench.cycle + 2
        for lane in range(LANES):
            beats = bench.packet(length=64, src_port=lane + 2 * rng.randrange(4), tc=1,
                                 mask=1 << rng.randrange(8), ect=rng.randrange(2))
            beats[0].at = start
            bench.send(beats, lane=lane)
        # Queues are emptied now and then only, so most packets meet a ramp in the middle
        if rng.random() < 0.05:
            await bench.empty_queues()
        await bench.cycles(1)
    await bench.drain()
    if bench.model.draws_used < 200:
        bench.error(f"only {bench.model.draws_used} draws were predicted")
    await finish(bench)


@cocotb.test()
async def test_tl_two_pops_two_releases(dut):
    """Pops of both halves and four discharges in every cycle, in both views."""
    bench = await bring_up(dut, name="tl_two_pops_two_releases")
    await apply(bench, settings_with(bench, q_min={queue: 3 for queue in range(64)}, lossless={2: 0x01, 3: 0x01},
                                     g_headroom={16: 40, 24: 40}, g_alpha={16: 0, 24: 0}))
    rng = random.Random(23)
    for _ in range(3):
        for index in range(40):
            for lane in range(LANES):
                src = lane + 2 * rng.randrange(4)
                bench.send(bench.packet(length=rng.choice([64, 300, 700]), src_port=src, pri=rng.choice([0, 1]),
                                        tc=rng.randrange(8), mask=rng.choice([1 << rng.randrange(8), 0x33, 0xC0])),
                           lane=lane)
        await bench.drain()
        await bench.quiet_check("queues filled")
        bench.internal_release_rate = 1.0
        bench.pop_rate, bench.release_rate = 1.0, 1.0
        for _ in range(400):
            if not any(bench.queues) and not bench.releasable:
                break
            await bench.cycles(1)
        bench.internal_release_rate = 0.0
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_tl_replica_ids_per_lane(dut):
    """Multicast on both lanes in one cycle reserves ids on each lane's own port, lane 1 against
    the free ids less lane 0's candidates."""
    bench = await bring_up(dut, name="tl_replica_ids_per_lane")
    bench.available_override = 6
    await pair(bench, [["ADMIT"], ["MCAST"]],
               [dict(length=64, src_port=0, mask=0x0F), dict(length=64, src_port=1, mask=0x70)],
               note="4 and 3 of 6 free ids")
    await pair(bench, [["ADMIT"], ["ADMIT"]],
               [dict(length=64, src_port=0, mask=0x07), dict(length=64, src_port=1, mask=0x70)],
               note="3 and 3 of 6 free ids")
    bench.available_override = None
    for _ in range(30):
        start = bench.cycle + 2
        for lane in range(LANES):
            beats = bench.packet(length=300, src_port=lane, mask=0xFF ^ (1 << lane), tc=2)
            beats[0].at = start
            bench.send(beats, lane=lane)
        await bench.cycles(2)
    await bench.drain()
    await bench.quiet_check("ids held by both lanes")
    await bench.empty_queues()
    await finish(bench)


def id_edge_cases(free):
    """(lane 1's replicas, passes) at the edge of the free-id rule beside a lane-0 packet to
    eight ports, with the free ids counted up to 16."""
    room = min(16 if free is None else free, 16) - 8
    if room >= 8:
        return [(8, True)]
    if room < 2:
        return [(2, False)]
    return [(room, True), (room + 1, False)]


@cocotb.test()
async def test_tl_free_ids_up_to_16(dut):
    """The free ids counted up to 16: lane 1's multicast packet beside lane 0's to all eight
    ports passes the free-id rule when both fit in the count, on each side of the edge, as the
    count crosses 16 and stays there. Below 8, lane 0 is dropped and still counts."""
    bench = await bring_up(dut, name="tl_free_ids_up_to_16")
    lane_zero = dict(length=64, src_port=0, mask=0xFF, tc=1)
    for free in (7, 8, 10, 12, 13, 15, 16, 17, 24, None):
        bench.id_cap = free
        await bench.cycles(2)
        first = ["ADMIT"] if free is None or free >= 8 else ["MCAST"]
        for replicas, passes in id_edge_cases(free):
            await pair(bench, [first, ["ADMIT"] if passes else ["MCAST"]],
                       [dict(lane_zero), dict(length=64, src_port=1, mask=(1 << replicas) - 1, tc=2)],
                       note=f"{free} free ids, lane 1 to {replicas} ports")
            await bench.empty_queues()
    bench.id_cap = None
    if bench.stats["mcast_kept8"] < 8:
        bench.error("too few lane-0 packets kept eight replicas, so the case did not test what it names")
    await finish(bench)


@cocotb.test()
async def test_tl_pfc_arrivals(dut):
    """Lossless packets of two groups in one cycle report each group on its own lane, into
    headroom and out of it."""
    bench = await bring_up(dut, name="tl_pfc_arrivals")
    await apply(bench, settings_with(bench, lossless={0: 0x08, 1: 0x08}, g_alpha={3: 0, 11: 0},
                                     g_headroom={3: 30, 11: 30}, ingress_pool=200))
    for index in range(12):
        await pair(bench, [None, None],
                   [dict(length=3 * 256, src_port=0, pri=3, tc=3, mask=0x04),
                    dict(length=2 * 256, src_port=1, pri=3, tc=3, mask=0x04 if index % 2 else 0x30)],
                   note=f"lossless pair {index}")
    await bench.quiet_check("headroom in use")
    await bench.empty_queues()
    await finish(bench)


def two_lane_traffic(profile, rng, load, wrong_share=0.02):
    def traffic(bench):
        for lane in range(LANES):
            if len(bench.lanes[lane].beats) < 2 and len(bench.free_cells) > 128 and rng.random() < load:
                beats = random_packet(bench, rng, profile)
                src_port = lane + 2 * rng.randrange(4)
                if rng.random() < wrong_share:
                    src_port ^= 1
                for beat in beats:
                    beat.src_port = src_port
                bench.send(beats, lane=lane)
    return traffic


async def random_two_lane(dut, profile, seed, cycles=3000, phases=4):
    bench = await bring_up(dut, seed=seed, name=f"tl_random_{profile}")
    rng = random.Random(seed)
    for phase in range(phases):
        bench.commit(random_settings(bench, rng, profile))
        bench.mode = rng.choice([MODE_4X100G, MODE_8X50G])
        bench.port_up = {MODE_4X100G: 0x0F, MODE_8X50G: 0xFF}[bench.mode] & rng.choice([0xFF, 0xFF, rng.randrange(256)])
        bench.storm = rng.choice([0, 0, 1 << rng.randrange(64)])
        bench.id_cap = rng.choice([None, None, rng.randrange(0, 24)])
        await bench.cycles(2)
        bench.traffic = two_lane_traffic(profile, rng, rng.choice([0.5, 1.0]))
        bench.pop_rate = rng.choice([0.3, 0.6, 1.0])
        bench.release_rate = rng.choice([0.5, 0.9])
        bench.internal_release_rate = rng.choice([0.0, 0.5])
        bench.drop_ready_rate = rng.choice([1.0, 7 / 8])
        bench.chain_ready_rate = rng.choice([1.0, 0.5])
        await bench.cycles(cycles)
        bench.traffic = None
        await bench.quiet_check(f"phase {phase} of {profile}", full=phase == phases - 1)
        bench.internal_release_rate = 0.0
        if rng.random() < 0.3:
            await bench.empty_queues()
    bench.drop_ready_rate = bench.chain_ready_rate = 1.0
    bench.log.info("stats %s", dict(bench.stats))
    bench.check()


@cocotb.test()
async def test_tl_random_unicast(dut):
    await random_two_lane(dut, "unicast", 31)


@cocotb.test()
async def test_tl_random_multicast(dut):
    await random_two_lane(dut, "multicast", 32)


@cocotb.test()
async def test_tl_random_lossless(dut):
    await random_two_lane(dut, "lossless", 33)


@cocotb.test()
async def test_tl_random_errors(dut):
    await random_two_lane(dut, "errors", 34)


@cocotb.test()
async def test_tl_random_ecn(dut):
    await random_two_lane(dut, "ecn", 35)



@cocotb.test()
async def test_tl_arrivals_only_with_charges(dut):
    """A lane reports a PFC arrival only in the cycle of its own charged decision, also in the
    cycles in which a full hand-over or a held free port stalls admission. With no multicast
    traffic the arrival's id room is the whole of the smaller of the group limit and the pool."""
    bench = await bring_up(dut, name="tl_arrivals_only_with_charges")
    rng = random.Random(41)
    settings = settings_with(bench, egress_pool=6, mc_id_pool=40, lossless={port: 0x08 for port in range(8)},
                             g_headroom={group: 30 for group in range(64)})
    check_arrival = bench._check_arrival

    def check_room(beat, decision, verdict, arrival):
        check_arrival(beat, decision, verdict, arrival)
        if arrival is None:
            return
        room = min(settings.g_id_limit[verdict.charge.group], settings.mc_id_pool)
        bench.stats["arrival id rooms checked"] += 1
        if arrival["room"] != room:
            bench.error(f"PFC arrival id room of group {verdict.charge.group} in cycle {decision}: "
                        f"expected {room} with no ids in use, seen {arrival['room']}")

    bench._check_arrival = check_room
    bench.chain_ready_rate = 0.3
    bench.drop_ready_rate = 0.5
    await apply(bench, settings)
    for index in range(80):
        for lane in range(LANES):
            beats = bench.packet(length=rng.choice([64, 600, 2000]), src_port=lane + 2 * rng.randrange(4),
                                 pri=rng.choice([0, 3]), tc=rng.randrange(8), mask=1 << rng.randrange(8),
                                 gap=rng.choice([0, 0, 3]))
            if rng.random() < 0.3 and len(beats) > 1:
                beats = beats[:1]
                beats[-1].eop = 1
            bench.send(beats, lane=lane)
        if index % 10 == 9:
            await bench.drain()
            await bench.empty_queues()
    await bench.drain()
    bench.chain_ready_rate = bench.drop_ready_rate = 1.0
    await bench.cycles(4)

    # Every arrival of a charged decision was taken by its decision, so any left is stray
    for lane in range(LANES):
        stray = sorted(bench.lanes[lane].arrivals)
        if stray:
            bench.error(f"lane {lane}: {len(stray)} PFC arrivals without a charged decision, "
                        f"first in cycle {stray[0]}")
    if not bench.stats["stall cycles"] or bench.stats["arrival id rooms checked"] < 40:
        bench.error("too few stalls or arrivals, so the case did not test what it names")
    await finish(bench)


@cocotb.test()
async def test_tl_id_headroom_cancel(dut):
    """A failed multicast packet that holds id headroom gives its ids back to the headroom
    first. The next packet of its group, decided in any of the cycles after the reversal, finds
    the shared ids still full and goes to the id headroom again."""
    bench = await bring_up(dut, name="tl_id_headroom_cancel")
    port, pri = 2, 3
    group = port * 8 + pri
    await apply(bench, settings_with(bench, mc_id_pool=16, lossless={port: 1 << pri}, g_id_limit={group: 4},
                                     g_id_headroom={group: 4}))
    for gap in range(6):
        note = f"gap {gap}"
        shared = bench.packet(length=64, src_port=port, pri=pri, tc=pri, mask=0x0F, note=note)
        failed = bench.packet(length=3 * 256, src_port=port, pri=pri, tc=pri, mask=0xF0, note=note)[:2]
        failed[-1].eop = 1
        last = bench.packet(length=64, src_port=port, pri=pri, tc=pri, mask=0x0F, gap=gap, note=note)
        for beats in (shared, failed, last):
            bench.send(beats, lane=0)
        await bench.drain()
        # Replica id rules: 4 ids fill the limit, the next 4 go to the id headroom, and the
        # headroom is given back first
        for beats, expected in ((shared, ["ADMIT"]), (failed, ["ADMIT"]), (last, ["ADMIT"])):
            found = find_verdict(bench, beats[0])
            if found is None:
                bench.error(f"{note}: a first beat was never decided")
            elif events_of(found[2]) != expected:
                bench.error(f"{note}: the model gives {events_of(found[2])}, the case expects {expected}")
            elif beats is not shared and not found[2].charge.id_headroom:
                bench.error(f"{note}: the model charges the shared ids, the case expects the id headroom")
        await bench.quiet_check(note)
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_tl_id_pool_between_groups(dut):
    """The shared id pool that a decision sees counts the ids that a packet of another group
    took in the cycle before, on either lane, and the ids that a failed packet of another group
    gave back."""
    bench = await bring_up(dut, name="tl_id_pool_between_groups")
    await apply(bench, settings_with(bench, mc_id_pool=8))

    # Replica id rules: 4 of 8 ids taken leave too few for a packet to six ports
    for first_lane, second_lane in ((0, 0), (1, 0), (0, 1)):
        note = f"lanes {first_lane} then {second_lane}"
        start = bench.cycle + 4
        first = bench.packet(length=64, src_port=first_lane, mask=0x0F, note=note)
        second = bench.packet(length=64, src_port=2 + second_lane, mask=0xFC, note=note)
        first[0].at = start
        second[0].at = start + 1
        bench.send(first, lane=first_lane)
        bench.send(second, lane=second_lane)
        await bench.drain()
        for beats, expected in ((first, ["ADMIT"]), (second, ["MCAST"])):
            found = find_verdict(bench, beats[0])
            if found is None:
                bench.error(f"{note}: a first beat was never decided")
            elif events_of(found[2]) != expected:
                bench.error(f"{note}: the model gives {events_of(found[2])}, the case expects {expected}")
        await bench.empty_queues()

    # A failed packet's ids come back to the pool, so a packet to six ports fits once the
    # failure is seen, in whichever cycle after it the packet is decided
    admitted = 0
    for gap in range(6):
        note = f"gap {gap}"
        failed = bench.packet(length=3 * 256, src_port=0, mask=0x0F, note=note)[:2]
        failed[-1].eop = 1
        other = bench.packet(length=64, src_port=2, mask=0xFC, gap=gap, note=note)
        bench.send(failed, lane=0)
        bench.send(other, lane=0)
        await bench.drain()
        found = find_verdict(bench, other[0])
        if found is not None and events_of(found[2]) == ["ADMIT"]:
            admitted += 1
        await bench.quiet_check(note)
        await bench.empty_queues()
    if not admitted:
        bench.error("no packet was decided after the failure, so the case did not test what it names")
    await finish(bench)
