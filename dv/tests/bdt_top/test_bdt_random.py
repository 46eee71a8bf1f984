# =============================================================================
# test_bdt_random.py : random jets on skewed inputs and full ensembles
# =============================================================================
import cocotb

from common import check_latency, intact, expect_beats, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import BIAS, HT_THRESHOLD, MASS_SHIFT, THRESHOLD, write


def clean_beats(run):
    return expect_beats({b: {"EMPTY": 0, "DISABLED": 0, "BAD_MASK": 0} for b in range(run.crossings)
                         if intact(run, b)})


@cocotb.test()
async def test_random_skewed(dut):
    run = scenario(dut, "random_skewed", seed=101, crossings=60, skew=44, arrival=38, orbit=24, junk=True)
    run.random_config()
    run.random_trees()
    run.finalize()

    # New shadows between markers, applied at the orbit of crossing 48
    rng = run.rng
    run.at(run.start(30) + 3,
           write(HT_THRESHOLD, int(rng.integers(0, 300)), label="ht threshold"),
           write(MASS_SHIFT, int(rng.integers(0, 32)), label="mass shift"),
           write(BIAS, int(rng.integers(-4000, 4000)) & 0x3FFFFF, label="bias"),
           write(THRESHOLD + 8, int(rng.integers(-3000, 3000)) & 0xFFFFFF, label="threshold 2"))
    run.checks.append(check_latency(minimum=run.crossings - 2))
    run.checks.append(clean_beats(run))
    await run_scenario(dut, run)


@cocotb.test()
async def test_random_masked_input(dut):
    run = scenario(dut, "random_masked_input", seed=102, crossings=40, skew=30, arrival=20, orbit=24)
    run.random_config()
    masked = int(run.rng.integers(0, run.num_inputs))
    run.mask_inputs(1 << masked)
    run.random_trees()
    run.checks.append(check_latency(minimum=run.crossings - 2))
    run.checks.append(clean_beats(run))
    await run_scenario(dut, run)
