# =============================================================================
# test_pf_reset.py : reset under traffic and accesses around reset
# =============================================================================
import cocotb

from common import check_final, check_latency, expect_empty, scenario
from pjt_pf_tb import CALO, TRACK, run_scenario, sizes
from pjt_pf_tb.stimulus import (ALIGN_DELAY, BLOCK_ID, BLOCK_VERSION, ID, SYNC_CYCLES, TRACK_BEATS, TRACK_EARLIEST,
                                VERSION, read, reset_config, write)

RESET_LENGTH = 6


def reprogram(run, cycle):
    """ALIGN_DELAY and every shadow again after a reset."""
    run.at(cycle, write(ALIGN_DELAY, run.delay, label="align delay"))
    run.change_config(cycle + 4, run.config)


def late_completion(op, value):
    def check(board):
        access = op.access
        if access is None or access.ready_cycle is None:
            return [f"{op}: did not complete"]
        errors = []
        if access.ready_cycle <= access.setup_cycle + 2:
            errors.append(f"{op}: ready in cycle {access.ready_cycle}, set up in {access.setup_cycle}, without the "
                          f"extra wait states of the synchronized reset")
        if access.pslverr or access.prdata != value:
            errors.append(f"{op}: read {access.prdata:#010x} PSLVERR {access.pslverr}, expected {value:#010x}")
        return errors

    return check


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while crossings are in flight, then a new lock at the orbit of crossing 48."""
    run = scenario(dut, "reset_mid_traffic", seed=601, crossings=72, orbit=24, delay=40)
    run.finalize()
    first = run.start(30) + 5
    run.reset(first, RESET_LENGTH, 48)
    reprogram(run, first + RESET_LENGTH + SYNC_CYCLES + 4)
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=40))
    run.checks.append(check_final)

    def lost(board):
        """Crossings cut by the reset emit no frame."""
        seen = sorted(b for b in board.matched if 26 <= b < 48)
        board.notes.append(f"frames of crossings {min(board.matched)} to {max(board.matched)}, none from "
                           f"{run.gaps[0][0]} to 47; {len(board.unexpected)} unexpected")
        return [f"frames of lost crossings {seen}"] if any(b >= run.gaps[0][0] for b in seen) else []

    run.checks.append(lost)
    await run_scenario(dut, run)


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    """A read set up in the first cycle after reset completes with extra wait states."""
    run = scenario(dut, "access_first_cycle_after_reset", seed=602, crossings=60, orbit=24, delay=30)
    run.finalize()
    first = run.start(20) + 3
    run.reset(first, RESET_LENGTH, 48)
    after = read(ID, label="first cycle after reset")
    run.at(first + RESET_LENGTH, after, read(VERSION, label="next"))
    reprogram(run, first + RESET_LENGTH + 30)
    run.checks.append(late_completion(after, BLOCK_ID))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_access_during_reset(dut):
    """A read set up while rst_n is low waits for the synchronized reset to end."""
    run = scenario(dut, "access_during_reset", seed=603, crossings=60, orbit=24, delay=30)
    run.finalize()
    first = run.start(22) + 9
    run.reset(first, RESET_LENGTH, 48)
    during = read(VERSION, label="in reset")
    run.at(first + 2, during)
    reprogram(run, first + RESET_LENGTH + 30)
    run.checks.append(late_completion(during, BLOCK_VERSION))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Reset at beat positions
# -----------------------------------------------------------------------------
# (input kind, beat position of rst_n falling, cycles low)
BEAT_RESETS = (
    (CALO, 0, 1), (CALO, 3, 2), (CALO, 6, 4), (CALO, 7, 3),
    (TRACK, 0, 2), (TRACK, 5, 1), (TRACK, 12, 5), (TRACK, 13, 3),
)


@cocotb.test()
async def test_reset_at_beat_positions(dut):
    """Resets falling on header, middle, last beat and the cycle after a frame of each kind, in mid-traffic.

    The reset values are kept as the configuration and ALIGN_DELAY is 0, so
    every lock after a reset uses the same timing without new writes. A read
    is set up in the first cycle after each reset.
    """
    spacing = 32
    run = scenario(dut, "reset_at_beat_positions", seed=604, crossings=spacing * (len(BEAT_RESETS) + 1), orbit=8,
                   delay=0, config=reset_config(*sizes(dut)))
    run.finalize()
    reads = []
    for n, (kind, position, length) in enumerate(BEAT_RESETS):
        b = spacing * (n + 1) - 6
        index = run.num_calo - 1 if kind == CALO else run.num_track - 1
        first = run.header_cycle(kind, index, b) + position
        restart = b + 6 + run.orbit
        awake = first + length + SYNC_CYCLES
        assert run.start(restart) + TRACK_EARLIEST > awake + 2 * TRACK_BEATS
        run.reset(first, length, restart)
        after = read(ID, label=f"after reset {n}")
        run.at(first + length, after)
        reads.append(after)
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=8 * len(BEAT_RESETS)))
    run.checks.append(check_final)
    for op in reads:
        run.checks.append(late_completion(op, BLOCK_ID))

    def lost(board):
        """Crossings between each reset and its relock emit no frame."""
        errors = []
        for first, restart, _ in run.gaps:
            seen = sorted(b for b in board.matched if first <= b < restart)
            if seen:
                errors.append(f"frames of lost crossings {seen}")
        return errors

    run.checks.append(lost)
    await run_scenario(dut, run)
