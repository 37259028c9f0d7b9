"""A stand-in for the two-lane top's ports, so the lane agents, the half monitors and the
scoreboard can be exercised without a simulator. It admits every good packet, appends in
the order of last beats (lane 0 first in a cycle), replicates a multicast packet into all
its queues at once and serves each half's ports in turn. It has no thresholds, so traffic
must stay well inside the pools."""
import random
from collections import deque

from .egress import HalfEgressAgent
from .ingress import LaneIngressAgent
from .link_partner import LinkPartner
from .model import RefModel
from .params import LEN_W, NUM_PORTS, Tag, cells_of_len, ports_of_mode
from .scoreboard import Scoreboard
from .sram import PacketSram


class StubValue(int):
    is_resolvable = True


class StubSignal:
    def __init__(self, name, width):
        self._name = name
        self.width = width
        self.stored = 0

    def __len__(self):
        return self.width

    @property
    def value(self):
        return StubValue(self.stored)

    @value.setter
    def value(self, value):
        self.stored = int(value)


class StubDut:
    """Port list of the two-lane top, as far as the agents touch it."""

    def __init__(self, cell_width, lanes=2):
        widths = dict(alloc_valid=lanes, alloc_ready=lanes, alloc_cell=lanes * cell_width, enq_valid=lanes,
                      enq_ready=lanes, enq_cell=lanes * cell_width, enq_sop=lanes, enq_eop=lanes,
                      enq_len=lanes * LEN_W, enq_src_port=lanes * 3, enq_pri=lanes * 3, enq_tc=lanes * 3,
                      enq_port_mask=lanes * NUM_PORTS, enq_ect=lanes, enq_discard=lanes, egr_valid=NUM_PORTS,
                      egr_cell=lanes * cell_width, egr_sop=lanes, egr_eop=lanes, egr_len=lanes * LEN_W,
                      egr_tc=lanes * 3, egr_ce=lanes, egr_tag=lanes * Tag.WIDTH, egr_credit=NUM_PORTS,
                      rel_valid=lanes, rel_cell=lanes * cell_width, rel_tag=lanes * Tag.WIDTH,
                      rx_pause=NUM_PORTS * 8, pfc_xoff=NUM_PORTS * 8, pfc_send=NUM_PORTS,
                      pfc_quanta=NUM_PORTS * 16)
        for name, width in widths.items():
            setattr(self, name, StubSignal(name, width))


def field(signal, lane, width):
    return (signal.stored >> (lane * width)) & ((1 << width) - 1)


class StubBlock:
    def __init__(self, dut, cell_width, mode, credit_depth=16, lanes=2):
        self.dut = dut
        self.cell_width = cell_width
        self.lanes = lanes
        self.ports = ports_of_mode(mode)
        self.free = deque(range(1 << cell_width))
        self.queues = {}
        self.opens = [None] * lanes
        self.sending = [None] * NUM_PORTS
        self.outstanding = [0] * NUM_PORTS
        self.credit_depth = credit_depth
        self.dropped_wrong_lane = 0
        # Releases still to come per multicast cell
        self.releases_left = {}

    def present(self, cycle):
        """Outputs of the cycle, from the state at its start."""
        dut = self.dut
        valid = cells = 0
        for lane in range(self.lanes):
            if len(self.free) > lane:
                valid |= 1 << lane
                cells |= self.free[lane] << (lane * self.cell_width)
        dut.alloc_valid.value = valid
        dut.alloc_cell.value = cells
        dut.enq_ready.value = (1 << self.lanes) - 1

        egr = dict(valid=0, cell=0, sop=0, eop=0, len=0, tc=0, ce=0, tag=0)
        self.emitting = []
        half_ports = self.ports // self.lanes
        for half in range(self.lanes):
            port = half + self.lanes * (cycle % half_ports)
            if self.outstanding[port] >= self.credit_depth:
                continue
            entry = self.sending[port]
            if entry is None:
                waiting = [tc for tc in range(8) if self.queues.get((port, tc))]
                if not waiting:
                    continue
                entry = [self.queues[(port, waiting[0])].popleft(), 0]
                self.sending[port] = entry
            packet, index = entry
            cell = packet["cells"][index]
            last = index == len(packet["cells"]) - 1
            replicas = packet.get("replicas", 1)
            tag = Tag(mcast=int(replicas > 1), rcount_m1=replicas - 1, src_port=packet["src_port"], pri=packet["pri"])
            values = dict(cell=cell, sop=int(index == 0), eop=int(last), len=packet["length"],
                          tc=packet["tc"], ce=0, tag=tag.pack())
            widths = dict(cell=self.cell_width, sop=1, eop=1, len=LEN_W, tc=3, ce=1, tag=Tag.WIDTH)
            egr["valid"] |= 1 << port
            for name, width in widths.items():
                egr[name] |= values[name] << (half * width)
            self.emitting.append((port, last))
        for name, value in egr.items():
            getattr(dut, f"egr_{name}").value = value

    def commit(self):
        """State changes from the cycle's inputs, after the agents sampled."""
        dut = self.dut
        ready = dut.alloc_ready.stored & dut.alloc_valid.stored
        for lane in reversed(range(self.lanes)):
            if (ready >> lane) & 1:
                del self.free[lane]
        for port, last in self.emitting:
            self.outstanding[port] += 1
            self.sending[port][1] += 1
            if last:
                self.sending[port] = None
        for port in range(NUM_PORTS):
            if (dut.egr_credit.stored >> port) & 1:
                self.outstanding[port] -= 1
        for lane in range(self.lanes):
            if (dut.rel_valid.stored >> lane) & 1:
                self._release(field(dut.rel_cell, lane, self.cell_width))
        for lane in range(self.lanes):
            if (dut.enq_valid.stored >> lane) & 1:
                self._beat(lane)

    def _beat(self, lane):
        dut = self.dut
        cell = field(dut.enq_cell, lane, self.cell_width)
        if field(dut.enq_sop, lane, 1):
            src_port = field(dut.enq_src_port, lane, 3)
            self.opens[lane] = dict(cells=[], length=field(dut.enq_len, lane, LEN_W), src_port=src_port,
                                    pri=field(dut.enq_pri, lane, 3), tc=field(dut.enq_tc, lane, 3),
                                    mask=field(dut.enq_port_mask, lane, NUM_PORTS),
                                    drop=src_port % self.lanes != lane)
            self.dropped_wrong_lane += int(self.opens[lane]["drop"])
        packet = self.opens[lane]
        packet["cells"].append(cell)
        if field(dut.enq_eop, lane, 1):
            self.opens[lane] = None
            ports = [port for port in range(self.ports) if (packet["mask"] >> port) & 1]
            if packet["drop"] or not ports or len(packet["cells"]) != cells_of_len(packet["length"]):
                self.free.extend(packet["cells"])
                return
            if len(ports) > 1:
                packet["replicas"] = len(ports)
                for cell in packet["cells"]:
                    self.releases_left[cell] = len(ports)
            for port in ports:
                self.queues.setdefault((port, packet["tc"]), deque()).append(packet)

    def _release(self, cell):
        left = self.releases_left.get(cell)
        if left is not None and left > 1:
            self.releases_left[cell] = left - 1
            return
        self.releases_left.pop(cell, None)
        self.free.append(cell)


class StubEnv:
    """The parts of the environment the agents and the scoreboard use."""

    def __init__(self, mode, seed=1, cell_width=8, multicast=False):
        self.lanes = 2
        self.cell_width = cell_width
        self.num_cells = 1 << cell_width
        self.cycle = 0
        self.dut = StubDut(cell_width)
        self.model = RefModel(self.num_cells, self.lanes)
        self.sram = PacketSram()
        self.link = LinkPartner(self)
        self.ingress = LaneIngressAgent(self, random.Random(seed), self.lanes, cell_width)
        self.egress = HalfEgressAgent(self, random.Random(seed + 1), self.lanes, cell_width)
        self.egress.set_line_rate(mode, self.lanes)
        self.scoreboard = Scoreboard(self)
        if multicast:
            from .multicast import Multicast

            self.multicast = Multicast(self)
        self.model.config.mode = mode
        self.model.config.port_enable = (1 << ports_of_mode(mode)) - 1
        self.model.config.ingress_pool = self.num_cells
        self.block = StubBlock(self.dut, cell_width, mode)
        self.init_done = True
        self.port_down_cycle = {}

    def step(self):
        self.block.present(self.cycle)
        self.ingress.drive(self.cycle)
        self.egress.drive(self.cycle)
        self.ingress.sample(self.cycle)
        self.egress.sample(self.cycle)
        self.block.commit()
        self.cycle += 1

    def run(self, cycles):
        for _ in range(cycles):
            self.step()
