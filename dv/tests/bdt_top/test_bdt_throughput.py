# =============================================================================
# test_bdt_throughput.py : 2,000 crossings back to back with a full ensemble
# =============================================================================
import cocotb

from common import check_latency, scenario, steady_beats
from pjt_bdt_tb import input_frames, run_scenario
from pjt_bdt_tb.stimulus import WINDOW_EARLY, WINDOW_LATE

CROSSINGS = 2000


def crossings_in_and_out(board):
    """Every crossing sent on every input yields one beat, with no EMPTY beat."""
    run = board.scenario
    errors = []
    for p in range(run.num_inputs):
        headers = set(input_frames(board.recorder, p))
        sent = sum(any((run.start(b) - offset, run.bc(b)) in headers
                       for offset in range(WINDOW_LATE, WINDOW_EARLY + 1)) for b in range(run.crossings))
        if sent != run.crossings:
            errors.append(f"input {p}: {sent} frames in the arrival window for {run.crossings} crossings")
    first = run.start(0)
    last = run.start(run.crossings - 1) + 4 + run.latency()
    beats = [data for cycle, data in board.beats if first <= cycle <= last]
    empty = sum((data >> 12) & 1 for data in beats)
    board.notes.append(f"{run.crossings} crossings in, {len(beats)} beats out, {empty} EMPTY")
    if len(beats) != run.crossings:
        errors.append(f"{len(beats)} decision beats in cycles {first} to {last} for {run.crossings} crossings")
    if empty:
        errors.append(f"{empty} EMPTY beats in a clean run")
    return errors


@cocotb.test()
async def test_throughput(dut):
    run = scenario(dut, "throughput", seed=201, crossings=CROSSINGS, skew=40, arrival=45, orbit=500)
    run.random_config()
    run.random_trees()
    run.checks.append(crossings_in_and_out)
    run.checks.append(steady_beats(0, CROSSINGS))
    run.checks.append(check_latency(minimum=CROSSINGS - 2))
    await run_scenario(dut, run)
