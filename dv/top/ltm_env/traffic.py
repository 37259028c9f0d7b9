"""Enqueue beat plans: good packets and every kind of broken stream."""
from dataclasses import dataclass, replace

from .params import cells_of_len


@dataclass
class BeatPlan:
    serial: int
    index: int
    sop: int
    eop: int
    length: int = 64
    src_port: int = 0
    pri: int = 0
    tc: int = 0
    port_mask: int = 1
    ect: int = 0
    discard: int = 0
    # Cycle before which the beat is not offered
    not_before: int = 0
    # Enqueue lane in the two-lane build, None for the source port's own lane
    lane: int = None


class PacketFactory:
    """Numbers packets and turns them into beat plans."""

    def __init__(self):
        self.serial = 0

    def _next_serial(self):
        self.serial += 1
        return self.serial

    def packet(self, length, port=0, tc=0, src_port=0, pri=0, ect=0, discard=0,
               port_mask=None, beats=None, eop_at=None):
        """Beats of one packet; beats and eop_at bend the cell count for error cases."""
        serial = self._next_serial()
        mask = (1 << port) if port_mask is None else port_mask
        count = beats if beats is not None else max(1, cells_of_len(length))
        last = count - 1 if eop_at is None else eop_at
        plans = []
        for index in range(count):
            plans.append(BeatPlan(serial=serial, index=index, sop=int(index == 0),
                                  eop=int(index == last), length=length, src_port=src_port,
                                  pri=pri, tc=tc, port_mask=mask, ect=ect, discard=discard))
        return plans

    def orphan(self, count=1):
        """Beats without enq_sop, outside any packet."""
        serial = self._next_serial()
        return [BeatPlan(serial=serial, index=index, sop=0, eop=int(index == count - 1))
                for index in range(count)]


def on_lane(plans, lane):
    """Every beat of the packet on a given enqueue lane, right or wrong."""
    return [replace(plan, lane=lane) for plan in plans]


def delayed(plans, cycle):
    """The first beat waits for a cycle."""
    if plans:
        plans[0] = replace(plans[0], not_before=cycle)
    return plans
