"""Packet source with a rate per queue, held back while the queue is at its cap."""
import random
from dataclasses import dataclass

from .params import cells_of_len, queue_of
from .traffic import PacketFactory

CATCH_UP = 64


@dataclass
class Flow:
    port: int
    tc: int
    rate: float
    cap: int
    lengths: tuple
    src_port: int = 0
    pri: int = 0
    enabled: bool = True
    next_time: float = 0.0
    offered_packets: int = 0
    offered_bytes: int = 0
    capped_calls: int = 0

    @property
    def queue(self):
        return queue_of(self.port, self.tc)


class PacedSource:
    """Plans for the ingress agent, one packet per call.

    Each flow offers its rate in cells per cycle. A flow is held back while its queue's
    occupancy, as the model counts it, is at its cap, and its offer does not build up
    meanwhile. An empty list means nothing is due in this cycle.
    """

    def __init__(self, env, seed=1, factory=None):
        self.env = env
        self.rng = random.Random(seed)
        self.factory = factory or PacketFactory()
        self.flows = []
        self.stopped = False

    def add(self, port, tc, rate, cap, lengths, src_port=0, pri=0):
        """lengths is (low, high) in bytes, drawn uniformly."""
        flow = Flow(port=port, tc=tc, rate=rate, cap=cap, lengths=tuple(lengths), src_port=src_port,
                    pri=pri, next_time=float(self.env.cycle))
        self.flows.append(flow)
        return flow

    def occupancy(self, queue):
        occ = self.env.model.occ
        return occ.queue_resv[queue] + occ.queue_shared[queue]

    def _capped(self, flow):
        return self.occupancy(flow.queue) >= flow.cap

    def _destination(self, flow):
        return {"port": flow.port}

    def __iter__(self):
        return self

    def __next__(self):
        if self.stopped:
            raise StopIteration
        now = self.env.cycle
        best = None
        for flow in self.flows:
            if not flow.enabled:
                continue
            if self._capped(flow):
                flow.next_time = max(flow.next_time, now)
                flow.capped_calls += 1
                continue
            if best is None or flow.next_time < best.next_time:
                best = flow
        if best is None or best.next_time > now:
            return []
        length = self.rng.randint(*best.lengths)
        # An offer that fell behind catches up over at most CATCH_UP cycles
        best.next_time = max(best.next_time, now - CATCH_UP) + cells_of_len(length) / best.rate
        best.offered_packets += 1
        best.offered_bytes += length
        return self.factory.packet(length, **self._destination(best), tc=best.tc, src_port=best.src_port,
                                   pri=best.pri)
