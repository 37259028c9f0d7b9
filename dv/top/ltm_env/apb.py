"""APB access through cocotbext-apb, with pslverr returned to the caller."""
import logging

from cocotbext.apb import ApbMaster, Apb4Bus

from . import regs


class ApbError(AssertionError):
    pass


class ApbAgent:
    """Register reads and writes; pslverr is sampled by us, not by the host."""

    def __init__(self, dut):
        self.dut = dut
        # The host logs a banner and every transfer at INFO level
        host_log = logging.getLogger("cocotb.apb_host")
        if not host_log.filters:
            host_log.addFilter(lambda record: record.levelno >= logging.WARNING)
        # Leave pslverr off the bus, so an answer with pslverr is a result and not an exception
        bus = Apb4Bus(entity=dut, prefix=None, optional_signals=["penable", "pstrb", "pprot"])
        self.host = ApbMaster(bus, dut.clk, timeout_max=64)
        self.accesses = 0

    def _pslverr(self):
        value = self.dut.pslverr.value
        if not value.is_resolvable:
            raise ApbError("pslverr is unknown at the end of a transfer")
        return int(value)

    async def read(self, addr):
        """Returns (data, pslverr)."""
        data = await self.host.read(addr)
        error = self._pslverr()
        self.accesses += 1
        return int.from_bytes(data, "little"), error

    async def write(self, addr, data, strb=-1):
        """Returns pslverr."""
        await self.host.write(addr, data, strb=strb)
        self.accesses += 1
        return self._pslverr()

    async def read_ok(self, addr):
        data, error = await self.read(addr)
        if error:
            raise ApbError(f"read of 0x{addr:04x} answered with pslverr")
        return data

    async def write_ok(self, addr, data):
        if await self.write(addr, data):
            raise ApbError(f"write of 0x{data:x} to 0x{addr:04x} answered with pslverr")

    async def write_expect(self, addr, data, refused):
        """A write whose outcome the model predicts."""
        error = await self.write(addr, data)
        if bool(error) != bool(refused):
            outcome = "refused" if error else "accepted"
            raise ApbError(f"write of 0x{data:x} to 0x{addr:04x} was {outcome}, expected the opposite")
        return error

    async def read_stats_queue(self, queue):
        values = []
        for addr in regs.queue_stats(queue):
            values.append(await self.read_ok(addr))
        return values

    async def read_stats_group(self, group):
        values = []
        for addr in regs.group_stats(group):
            values.append(await self.read_ok(addr))
        return values
