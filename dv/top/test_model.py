"""Reference model checks, run without driving the block."""
import cocotb

from ltm_env import selftest


@cocotb.test()
async def reference_model(dut):
    count = selftest.run_all()
    dut._log.info("%d reference model checks passed", count)
