"""Queue flush and port down: what the model frees, and register polling with a deadline."""
from . import regs
from .env import WatchdogError
from .params import NUM_CLASSES, queue_of


def _free_packet(model, packet, first):
    """Cells from index first on are freed inside the block, each as a charged release."""
    rest = packet.cells[first:]
    resv = max(0, packet.resv_cells - first)
    model.occ.group_depart(packet.group, resv, len(rest))
    for cell in rest:
        model._take(cell, ("packet", packet.pid), None)
    model.packets.pop(packet.pid, None)


def free_queue(model, queue, keep=0):
    """The block frees every waiting packet of a queue but the oldest keep, which were
    already scheduled and still leave. Returns the number of packets freed."""
    pending = model.pending[queue]
    kept = [pending.popleft() for _ in range(min(keep, len(pending)))]
    freed = 0
    while pending:
        packet = pending.popleft()
        if not packet.popped:
            packet.popped = True
            model.occ.queue_depart(queue, packet.ncells)
        _free_packet(model, packet, 0)
        freed += 1
    pending.extend(kept)
    return freed


def free_port(model, port):
    """A port that went down: its queues and the unsent rest of a half-sent packet are
    freed inside the block. Returns (packets freed, cells of the half-sent packet freed)."""
    freed = sum(free_queue(model, queue_of(port, tc)) for tc in range(NUM_CLASSES))
    rest = 0
    packet = model.in_progress[port]
    if packet is not None:
        rest = packet.ncells - packet.emitted
        _free_packet(model, packet, packet.emitted)
        model.in_progress[port] = None
    return freed, rest


class FreedEarly:
    """Cells the block frees itself may be handed out again before the test knows which
    packets it freed. An allocation of a cell still held by a waiting packet of a queue
    being flushed, or by the half-sent packet of a port that is down, shows that the
    block freed that packet, so the model frees it there and then."""

    def __init__(self, env):
        self.model = env.model
        self.queues = set()
        self.ports = set()
        self.packets = 0
        on_alloc = self.model.on_alloc

        def on_alloc_checked(cell):
            self._freed(cell)
            on_alloc(cell)

        self.model.on_alloc = on_alloc_checked

    def _freed(self, cell):
        model = self.model
        owner = model.owner.get(cell)
        if not isinstance(owner, tuple):
            return
        packet = model.packets.get(owner[1])
        if packet is None:
            return
        if packet.queue in self.queues or packet.port in self.ports:
            if packet in model.pending[packet.queue]:
                model.pending[packet.queue].remove(packet)
                if not packet.popped:
                    packet.popped = True
                    model.occ.queue_depart(packet.queue, packet.ncells)
                _free_packet(model, packet, 0)
                self.packets += 1
                return
        if packet.port in self.ports and model.in_progress[packet.port] is packet:
            _free_packet(model, packet, packet.emitted)
            model.in_progress[packet.port] = None
            self.packets += 1


def flush_done_bit(low, high, queue):
    return ((high << 32 | low) >> queue) & 1


async def read_flush_done(env, queue):
    low = await env.apb.read_ok(regs.FLUSH_DONE_LO)
    high = await env.apb.read_ok(regs.FLUSH_DONE_HI)
    return flush_done_bit(low, high, queue)


async def poll(env, read, predicate, limit, what, gap=16):
    """Read until predicate holds; a value that never comes is a failure."""
    deadline = env.cycle + limit
    while True:
        value = await read()
        if predicate(value):
            return value
        if env.cycle > deadline:
            raise WatchdogError(f"{what} not seen within {limit} cycles (last read 0x{value:x}); "
                                f"{env.describe()}")
        await env.cycles(gap)


async def start_flush(env, queue):
    """Write the flush command; returns the cycle the write completed in."""
    await env.apb.write_ok(regs.QUEUE_FLUSH, queue)
    written = env.cycle
    # A read of FLUSH_DONE needs two idle cycles after the write to see it
    await env.cycles(2)
    return written


async def wait_flush_done(env, queue, limit):
    return await poll(env, lambda: read_flush_done(env, queue), lambda bit: bit == 1, limit,
                      f"FLUSH_DONE bit of queue {queue}")


async def wait_drained(env, ports_mask, limit):
    return await poll(env, lambda: env.apb.read_ok(regs.PORT_DRAINED),
                      lambda value: value & ports_mask == ports_mask, limit,
                      f"PORT_DRAINED 0x{ports_mask:02x}")
