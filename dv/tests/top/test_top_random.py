# =============================================================================
# test_top_random.py : long random runs with skewed links
# =============================================================================
import cocotb
import numpy as np

from common import scenario
from pjt_tb import run_scenario
from pjt_tb.stimulus import LATENCY

CROSSINGS = 2000


def no_drops(board):
    errors = []
    lengths = {0: 23, 1: 47}
    if len(board.latencies) != 1:
        errors.append(f"latency not constant: {sorted(board.latencies)}")
    elif min(board.latencies) > {0: 24, 1: 49}[board.scenario.tag_build]:
        errors.append(f"latency {min(board.latencies)} above the limit")
    board.notes.append(f"measured latency {sorted(board.latencies)} cycles, specified "
                       f"{lengths[board.scenario.tag_build]}")
    return errors


async def random_run(dut, seed, faults):
    run = scenario(dut, f"random_{seed}", crossings=CROSSINGS, seed=seed, skew=42, orbit=36)
    rng = np.random.default_rng(seed + 1000)
    for _ in range(faults):
        n = int(rng.integers(1, CROSSINGS - 2))
        link = int(rng.integers(0, 18))
        kind = rng.integers(0, 3)
        if kind == 0:
            run.corrupt(link, n)
        elif kind == 1:
            run.lose(link, n, [int(rng.integers(0, 14))])
        else:
            run.wrong_bc(link, n, int(rng.integers(0, 4096)))
    run.checks.append(no_drops)
    board = await run_scenario(dut, run)
    dut._log.info(f"latency {sorted(board.latencies)} (specified {LATENCY[run.tag_build]})")


@cocotb.test()
async def test_random_clean(dut):
    await random_run(dut, 11, 0)
