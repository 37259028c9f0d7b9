"""Control outputs known from the end of reset on, with every flop and RAM starting unknown.

Written for the gate-level netlist, which has no initial values. Inputs stay idle, so the
outputs depend on the reset alone.
"""
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from ltm_env.scoreboard import ScoreboardError

CLOCK_PS = 2604
RESET_CYCLES = 4
# Cycles after init_done in which the outputs are still watched
AFTER_INIT = 200
CONTROL_OUTPUTS = ["alloc_valid", "enq_ready", "egr_valid", "egr_sop", "egr_eop", "pfc_xoff",
                   "pfc_send", "pfc_quanta", "pready", "pslverr", "irq", "init_done"]
IDLE_INPUTS = ["alloc_ready", "enq_valid", "enq_cell", "enq_sop", "enq_eop", "enq_len",
               "enq_src_port", "enq_pri", "enq_tc", "enq_port_mask", "enq_ect", "enq_discard",
               "egr_credit", "rel_valid", "rel_cell", "rel_tag", "rx_pause", "psel", "penable",
               "pwrite", "paddr", "pwdata", "pstrb", "pprot"]


def unknown_outputs(dut):
    return [f"{name}={getattr(dut, name).value}" for name in CONTROL_OUTPUTS
            if not getattr(dut, name).value.is_resolvable]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def control_outputs_known_after_reset(dut):
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))

    num_cells = 1 << len(dut.alloc_cell)
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # The last reset edge has been taken: from here on every control output is known
    await ReadOnly()
    unknown = unknown_outputs(dut)
    if unknown:
        raise ScoreboardError(f"unknown after reset: {', '.join(unknown)}")

    init_cycle = None
    cycle = 0
    while init_cycle is None or cycle < init_cycle + AFTER_INIT:
        await FallingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        unknown = unknown_outputs(dut)
        if unknown:
            raise ScoreboardError(f"cycle {cycle} after reset: unknown {', '.join(unknown)}")
        if init_cycle is None and dut.init_done.value:
            init_cycle = cycle
            dut._log.info("init_done after %d cycles", cycle)
        if cycle > 2 * num_cells + AFTER_INIT:
            raise ScoreboardError(f"init_done still low {cycle} cycles after reset")
