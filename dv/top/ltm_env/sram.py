"""Packet SRAM seen through cell addresses: one signature per cell."""


class PacketSram:
    def __init__(self):
        self.cells = {}
        self.writes = 0

    def write(self, cell, signature):
        self.cells[cell] = signature
        self.writes += 1

    def read(self, cell):
        return self.cells.get(cell)
