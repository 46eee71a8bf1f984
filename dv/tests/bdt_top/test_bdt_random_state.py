# =============================================================================
# test_bdt_random_state.py : traffic from a random start state
# =============================================================================
import cocotb

from common import check_latency, expect_bad, scenario
from pjt_bdt_tb import run_scenario


@cocotb.test()
async def test_random_start_state(dut):
    run = scenario(dut, "random_start_state", seed=701, crossings=40, skew=36, orbit=24)
    run.random_config()
    run.random_trees()
    run.checks.append(expect_bad(run, {}))
    run.checks.append(check_latency(minimum=run.crossings - 2))
    await run_scenario(dut, run)
