"""Link partner: sends pause toward our egress and answers our pause after a delay."""
import math
from collections import deque

from .params import NUM_PORTS, NUM_PRIS
from .pins import Drive, read


class LinkPartner:
    """rx_pause bit port * 8 + class is driven response_delay cycles after a request.

    With follow_pfc set, the partner also reads pfc_xoff and stops starting new frames of
    a paused (source port, priority) the same number of cycles later.

    With follow_frames(), it acts as the MAC of every ingress port instead: each pfc_send
    frame reaches it frame_delay cycles later, pauses the priorities set in the frame for
    the frame's quanta and resumes the others. A source asks may_start() before it starts
    a frame, and a frame already started is finished.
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
        self.listeners = []
        self.frame_delay = None
        self.quantum_cycles = 0.0
        self.frames = deque()
        self.paused_until = [0] * (NUM_PORTS * NUM_PRIS)
        self.frames_applied = 0

    def reset(self):
        self.level = 0
        self.changes.clear()
        self.xoff_seen.clear()
        self.ingress_paused = 0
        self.frames.clear()
        self.paused_until = [0] * (NUM_PORTS * NUM_PRIS)

    def pause(self, port, tc, on, cycle):
        """The partner sends pause (or its end) for a class of one of our egress ports."""
        self.changes.append((cycle + self.response_delay, port * 8 + tc, int(on)))

    def may_send(self, src_port, pri):
        """Checked by the ingress agent at each first beat. In frame mode the source has
        already asked may_start when the frame began."""
        if self.frame_delay is not None:
            return True
        return not (self.ingress_paused >> (src_port * NUM_PRIS + pri)) & 1

    def follow_frames(self, delay, quantum_cycles):
        """delay: cycles from pfc_send to the partner's reaction; quantum_cycles: one pause
        quantum (512 bit times) at the ingress port's speed."""
        self.frame_delay = delay
        self.quantum_cycles = quantum_cycles

    def restart_frames(self):
        """A new link: frames on their way are dropped and no priority is paused."""
        self.frames.clear()
        self.paused_until = [0] * (NUM_PORTS * NUM_PRIS)

    def may_start(self, src_port, pri, cycle):
        return cycle >= self.paused_until[src_port * NUM_PRIS + pri]

    def paused(self, cycle):
        """Mask of (port, priority) bits the partner holds back now."""
        mask = 0
        for bit, until in enumerate(self.paused_until):
            if cycle < until:
                mask |= 1 << bit
        return mask

    def drive(self, cycle):
        while self.changes and self.changes[0][0] <= cycle:
            _, bit, on = self.changes.popleft()
            self.level = (self.level | (1 << bit)) if on else (self.level & ~(1 << bit))
        self.rx_pause.set(self.level)
        while self.xoff_seen and self.xoff_seen[0][0] + self.response_delay <= cycle:
            self.ingress_paused = self.xoff_seen.popleft()[1]
        while self.frames and self.frames[0][0] <= cycle:
            due, port, vector, quanta = self.frames.popleft()
            for pri in range(NUM_PRIS):
                bit = port * NUM_PRIS + pri
                if (vector >> pri) & 1:
                    self.paused_until[bit] = due + math.ceil(quanta * self.quantum_cycles)
                else:
                    self.paused_until[bit] = due
            self.frames_applied += 1

    def sample(self, cycle):
        dut = self.env.dut
        if self.follow_pfc:
            self.xoff_seen.append((cycle, read(dut.pfc_xoff)))
        if self.frame_delay is None and not self.listeners:
            return
        send = read(dut.pfc_send)
        xoff = read(dut.pfc_xoff) if (send or self.listeners) else 0
        quanta = read(dut.pfc_quanta) if send else 0
        if send and self.frame_delay is not None:
            for port in range(NUM_PORTS):
                if (send >> port) & 1:
                    self.frames.append((cycle + self.frame_delay, port, (xoff >> (8 * port)) & 0xFF,
                                        (quanta >> (16 * port)) & 0xFFFF))
        for listener in self.listeners:
            listener(cycle, xoff, send, quanta)
