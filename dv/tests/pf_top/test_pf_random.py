# =============================================================================
# test_pf_random.py : random events on skewed inputs
# =============================================================================
import cocotb

from common import candidate_mix, check_final, check_latency, expect_empty, scenario
from pjt_pf_tb import run_scenario


def clean(run):
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=run.crossings))
    run.checks.append(check_final)
    run.checks.append(candidate_mix)


@cocotb.test()
async def test_random_skewed(dut):
    run = scenario(dut, "random_skewed", seed=101, crossings=48, orbit=24, junk=True)
    clean(run)
    await run_scenario(dut, run)


@cocotb.test()
async def test_random_full_links(dut):
    run = scenario(dut, "random_full_links", seed=102, crossings=40, orbit=16, tracks=12)
    clean(run)
    await run_scenario(dut, run)


@cocotb.test()
async def test_random_masked(dut):
    run = scenario(dut, "random_masked", seed=103, crossings=40, orbit=20, junk=True)
    rng = run.rng
    run.mask(calo=int(rng.integers(0, 1 << run.num_calo)) & ~1, track=int(rng.integers(0, 1 << run.num_track)) & ~1)
    clean(run)
    await run_scenario(dut, run)


@cocotb.test()
async def test_random_new_config(dut):
    run = scenario(dut, "random_new_config", seed=104, crossings=56, orbit=24)
    run.finalize()

    # New shadows between markers, applied at the orbit of crossing 24
    from pjt_pf_tb.stimulus import random_config

    updates = random_config(run.rng, run.num_calo, run.num_track)
    updates["eta_offset"] = run.config["eta_offset"]
    run.change_config(run.start(2), updates)
    clean(run)
    await run_scenario(dut, run)
