"""Reference DWRR of one port: weighted shares and a pick sequence."""
from collections import deque

from .params import SUB_ROUNDS


def expected_shares(weights, backlogged):
    """Share of the port's bytes for each backlogged queue under overload."""
    total = sum(weights[queue] for queue in backlogged)
    return {queue: weights[queue] / total for queue in backlogged}


def share_errors(delivered_bytes, weights, backlogged):
    """Relative error of each backlogged queue's delivered bytes against its share."""
    total = sum(delivered_bytes[queue] for queue in backlogged)
    shares = expected_shares(weights, backlogged)
    errors = {}
    for queue, share in shares.items():
        expected = share * total
        errors[queue] = abs(delivered_bytes[queue] - expected) / expected if expected else 0.0
    return errors


def takes_part(sub_round, weight):
    """A queue of weight w takes part in w of the 128 sub-rounds, spread evenly."""
    reversed_index = int(f"{sub_round:07b}"[::-1], 2)
    return reversed_index < weight


class DwrrReference:
    """Sub-round DWRR over the queues of one port, charged at pick time."""

    def __init__(self, weights, quantum):
        self.weights = list(weights)
        self.quantum = quantum
        self.deficit = [0] * len(weights)
        self.sub_round = SUB_ROUNDS - 1
        self.pointer = 0

    def _next_sub_round(self):
        self.sub_round = (self.sub_round + 1) % SUB_ROUNDS
        for queue, weight in enumerate(self.weights):
            if takes_part(self.sub_round, weight):
                self.deficit[queue] += self.quantum

    def pick(self, backlog):
        """Pick one queue from backlog (deques of packet lengths); returns (queue, length)."""
        if not any(backlog):
            return None, 0
        count = len(self.weights)
        while True:
            for step in range(count):
                queue = (self.pointer + step) % count
                if backlog[queue] and self.deficit[queue] > 0:
                    self.pointer = queue
                    length = backlog[queue].popleft()
                    self.deficit[queue] -= length
                    if self.deficit[queue] <= 0:
                        self.pointer = (queue + 1) % count
                    return queue, length
            self._next_sub_round()

    def run(self, lengths, picks):
        """Bytes per queue after a number of picks with every queue refilled."""
        backlog = [deque(queue_lengths) for queue_lengths in lengths]
        delivered = [0] * len(self.weights)
        for _ in range(picks):
            queue, length = self.pick(backlog)
            if queue is None:
                break
            delivered[queue] += length
            backlog[queue].append(length)
        return delivered
