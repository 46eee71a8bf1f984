# =============================================================================
# test_pf_latency.py : latency with either kind latest, and the early edge
# =============================================================================
import cocotb

from common import check_final, check_latency, expect_empty, scenario
from pjt_pf_tb import run_scenario, sizes
from pjt_pf_tb.stimulus import CALO_EARLIEST, CALO_LATEST, TRACK_EARLIEST, TRACK_LATEST, latency

CALO_ROOM = CALO_LATEST - CALO_EARLIEST
TRACK_ROOM = TRACK_LATEST - TRACK_EARLIEST


def skewed(dut, name, seed, calo_early, track_early, expected=None, crossings=32):
    """Clean run with the given header lags from the late edge, checked for one latency."""
    run = scenario(dut, name, seed=seed, crossings=crossings, orbit=16, skew=(calo_early, track_early))
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=crossings, expected=expected))
    run.checks.append(check_final)
    return run


async def calo_latest(dut, seed=401):
    """One calorimeter input at the late edge and every track link at least a cycle earlier."""
    num_calo, num_track = sizes(dut)
    calo = [0] + [7 * p % (CALO_ROOM + 1) for p in range(1, num_calo)]
    track = [1 + 9 * t % TRACK_ROOM for t in range(num_track)]
    await run_scenario(dut, skewed(dut, "calo_latest", seed, calo, track))


async def track_latest(dut, seed=402):
    """One track link at the late edge and every calorimeter input at least a cycle earlier."""
    num_calo, num_track = sizes(dut)
    calo = [1 + 11 * p % CALO_ROOM for p in range(num_calo)]
    track = [5 * t % (TRACK_ROOM + 1) for t in range(num_track)]
    track[-1] = 0
    await run_scenario(dut, skewed(dut, "track_latest", seed, calo, track))


@cocotb.test()
async def test_calo_latest(dut):
    await calo_latest(dut)


@cocotb.test()
async def test_track_latest(dut):
    await track_latest(dut)


@cocotb.test()
async def test_both_latest(dut):
    num_calo, num_track = sizes(dut)
    await run_scenario(dut, skewed(dut, "both_latest", 403, [0] * num_calo, [0] * num_track))


@cocotb.test()
async def test_calo_early_edge(dut):
    """Every calorimeter header at s - 44, read correctly beside a track link at the late edge."""
    num_calo, num_track = sizes(dut)
    track = [0] + [TRACK_ROOM] * (num_track - 1)
    await run_scenario(dut, skewed(dut, "calo_early_edge", 404, [CALO_ROOM] * num_calo, track))


@cocotb.test()
async def test_track_early_edge(dut):
    """Every track header at s - 44, read correctly beside a calorimeter input at the late edge."""
    num_calo, num_track = sizes(dut)
    calo = [0] + [CALO_ROOM] * (num_calo - 1)
    await run_scenario(dut, skewed(dut, "track_early_edge", 405, calo, [TRACK_ROOM] * num_track))


@cocotb.test()
async def test_all_early_edge(dut):
    """Every header at s - 44, so the latest last beat is a trailer at s - 31."""
    num_calo, num_track = sizes(dut)
    run = skewed(dut, "all_early_edge", 406, [CALO_ROOM] * num_calo, [TRACK_ROOM] * num_track,
                 expected=latency(num_calo) + TRACK_ROOM)
    await run_scenario(dut, run)
