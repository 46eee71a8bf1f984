# =============================================================================
# test_pf_throughput.py : 2,000 full crossings back to back
# =============================================================================
import cocotb

from common import candidate_mix, check_final, check_latency, expect_empty, scenario
from pjt_pf_tb import run_scenario
from pjt_pf_tb.stimulus import CROSSING

CROSSINGS = 2000


def back_to_back(board):
    """One frame every 14 cycles with out_valid high throughout."""
    cycles = [board.matched[b].header_cycle for b in sorted(board.matched)]
    gaps = sorted({later - earlier for earlier, later in zip(cycles, cycles[1:])})
    board.notes.append(f"{len(cycles)} frames, header spacing {gaps} cycles")
    errors = []
    if len(cycles) != CROSSINGS:
        errors.append(f"{len(cycles)} frames for {CROSSINGS} crossings")
    if gaps != [CROSSING]:
        errors.append(f"header spacing {gaps} cycles, expected {CROSSING}")
    return errors


@cocotb.test()
async def test_throughput(dut):
    run = scenario(dut, "throughput", seed=201, crossings=CROSSINGS, orbit=400, clusters=6, tracks=12)
    run.checks.append(expect_empty([]))
    run.checks.append(back_to_back)
    run.checks.append(check_latency(minimum=CROSSINGS))
    run.checks.append(check_final)
    run.checks.append(candidate_mix)
    await run_scenario(dut, run)
