# =============================================================================
# test_top_timer.py : orbit markers, alignment delay and resync
# =============================================================================
import cocotb

from common import frame_of, register_reads, scenario
from pjt_tb import run_scenario
from pjt_tb.scoreboard import header_fields
from pjt_tb.stimulus import CROSSING, DRAIN, ORBIT_ERROR_COUNT, WINDOW


def orbit_errors(count):
    def check(board):
        reads = register_reads(board, ORBIT_ERROR_COUNT)
        if not reads or reads[-1][1] != count:
            return [f"ORBIT_ERROR_COUNT read {reads[-1][1] if reads else None}, expected {count}"]
        return []

    return check


def no_empty(board):
    empty = [header_fields(frame[1][0])["bc"] for frame in board.frames if header_fields(frame[1][0])["empty"]]
    return [f"empty frames with bc {empty[:10]}"] if empty else []


@cocotb.test()
async def test_orbit_of_101(dut):
    run = scenario(dut, "orbit_101", crossings=116, skew=42, orbit=None)
    run.extra_markers.add(run.marker_cycle(101))
    run.orbit_marker(104)
    run.checks += [orbit_errors(1), no_empty]
    await run_scenario(dut, run)


@cocotb.test()
async def test_marker_errors(dut):
    run = scenario(dut, "marker_errors", crossings=60, skew=20, orbit=None)
    run.orbit_marker(24)
    run.orbit_marker(48)
    run.extra_markers.add(run.marker_cycle(4))
    run.extra_markers.add(run.marker_cycle(30))
    run.extra_markers.add(run.marker_cycle(36) + 5)
    run.extra_markers.add(run.marker_cycle(28))
    run.checks += [orbit_errors(4), no_empty]
    await run_scenario(dut, run)


@cocotb.test()
async def test_align_delay_minimum(dut):
    offsets = [42] * 18
    offsets[3] = 0
    run = scenario(dut, "align_minimum", crossings=30, skew=offsets, delay=0, orbit=12)
    run.checks.append(no_empty)
    await run_scenario(dut, run)


@cocotb.test()
async def test_align_delay_maximum(dut):
    run = scenario(dut, "align_maximum", crossings=30, skew=42, delay=63, orbit=12)
    run.checks.append(no_empty)
    await run_scenario(dut, run)


@cocotb.test()
async def test_align_delay_above_minimum(dut):
    run = scenario(dut, "align_above_minimum", crossings=30, skew=20, delay=30, extra=17, orbit=12)
    run.checks.append(no_empty)
    await run_scenario(dut, run)


@cocotb.test()
async def test_resync_then_relock(dut):
    run = scenario(dut, "resync_relock", crossings=20, skew=30, orbit=16)
    resync = run.start(12) + 5
    run.resync(resync)
    relock = -(-(resync + DRAIN + 10 + 1 - run.origin - 2) // CROSSING) + 1
    relock = run.lock(relock)
    run.checks.append(no_empty)
    await run_scenario(dut, run)


@cocotb.test()
async def test_resync_with_marker_pending(dut):
    run = scenario(dut, "resync_pending", crossings=20, skew=20, delay=40, orbit=None)
    run.orbit_marker(16)
    run.extra_markers.add(run.marker_cycle(24))
    resync = run.start(24) - 20
    run.resync(resync)
    relock = -(-(resync + DRAIN + 40 + 45 - run.origin) // CROSSING) + 1
    relock = run.lock(relock)
    run.orbit_marker(relock + 16)
    run.checks.append(no_empty)
    await run_scenario(dut, run)
