"""Link partner: sends pause toward our egress and answers our pause after a delay."""
from collections import deque

from .params import NUM_PRIS
from .pins import Drive, read


class LinkPartner:
    """rx_pause bit port * 8 + class is driven response_delay cycles after a request.

    With follow_pfc set, the partner also reads pfc_xoff and stops starting new frames of
    a paused (source port, priority) the same number of cycles later.
    """

    def __init__(self, env):
        self.env = env
        self.rx_pause = Drive(env.dut.rx_pause)
        self.response_delay = 0
        self.level = 0
        self.changes = deque()
        self.follow_pfc = False
        self.xoff_seen = deque()
        self.ingress_paused = 0

    def reset(self):
        self.level = 0
        self.changes.clear()
        self.xoff_seen.clear()
        self.ingress_paused = 0

    def pause(self, port, tc, on, cycle):
        """The partner sends pause (or its end) for a class of one of our egress ports."""
        self.changes.append((cycle + self.response_delay, port * 8 + tc, int(on)))

    def may_send(self, src_port, pri):
        return not (self.ingress_paused >> (src_port * NUM_PRIS + pri)) & 1

    def drive(self, cycle):
        while self.changes and self.changes[0][0] <= cycle:
            _, bit, on = self.changes.popleft()
            self.level = (self.level | (1 << bit)) if on else (self.level & ~(1 << bit))
        self.rx_pause.set(self.level)
        while self.xoff_seen and self.xoff_seen[0][0] + self.response_delay <= cycle:
            self.ingress_paused = self.xoff_seen.popleft()[1]

    def sample(self, cycle):
        if self.follow_pfc:
            self.xoff_seen.append((cycle, read(self.env.dut.pfc_xoff)))
