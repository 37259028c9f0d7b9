"""Admission unit tests: directed cases and random traffic, every decision against the model."""
import random

import cocotb

from adm_bench import AdmissionBench
from adm_model import EVENT_NAMES, POP_DELAY, RELEASE_DELAY, Settings
from ltm_env.params import cells_of_len


async def bring_up(dut, seed=1, name="bench", mode=2, ports=0xFF):
    bench = AdmissionBench(dut, seed=seed, name=name)
    bench.mode = mode
    bench.port_up = ports
    await bench.start()
    await bench.cycles(4)
    return bench


@cocotb.test()
async def test_smoke(dut):
    bench = await bring_up(dut)
    for index in range(6):
        bench.send(bench.packet(length=64 + 300 * index, src_port=1, pri=2, tc=index % 8, mask=1 << (index % 4)))
    bench.send(bench.packet(length=600, mask=0x0F, tc=3))
    await bench.drain()
    await bench.quiet_check()
    await bench.empty_queues()
    bench.log.info("stats %s", dict(bench.stats))
    bench.check()


# Random traffic

PROFILES = {
    # name: (multicast share, error share, lossless share, long packet share)
    "unicast": (0.05, 0.05, 0.3, 0.15),
    "multicast": (0.6, 0.05, 0.3, 0.1),
    "lossless": (0.2, 0.03, 0.8, 0.3),
    "errors": (0.2, 0.4, 0.3, 0.2),
    "ecn": (0.0, 0.0, 0.2, 0.1),
}


def random_settings(bench, rng, profile):
    settings = Settings.reset(bench.num_cells, bench.num_replicas)
    settings.egress_pool = rng.choice([40, 120, 400, rng.randrange(0, 1000)])
    settings.ingress_pool = rng.choice([40, 120, 400, rng.randrange(0, 1000)])
    settings.mc_id_pool = rng.choice([6, 16, 40, rng.randrange(0, 120)])
    if profile == "multicast":
        # Small egress pools cut lossy multicast at the egress free count
        settings.egress_pool = rng.choice([8, 16, 40, 120])
    for queue in range(64):
        settings.q_min[queue] = rng.choice([0, 0, 2, 8, 40])
        settings.q_alpha[queue] = rng.choice([15, 15, rng.randrange(0, 11)])
        kmin = rng.randrange(0, 24)
        settings.ecn_kmin[queue] = kmin
        settings.ecn_kmax[queue] = kmin + rng.randrange(0, 24)
        settings.ecn_pmax[queue] = rng.choice([0, 1, 1, 40000])
        settings.ecn_slope[queue] = rng.choice([0, 1, 5000])
        ctrl = rng.randrange(4)
        if profile == "ecn":
            settings.ecn_kmin[queue] = kmin = rng.randrange(0, 6)
            settings.ecn_kmax[queue] = kmin + rng.randrange(2, 16)
            settings.ecn_pmax[queue] = rng.choice([1, 40000, 65535])
            settings.ecn_slope[queue] = rng.choice([1, 5000, 20000])
            ctrl = rng.randrange(1, 4)
        settings.ecn_enable[queue] = ctrl & 1
        settings.ecn_drop[queue] = ctrl >> 1
    for group in range(64):
        settings.g_alpha[group] = rng.choice([15, rng.randrange(0, 11), rng.randrange(5, 11)])
        settings.g_headroom[group] = rng.choice([0, 20, 80, 300])
        settings.g_id_limit[group] = rng.choice([bench.num_replicas, 8, 20, rng.randrange(0, 60)])
        settings.g_id_headroom[group] = rng.choice([0, 8, 24, 64])
    for port in range(8):
        bits = rng.sample(range(8), rng.randrange(0, 5))
        settings.lossless[port] = sum(1 << bit for bit in bits)
    return settings


def random_packet(bench, rng, profile):
    mcast, errors, lossless_share, long_share = PROFILES[profile]
    live = bench.settings
    src_port = rng.randrange(3)
    lossless_pris = [pri for pri in range(8) if (live.lossless[src_port] >> pri) & 1]
    if lossless_pris and rng.random() < lossless_share:
        pri = rng.choice(lossless_pris)
    else:
        pri = rng.randrange(4)
    tc = rng.randrange(4) if profile != "ecn" else rng.randrange(2)
    length = rng.randrange(1, 9217) if rng.random() < long_share else rng.randrange(1, 1025)
    mode_ports = {0: 0x03, 1: 0x0F, 2: 0xFF}[bench.mode]
    if rng.random() < mcast:
        mask = rng.randrange(1, 256) & (mode_ports | rng.choice([0, 0x30, 0xC0]))
        if not mask:
            mask = 0x03
    else:
        mask = 1 << rng.randrange(8 if rng.random() < 0.1 else bin(mode_ports).count("1"))
    kwargs = dict(length=length, src_port=src_port, pri=pri, tc=tc, mask=mask, ect=rng.randrange(2),
                  gap=rng.choice([0, 0, 0, 1, 3]))
    if rng.random() < errors:
        kind = rng.randrange(7)
        if kind == 0:
            kwargs["length"] = rng.choice([0, 9217, 16383])
            return bench.packet(beats=rng.randrange(1, 4), **kwargs)
        if kind == 1:
            kwargs["mask"] = 0
        elif kind == 2:
            kwargs["discard"] = 1
        elif kind == 3:
            # Ends early or late, or runs into the next first beat
            count = cells_of_len(length)
            beats = bench.packet(beats=count, **kwargs)
            choice = rng.randrange(3)
            if choice == 0 and count > 1:
                cut = rng.randrange(1, count)
                beats = beats[:cut]
                beats[-1].eop = 1
            elif choice == 1:
                beats[-1].eop = 0
                extra = bench.packet(beats=rng.randrange(1, 3), **kwargs)
                for beat in extra:
                    beat.sop = 0
                    beat.eop = 0
                beats += extra
            elif count > 1:
                beats = beats[:rng.randrange(1, count)]
                beats[-1].eop = 0
            return beats
        elif kind == 4:
            beats = bench.packet(beats=1, **kwargs)
            beats[0].sop = 0
            return beats
    return bench.packet(**kwargs)


def random_traffic(profile, rng, load=0.7):
    def traffic(bench):
        # The allocation port runs dry before the bench's addresses do
        if len(bench.beats) < 2 and len(bench.free_cells) > 64 and rng.random() < load:
            bench.send(random_packet(bench, rng, profile))
    return traffic


RANDOM_CYCLES = 4000
RANDOM_PHASES = 5


async def random_run(bench, rng, profile, cycles, phases):
    """Phases of random traffic, each with its own settings, ports and storms, with
    backpressure on the free port and the chain hand-over."""
    for phase in range(phases):
        bench.commit(random_settings(bench, rng, profile))
        bench.mode = rng.choice([0, 1, 2, 2])
        bench.port_up = {0: 0x03, 1: 0x0F, 2: 0xFF}[bench.mode] & rng.choice([0xFF, 0xFF, rng.randrange(256)])
        bench.storm = rng.choice([0, 0, 1 << rng.randrange(64), rng.getrandbits(64) & rng.getrandbits(64)])
        bench.id_cap = rng.choice([None, None, rng.randrange(0, 24)])
        await bench.cycles(2)
        bench.traffic = random_traffic(profile, rng, load=rng.choice([0.3, 0.7, 1.0]))
        bench.pop_rate = rng.choice([0.1, 0.3, 0.6]) if profile != "ecn" else rng.choice([0.05, 0.1])
        bench.release_rate = rng.choice([0.2, 0.5, 0.9])
        bench.drop_ready_rate = rng.choice([1.0, 7 / 8])
        bench.chain_ready_rate = rng.choice([1.0, 0.5])
        await bench.cycles(cycles)
        bench.traffic = None
        await bench.quiet_check(f"phase {phase} of {profile}", full=phase == phases - 1)
        if rng.random() < 0.3:
            await bench.empty_queues()
    bench.drop_ready_rate = bench.chain_ready_rate = 1.0


async def random_profile(dut, profile, seed):
    bench = await bring_up(dut, seed=seed, name=f"random_{profile}")
    rng = random.Random(seed)
    await random_run(bench, rng, profile, RANDOM_CYCLES, RANDOM_PHASES)
    bench.log.info("stats %s", dict(bench.stats))
    bench.check()


@cocotb.test()
async def test_random_unicast(dut):
    await random_profile(dut, "unicast", 11)


@cocotb.test()
async def test_random_multicast(dut):
    await random_profile(dut, "multicast", 12)


@cocotb.test()
async def test_random_lossless(dut):
    await random_profile(dut, "lossless", 13)


@cocotb.test()
async def test_random_errors(dut):
    await random_profile(dut, "errors", 14)


@cocotb.test()
async def test_random_ecn(dut):
    await random_profile(dut, "ecn", 15)


@cocotb.test()
async def test_random_mixed(dut):
    """Every profile in turn on one bench, so each starts from the counts the last one left."""
    bench = await bring_up(dut, seed=16, name="random_mixed")
    rng = random.Random(16)
    for profile in PROFILES:
        await random_run(bench, rng, profile, RANDOM_CYCLES // 2, 2)
    bench.log.info("stats %s", dict(bench.stats))
    bench.check()


# Directed cases

def settings_with(bench, **fields):
    """The reset live set with some fields changed; lists are given as {index: value}."""
    settings = Settings.reset(bench.num_cells, bench.num_replicas)
    for name, value in fields.items():
        if isinstance(value, dict):
            target = getattr(settings, name)
            for index, item in value.items():
                target[index] = item
        else:
            setattr(settings, name, value)
    return settings


async def apply(bench, settings):
    bench.commit(settings)
    await bench.cycles(3)


async def one(bench, expected_events, **packet):
    """Send one packet, wait for its decision and compare the model's events with the
    outcome the documents give for the case."""
    count = len(bench.decisions)
    bench.send(bench.packet(**packet))
    await bench.drain()
    verdict = bench.decisions[count][3]
    names = sorted(EVENT_NAMES[event] for event in verdict.events)
    if names != sorted(expected_events):
        bench.error(f"case {packet.get('note', '')}: the model gives {names}, the case expects {sorted(expected_events)}")
    return verdict


async def finish(bench):
    await bench.quiet_check("end of case")
    await bench.empty_queues()
    bench.log.info("stats %s", dict(bench.stats))
    bench.check()


@cocotb.test()
async def test_decision_table(dut):
    """One packet per row of the decision table, first rule wins."""
    bench = await bring_up(dut, name="decision_table", mode=2, ports=0x7F)
    await apply(bench, settings_with(bench, egress_pool=10, ingress_pool=40, lossless={1: 0x03},
                                     q_alpha={1: 0}, g_alpha={8: 0}, g_headroom={8: 4},
                                     ecn_drop={5: 1, 13: 1}, ecn_enable={5: 1, 13: 1},
                                     g_id_limit={2: 1, 8: 1}))
    bench.storm = 1 << 3
    await bench.cycles(3)
    rows = [
        (["BAD_LEN"], dict(length=0, mask=0x80, beats=1, note="length 0 to a down port")),
        (["BAD_LEN"], dict(length=9217, beats=2, note="length 9,217")),
        (["EMPTY_MASK"], dict(length=64, mask=0, note="empty mask")),
        (["PORT_DOWN"], dict(length=64, mask=0x80, note="port down")),
        (["DISCARD"], dict(length=64, mask=0x81, discard=1, note="discard with one port down")),
        (["WD_DROP"], dict(length=64, tc=3, mask=0x01, note="storm")),
        (["THRESHOLD"], dict(length=11 * 256, note="lossy over the egress pool")),
        (["ADMIT"], dict(length=2 * 256, src_port=1, pri=1, tc=1, note="lossless skips the queue check")),
        (["LOSSLESS"], dict(length=5 * 256, src_port=1, pri=0, note="lossless over its group and headroom")),
        (["ECN_DROP"], dict(length=64, tc=5, ect=0, note="ECN drop at the ramp end")),
        (["ADMIT", "ECN_MARK"], dict(length=64, tc=5, ect=1, note="ECN mark at the ramp end")),
        (["THRESHOLD"], dict(length=11 * 256, mask=0x06, note="multicast, no replica fits")),
        (["ECN_DROP"], dict(length=64, tc=5, mask=0x03, ect=0, note="multicast, every replica on an ECN ramp")),
        (["MCAST"], dict(length=64, src_port=0, pri=2, mask=0x06, note="lossy multicast without ids")),
        (["LOSSLESS"], dict(length=64, src_port=1, pri=0, mask=0x06, note="lossless multicast without ids")),
        (["MCAST"], dict(length=64, mask=0x0E, note="fewer free ids in the block than replicas")),
        (["ADMIT", "WD_DROP"], dict(length=64, tc=3, mask=0x09, note="storm takes one port")),
        (["ADMIT"], dict(length=64, mask=0x03, note="otherwise")),
    ]
    for events, packet in rows:
        bench.available_override = 2 if "fewer free ids" in packet["note"] else None
        verdict = await one(bench, events, **packet)
        if verdict.admitted:
            await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_one_port_left(dut):
    """A multicast mask left with one port by a port down is a unicast packet to it with its
    queue minimum and ECN ramp; one left by a storm stays multicast with one replica, all its
    cells shared, on that replica's own ramp."""
    bench = await bring_up(dut, name="one_port_left", mode=2, ports=0xFD)
    await apply(bench, settings_with(bench, q_min={2: 4, 18: 4}, ecn_enable={18: 1, 2: 1}))
    bench.storm = 1 << 26
    await bench.cycles(3)
    verdict = await one(bench, ["ADMIT", "ECN_MARK"], length=600, tc=2, mask=0x06, ect=1, note="port 1 down")
    if verdict.charge.resv != 3:
        bench.error("one port left by a port down: the model charges no reserved cells")
    verdict = await one(bench, ["ADMIT", "ECN_MARK", "WD_DROP"], length=600, tc=2, mask=0x09, ect=1,
                        note="port 3 in a storm")
    if verdict.charge.resv != 0 or verdict.marks != 0x01:
        bench.error("one port left by a storm: the model charges reserved cells or does not mark")
    await finish(bench)


@cocotb.test()
async def test_multicast_queue_checks(dut):
    """Each replica judged on its own queue's alpha and counts, ports with alpha 0 to 7."""
    bench = await bring_up(dut, name="multicast_queue_checks")
    await apply(bench, settings_with(bench, egress_pool=100, q_alpha={port * 8 + 2: port for port in range(8)}))
    verdict = await one(bench, ["ADMIT"], length=3 * 256, tc=2, mask=0xFF, note="alpha per port")
    if verdict.kept != 0xFC:
        bench.error(f"the model keeps {verdict.kept:02x}, the case expects fc")
    await finish(bench)


async def preload(bench, queue_port, tc, cells, src_port=7, pri=7):
    """One lossy packet left in a queue, for a later pop."""
    bench.send(bench.packet(length=cells * 256, src_port=src_port, pri=pri, tc=tc, mask=1 << queue_port))
    await bench.drain()


@cocotb.test()
async def test_pop_meets_decision(dut):
    """A pop in each cycle around a decision that it decides, unicast and multicast: a decision
    sees every pop up to the cycle before it (first beat accepted in t, decision in t + 3)."""
    bench = await bring_up(dut, name="pop_meets_decision")
    await apply(bench, settings_with(bench, egress_pool=100, q_alpha={11: 6}))
    for mask in (0x02, 0x0A):
        for offset in range(-1, 5):
            await preload(bench, 1, 3, 34)
            start = bench.cycle + 4
            beats = bench.packet(length=4 * 256, src_port=0, pri=0, tc=3, mask=mask, note=f"pop at t{offset:+d}")
            beats[0].at = start
            bench.send(beats)
            bench.schedule_pop(start + offset, 11)
            count = len(bench.decisions)
            await bench.drain()
            beat, accept, decision, verdict = bench.decisions[count]
            if accept != start:
                bench.error(f"the case's first beat was accepted in cycle {accept}, not {start}")
            seen = offset <= 2 - POP_DELAY
            if bool(verdict.kept & 0x02) != seen:
                bench.error(f"pop at t{offset:+d}: the model {'keeps' if verdict.kept & 2 else 'drops'} port 1")
            await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_release_meets_decision(dut):
    """A release in each cycle around a decision that it decides: a lossy packet that fits its
    group's shared limit only once a shared cell of the group has left."""
    bench = await bring_up(dut, name="release_meets_decision")
    loading = settings_with(bench, ingress_pool=40)
    testing = settings_with(bench, ingress_pool=18)
    for offset in range(-1, 5):
        # Group 9 holds 34 shared cells, popped at once so their releases are free to come
        await apply(bench, loading)
        await preload(bench, 2, 0, 34, src_port=1, pri=1)
        queued = bench.queues[16].popleft()
        bench.schedule_pop(bench.cycle + 2, 16)
        bench.queues[16].appendleft(queued)
        await bench.cycles(4)
        bench.releasable.clear()
        # Releases of all but one now, the last one in the cycle under test; an 18-cell packet
        # fits the ingress pool of 18 only without that cell
        for index in range(33):
            bench.schedule_release(bench.cycle + 2 + index // 2, dict(src_port=1, pri=1, resv=0))
        await bench.cycles(24)
        await apply(bench, testing)
        start = bench.cycle + 6
        beats = bench.packet(length=18 * 256, src_port=1, pri=1, tc=1, mask=0x08, note=f"release at t{offset:+d}")
        beats[0].at = start
        bench.send(beats)
        bench.schedule_release(start + offset, dict(src_port=1, pri=1, resv=0))
        count = len(bench.decisions)
        await bench.drain()
        beat, accept, decision, verdict = bench.decisions[count]
        if accept != start:
            bench.error(f"the case's first beat was accepted in cycle {accept}, not {start}")
        if verdict.admitted != (offset <= 2 - RELEASE_DELAY):
            bench.error(f"release at t{offset:+d}: the model {'admits' if verdict.admitted else 'drops'} the packet")
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_replica_ids(dut):
    """SR-3: a lossless group with no shared id room fills its id headroom exactly and then
    drops; a lossy group stops at its id limit; a returned id leaves headroom first."""
    bench = await bring_up(dut, name="replica_ids")
    await apply(bench, settings_with(bench, lossless={1: 0x01}, g_id_limit={8: 0, 2: 5}, g_id_headroom={8: 8}))
    await one(bench, ["ADMIT"], length=64, src_port=1, pri=0, mask=0x0F, note="id headroom 4 of 8")
    await one(bench, ["ADMIT"], length=64, src_port=1, pri=0, mask=0xF0, note="id headroom 8 of 8")
    await one(bench, ["LOSSLESS"], length=64, src_port=1, pri=0, mask=0x03, note="id headroom full")
    await one(bench, ["ADMIT"], length=64, src_port=0, pri=2, mask=0x07, note="lossy, 3 of 5 ids")
    await one(bench, ["ADMIT"], length=64, src_port=0, pri=2, mask=0x03, note="lossy, 5 of 5 ids")
    await one(bench, ["MCAST"], length=64, src_port=0, pri=2, mask=0x03, note="lossy, id limit reached")
    await bench.quiet_check("ids held")
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_ecn_ramp_edges(dut):
    """The ramp at KMIN - 1, KMIN, KMIN + 1 with probability 1, KMAX - 1 and KMAX, for marks and
    drops, with the queue count held still around each decision."""
    bench = await bring_up(dut, name="ecn_ramp_edges")
    await apply(bench, settings_with(bench, ecn_kmin={8: 4}, ecn_kmax={8: 8}, ecn_slope={8: 1}, ecn_pmax={8: 0},
                                     ecn_enable={8: 1}, ecn_drop={8: 1}, lossless={0: 0x02}))
    for count in (3, 4, 5, 7, 8, 9):
        if count:
            await preload(bench, 1, 0, count)
        await bench.cycles(8)
        always = count >= 8
        await one(bench, ["ADMIT", "ECN_MARK"] if always else ["ADMIT"], length=64, tc=0, mask=0x02, ect=1,
                  note=f"mark at a count of {count}")
        await bench.cycles(8)
        await one(bench, ["ECN_DROP"] if count + 1 >= 8 else ["ADMIT"], length=64, tc=0, mask=0x02, ect=0,
                  note=f"drop at a count of {count + 1}")
        await bench.cycles(8)
        await one(bench, ["ADMIT"], length=64, tc=0, mask=0x02, ect=0, pri=1, note="lossless is never ECN-dropped")
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_reversal_meets_release(dut):
    """DR-6 and SR-2: a 36-cell packet charged to headroom fails at its last beat after 20 older
    cells of its group were released, with the 20th release and a pop of the group around the
    reversal; the reversal is by cell total with the departure rules."""
    bench = await bring_up(dut, name="reversal_meets_release")
    await apply(bench, settings_with(bench, lossless={1: 0x01}, g_alpha={8: 0}, g_headroom={8: 80},
                                     q_min={2: 6}))
    for offset in (0, 1, 2, 3, 4):
        await preload(bench, 0, 2, 20, src_port=1, pri=0)
        await preload(bench, 0, 2, 4, src_port=1, pri=0)
        bench.schedule_pop(bench.cycle + 2, 2)
        await bench.cycles(4)
        bench.releasable.clear()
        beats = bench.packet(length=36 * 256, src_port=1, pri=0, tc=2, mask=0x01, eop_at=34, beats=35,
                             note="fails at its last beat")
        start = bench.cycle + 4
        beats[0].at = start
        bench.send(beats)
        for index in range(19):
            bench.schedule_release(start + 2 + index, dict(src_port=1, pri=0, resv=int(index < 6)))
        # The failing beat is accepted in start + 34 and reversed in start + 37
        bench.schedule_release(start + 35 + offset, dict(src_port=1, pri=0, resv=0))
        bench.schedule_pop(start + 35 + offset, 2)
        await bench.drain()
        await bench.quiet_check(f"reversal with a release at +{offset}", full=False)
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_dr1_sr6(dut):
    """DR-1: a multicast packet to a queue under its minimum is charged all shared, a unicast one
    reserved up to the minimum with resv tags; SR-6: alpha 8 over a pool with few free cells."""
    bench = await bring_up(dut, name="dr1_sr6")
    await apply(bench, settings_with(bench, q_min={1: 4, 9: 4}, egress_pool=6, ingress_pool=100, q_alpha={17: 10}))
    verdict = await one(bench, ["ADMIT"], length=3 * 256, tc=1, mask=0x03, note="multicast under the minimum")
    if verdict.charge.resv:
        bench.error("DR-1: the model charges multicast cells as reserved")
    verdict = await one(bench, ["ADMIT"], length=3 * 256, tc=1, mask=0x01, note="unicast under the minimum")
    if verdict.charge.resv != 3:
        bench.error("DR-1: the model does not charge the unicast packet reserved")
    await bench.empty_queues()
    await one(bench, ["ADMIT"], length=6 * 256, tc=1, mask=0x04, note="SR-6: all six free cells")
    await bench.empty_queues()
    await one(bench, ["THRESHOLD"], length=7 * 256, tc=1, mask=0x04, note="SR-6: alpha 8 allows 48, the pool 6")
    await finish(bench)


@cocotb.test()
async def test_commit_meets_decision(dut):
    """A commit in each cycle around a first beat: the packet takes the live set of the cycle
    after its first beat is accepted, whole (the pool of the new set drops it)."""
    bench = await bring_up(dut, name="commit_meets_decision")
    old = settings_with(bench)
    new = settings_with(bench, egress_pool=2, q_min={0: 0})
    for offset in range(-2, 4):
        await apply(bench, old)
        await bench.cycles(4)
        start = bench.cycle + 6
        beats = bench.packet(length=3 * 256, tc=0, mask=0x01, note=f"commit at t{offset:+d}")
        beats[0].at = start
        count = len(bench.decisions)
        bench.send(beats)
        while bench.cycle < start + offset - 1:
            await bench.cycles(1)
        bench.commit(new)
        await bench.drain()
        beat, accept, decision, verdict = bench.decisions[count]
        if accept != start:
            bench.error(f"the case's first beat was accepted in cycle {accept}, not {start}")
        # The new set is live from cycle t + offset, and the packet reads it in t + 1
        if verdict.admitted != (offset > 1):
            bench.error(f"commit at t{offset:+d}: the model gives {[EVENT_NAMES[e] for e in verdict.events]}")
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_fail_at_first_beat(dut):
    """An admitted packet that fails at its own first beat: a single beat with eop whose length
    needs two cells, and a one-cell packet without eop. Each counts as admitted and as a cell
    count error, is charged at its decision and reversed whole, its cell goes to the walker
    as a partial chain, and a multicast one reserves its ids and cancels them."""
    bench = await bring_up(dut, name="fail_at_first_beat")
    await one(bench, ["ADMIT"], length=300, beats=1, note="two-cell length, one beat")
    await one(bench, ["ADMIT"], length=300, beats=1, mask=0x0F, note="multicast, two-cell length, one beat")
    beats = bench.packet(length=64, beats=1, note="one cell without eop")
    beats[0].eop = 0
    bench.send(beats)
    await bench.drain()
    await finish(bench)


@cocotb.test()
async def test_dr10_headroom(dut):
    """DR-10: a lossless jumbo that crosses its group's shared limit goes to headroom whole,
    reported to PFC with its headroom in the decision cycle; the next one that no longer fits the
    headroom is dropped; releases take headroom first."""
    bench = await bring_up(dut, name="dr10_headroom")
    await apply(bench, settings_with(bench, ingress_pool=200, g_alpha={9: 6}, g_headroom={9: 40},
                                     lossless={1: 0x02}))
    await one(bench, ["ADMIT"], length=36 * 256, src_port=1, pri=1, note="36 shared, limit 100")
    await one(bench, ["ADMIT"], length=36 * 256, src_port=1, pri=1, note="72 would pass 82")
    verdict = await one(bench, ["ADMIT"], length=36 * 256, src_port=1, pri=1, note="jumbo into headroom")
    if not verdict.charge.headroom:
        bench.error("DR-10: the model does not charge the jumbo to headroom")
    await one(bench, ["LOSSLESS"], length=36 * 256, src_port=1, pri=1, note="headroom full")
    await bench.quiet_check("headroom in use")
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_id_return_meets_decision(dut):
    """A replica pop in each cycle around a multicast decision that its id return decides: a
    decision in t + 3 sees the returns of pops up to t. Then the shared id pool at its edge."""
    bench = await bring_up(dut, name="id_return_meets_decision")
    await apply(bench, settings_with(bench, g_id_limit={2: 3}))
    for offset in range(-2, 4):
        # Group 2 holds two ids; one more packet of two fits only once one comes back
        bench.send(bench.packet(length=64, src_port=0, pri=2, tc=1, mask=0x03))
        await bench.drain()
        start = bench.cycle + 6
        beats = bench.packet(length=64, src_port=0, pri=2, tc=1, mask=0x0C, note=f"id pop at t{offset:+d}")
        beats[0].at = start
        bench.send(beats)
        bench.schedule_pop(start + offset, 1)
        count = len(bench.decisions)
        await bench.drain()
        beat, accept, decision, verdict = bench.decisions[count]
        if accept != start:
            bench.error(f"the case's first beat was accepted in cycle {accept}, not {start}")
        if verdict.admitted != (offset <= 0):
            bench.error(f"id pop at t{offset:+d}: the model {'admits' if verdict.admitted else 'drops'} the packet")
        await bench.empty_queues()
    await apply(bench, settings_with(bench, mc_id_pool=6))
    await one(bench, ["ADMIT"], length=64, src_port=3, pri=0, mask=0x0F, note="pool 4 of 6")
    await one(bench, ["ADMIT"], length=64, src_port=4, pri=0, mask=0x03, note="pool 6 of 6")
    await one(bench, ["MCAST"], length=64, src_port=5, pri=0, mask=0x03, note="pool full")
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_id_cancel_meets_pop(dut):
    """A multicast packet that fails at its second beat gives its ids back while a replica of an
    older packet of the same group is popped, the pop swept over the cycles around the cancel:
    the shared id pool takes each return once."""
    bench = await bring_up(dut, name="id_cancel_meets_pop")
    for offset in range(8):
        bench.send(bench.packet(length=64, src_port=0, pri=2, tc=1, mask=0x03))
        await bench.drain()
        start = bench.cycle + 6
        beats = bench.packet(length=3 * 256, src_port=0, pri=2, tc=1, mask=0x0C, eop_at=1, beats=2,
                             note=f"fails with a pop at +{offset}")
        beats[0].at = start
        bench.send(beats)
        bench.schedule_pop(start + offset, 1)
        await bench.drain()
        await bench.quiet_check(f"cancel with a pop at +{offset}", full=False)
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_limit_counts_departing_cells(dut):
    """A dynamic limit counts as used the cells whose departure lands in the decision cycle,
    the pool-free check does not. Another group (queue) holds 20 of a pool of 40 and gives one
    cell back around the decision of a 21-cell packet whose limit is the free count (alpha 1):
    it is admitted only when the cell has left before the decision cycle."""
    bench = await bring_up(dut, name="limit_counts_departing_cells")
    for side in ("ingress", "egress"):
        if side == "ingress":
            settings = settings_with(bench, ingress_pool=40, g_alpha={0: 7})
        else:
            settings = settings_with(bench, egress_pool=40, q_alpha={0: 7})
        await apply(bench, settings)
        for offset in range(-1, 4):
            await preload(bench, 3, 5, 20, src_port=4, pri=4)
            if side == "ingress":
                queued = bench.queues[29].popleft()
                bench.schedule_pop(bench.cycle + 2, 29)
                bench.queues[29].appendleft(queued)
                await bench.cycles(4)
                # One of its releases is the one under test, the rest come at the end
                bench.releasable.pop()
            start = bench.cycle + 6
            beats = bench.packet(length=21 * 256, src_port=0, pri=0, tc=0, mask=0x01,
                                 note=f"{side} departure at t{offset:+d}")
            beats[0].at = start
            bench.send(beats)
            if side == "ingress":
                bench.schedule_release(start + offset, dict(src_port=4, pri=4, resv=0))
            else:
                bench.schedule_pop(start + offset, 29)
            count = len(bench.decisions)
            await bench.drain()
            beat, accept, decision, verdict = bench.decisions[count]
            if accept != start:
                bench.error(f"the case's first beat was accepted in cycle {accept}, not {start}")
            if verdict.admitted != (offset <= 0):
                bench.error(f"{side} departure at t{offset:+d}: the model {'admits' if verdict.admitted else 'drops'}")
            await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_ramp_meets_pop(dut):
    """The ECN ramp count is two cycles older than the counts of the decision: a queue of 8
    cells (KMAX 8, always marks) loses 4 of them by a pop around the decision of an ECN-capable
    packet, and the mark shows which count the ramp took."""
    bench = await bring_up(dut, name="ramp_meets_pop")
    await apply(bench, settings_with(bench, ecn_kmin={10: 6}, ecn_kmax={10: 8}, ecn_enable={10: 1}))
    for offset in range(-3, 3):
        await preload(bench, 1, 2, 4)
        await preload(bench, 1, 2, 4)
        start = bench.cycle + 6
        beats = bench.packet(length=64, tc=2, mask=0x02, ect=1, note=f"pop at t{offset:+d}")
        beats[0].at = start
        bench.send(beats)
        bench.schedule_pop(start + offset, 10)
        count = len(bench.decisions)
        await bench.drain()
        beat, accept, decision, verdict = bench.decisions[count]
        if accept != start:
            bench.error(f"the case's first beat was accepted in cycle {accept}, not {start}")
        bench.log.info("pop at t%+d: %s", offset, [EVENT_NAMES[e] for e in verdict.events])
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset of admission alone in mid-traffic, three times, from different random states of
    its counters and pipeline, then a beat in the first cycle after each reset, and random
    traffic checked from the clean state."""
    bench = await bring_up(dut, seed=17, name="reset_mid_traffic")
    rng = random.Random(17)
    for round_index in range(3):
        bench.commit(random_settings(bench, rng, "errors"))
        bench.traffic = random_traffic("multicast", rng, load=1.0)
        bench.pop_rate, bench.release_rate = 0.3, 0.5
        await bench.cycles(rng.randrange(300, 900))
        bench.traffic = None
        bench.pop_rate = bench.release_rate = 0.0
        await bench.reset_mid_traffic()
        await bench.drain()
        await random_run(bench, rng, "unicast", 800, 1)
    await finish(bench)


@cocotb.test()
async def test_port_down_meets_decision(dut):
    """port.up falls in each cycle around a first beat: the first stage takes the port state
    of the cycle after the beat is accepted, as it takes the settings."""
    bench = await bring_up(dut, name="port_down_meets_decision")
    for offset in range(-2, 4):
        bench.port_up = 0xFF
        await bench.cycles(4)
        start = bench.cycle + 6
        beats = bench.packet(length=300, tc=4, mask=0x20, note=f"port 5 down at t{offset:+d}")
        beats[0].at = start
        count = len(bench.decisions)
        bench.send(beats)
        while bench.cycle < start + offset - 1:
            await bench.cycles(1)
        bench.port_up = 0xDF
        await bench.drain()
        beat, accept, decision, verdict = bench.decisions[count]
        if accept != start:
            bench.error(f"the case's first beat was accepted in cycle {accept}, not {start}")
        if verdict.admitted != (offset > 1):
            bench.error(f"port down at t{offset:+d}: the model gives {[EVENT_NAMES[e] for e in verdict.events]}")
        await bench.empty_queues()
    bench.port_up = 0xFF
    await finish(bench)


@cocotb.test()
async def test_storm_and_free_ids_meet_decision(dut):
    """A storm starts, and the replicator's free id count falls below two, in each cycle around
    a first beat: the storm is taken in the cycle before the decision, for unicast and
    multicast alike, and the free ids in the decision cycle."""
    bench = await bring_up(dut, name="storm_and_free_ids")
    for kind in ("storm", "multicast storm", "free ids"):
        for offset in range(-2, 6):
            bench.storm = 0
            bench.available_override = None
            await bench.cycles(4)
            start = bench.cycle + 6
            mask = {"storm": 0x20, "multicast storm": 0x70, "free ids": 0x30}[kind]
            beats = bench.packet(length=300, tc=4, mask=mask, note=f"{kind} at t{offset:+d}")
            beats[0].at = start
            count = len(bench.decisions)
            bench.send(beats)
            while bench.cycle < start + offset - 1:
                await bench.cycles(1)
            if kind == "free ids":
                bench.available_override = 1
                seen = offset <= 3
            else:
                bench.storm = 1 << 44
                seen = offset <= 2
            await bench.drain()
            beat, accept, decision, verdict = bench.decisions[count]
            if accept != start:
                bench.error(f"the case's first beat was accepted in cycle {accept}, not {start}")
            expected = {"storm": 0x00, "multicast storm": 0x50, "free ids": 0x00}[kind] if seen else mask
            if verdict.kept != expected:
                bench.error(f"{kind} at t{offset:+d}: the model keeps {verdict.kept:02x}, the case expects {expected:02x}")
            bench.storm = 0
            bench.available_override = None
            await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_ecn_kmax_below_kmin(dut):
    """A ramp with ECN_KMAX below ECN_KMIN, by the interface's rules in order: no mark below
    KMIN, always from KMIN on."""
    bench = await bring_up(dut, name="ecn_kmax_below_kmin")
    await apply(bench, settings_with(bench, ecn_kmin={8: 6}, ecn_kmax={8: 3}, ecn_pmax={8: 0},
                                     ecn_enable={8: 1}))
    for count in (2, 4, 6):
        if count:
            await preload(bench, 1, 0, count)
        await bench.cycles(8)
        await one(bench, ["ADMIT", "ECN_MARK"] if count >= 6 else ["ADMIT"], length=64, tc=0, mask=0x02, ect=1,
                  note=f"KMAX 3, KMIN 6, count {count}")
        await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_multicast_replica_ecn_and_pool(dut):
    """Each replica on its own queue's ramp with its own port's draw, marked or dropped alone;
    a lossy packet keeps the replicas left lowest port first while they fit the egress pool
    together (the interface's example of ports 1, 2, 5 and 6 with 10 and 7 free cells); a
    lossless one keeps them all."""
    bench = await bring_up(dut, name="multicast_replica_ecn_and_pool")
    never = 1000
    await apply(bench, settings_with(bench, ecn_enable={9: 1, 17: 1, 41: 1},
                                     ecn_kmin={17: never}, ecn_kmax={17: never}))
    verdict = await one(bench, ["ADMIT", "ECN_MARK"], length=64, tc=1, mask=0x66, ect=1,
                        note="marks on ports 1 and 5")
    if verdict.marks != 0x22:
        bench.error(f"the model marks {verdict.marks:02x}, the case expects 22")
    await bench.empty_queues()
    for pool, kept in ((10, 0x42), (7, 0x02)):
        await apply(bench, settings_with(bench, egress_pool=pool, q_alpha={17: 0}, ecn_drop={41: 1},
                                         lossless={1: 0x01}))
        verdict = await one(bench, ["ADMIT"], length=4 * 256, tc=1, mask=0x66, note=f"egress pool {pool}")
        if verdict.kept != kept or verdict.threshold != 0x66 & ~kept:
            bench.error(f"egress pool {pool}: the model keeps {verdict.kept:02x}, the case expects {kept:02x}")
        await bench.empty_queues()
    verdict = await one(bench, ["ADMIT"], length=4 * 256, src_port=1, pri=0, tc=1, mask=0x66,
                        note="lossless past the egress pool")
    if verdict.kept != 0x66:
        bench.error(f"lossless: the model keeps {verdict.kept:02x}, the case expects 66")
    await bench.empty_queues()
    await finish(bench)


@cocotb.test()
async def test_egress_use_past_range(dut):
    """Lossless 36-cell broadcasts to eight ports take the egress use past the range of
    EGRESS_USED, which then reads its largest value, and every count comes back."""
    bench = await bring_up(dut, name="egress_use_past_range")
    await apply(bench, settings_with(bench, lossless={2: 0x01}))
    packets = (1 << bench.occ_w) // (36 * 8) + 2
    for _ in range(packets):
        bench.send(bench.packet(length=9216, src_port=2, pri=0, tc=3, mask=0xFF))
    await bench.drain(limit=packets * 40 + 1000)
    if bench.model.egress_used() < 1 << bench.occ_w:
        bench.error(f"the case reaches an egress use of {bench.model.egress_used()} only")
    await bench.quiet_check("egress use past its range")
    await bench.empty_queues(limit=200000)
    await finish(bench)
