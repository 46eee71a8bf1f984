# =============================================================================
# test_top_random_faults.py : long random run with sparse link faults
# =============================================================================
import cocotb

from test_top_random import random_run


@cocotb.test()
async def test_random_with_faults(dut):
    await random_run(dut, 23, 12)
