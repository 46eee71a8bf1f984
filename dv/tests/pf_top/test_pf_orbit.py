# =============================================================================
# test_pf_orbit.py : orbit errors, resync and the drain
# =============================================================================
import cocotb

from common import check_final, expect_empty, expect_headers, expect_responses, scenario
from pjt_pf_tb import CALO, TRACK, run_scenario, sizes
from pjt_pf_tb.stimulus import DRAIN_CYCLES, STATUS, STATUS_DRAINING, STATUS_EPOCH, header_offset, read


def check_orbit_errors(run, expected):
    """Stimulus check: the plan holds the intended number of orbit errors."""

    def check(board):
        count = len(board.scenario.orbit_errors)
        return [] if count == expected else [f"plan: {count} orbit errors, intended {expected}"]

    return check


def new_cuts(run):
    """New DZ_MAX, PT_MIN and CALO_SCALE, few enough to be written within two crossings."""
    config = run.config
    return {"dz_max": config["dz_max"] + 5, "pt_min": (config["pt_min"] + 3) % 8,
            "calo_scale": (config["calo_scale"] + 40) % 256}


# -----------------------------------------------------------------------------
# Orbit errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_orbit_errors(dut):
    """Markers off phase, on crossings of BC 4, 6 and 10, and one after an accepted marker; none applies."""
    run = scenario(dut, "orbit_errors", seed=901, crossings=64, orbit=16, delay=30)
    run.finalize()
    marker = run.marker_cycle

    # New shadows wait for the marker of crossing 16 whatever the refused markers do
    run.change_config(run.start(1), new_cuts(run))
    run.orbit_error(marker(5) + 3)
    run.orbit_error(marker(4))
    run.orbit_error(marker(6))
    run.orbit_error(marker(10))
    run.orbit_error(marker(16) + 1)
    run.orbit_error(marker(20) - 7)
    run.orbit_error(marker(36))
    run.checks.append(check_orbit_errors(run, 7))
    run.checks.append(expect_headers({b: {"EPOCH": 1, "ORBIT_START": int(b == 0), "BC": b} for b in range(16)}))
    run.checks.append(expect_headers({16: {"EPOCH": 0, "ORBIT_START": 1, "BC": 0},
                                      36: {"EPOCH": 1, "ORBIT_START": 0, "BC": 4}}))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_two_markers_pending(dut):
    """With ALIGN_DELAY 200, a marker during the pending lock and two naming BC 8 and 12 of a pending orbit."""
    run = scenario(dut, "two_markers_pending", seed=902, crossings=48, orbit=16, delay=200)
    run.finalize()
    marker = run.marker_cycle
    assert marker(24) < run.start(16)
    run.change_config(run.start(2), new_cuts(run))
    run.orbit_error(run.lock_cycle + 90)
    run.orbit_error(marker(24))
    run.orbit_error(marker(28))
    run.checks.append(check_orbit_errors(run, 3))
    run.checks.append(expect_headers({15: {"EPOCH": 1, "BC": 15}, 16: {"EPOCH": 0, "BC": 0, "ORBIT_START": 1},
                                      24: {"EPOCH": 0, "BC": 8, "ORBIT_START": 0}}))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Resync
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_resync_in_flight(dut):
    """RESYNC with four crossings in flight, markers in the drain, and the relock at the first legal marker.

    The relock marker is in t + 81. The header of crossing 32 on calorimeter
    input 0 is at the pins in t + 80, so its write is lost with the clear,
    and every other input of that crossing arrives in t + 81.
    """
    delay = 20
    calo_early = [4 + 2 + delay] + [4 + 1 + delay] * 7
    track_early = [-3 + 1 + delay] * 4
    num_calo, num_track = sizes(dut)
    run = scenario(dut, "resync_in_flight", seed=903, crossings=64, orbit=16, delay=delay,
                   skew=(calo_early[:num_calo], track_early[:num_track]))
    run.finalize()
    restart = 32
    complete = run.marker_cycle(restart) - DRAIN_CYCLES - 1
    run.resync(complete - 2, restart)
    assert run.header_cycle(CALO, 0, restart) == complete + DRAIN_CYCLES
    assert run.header_cycle(TRACK, 0, restart) == complete + DRAIN_CYCLES + 1
    run.overrides[(CALO, 0, restart)] = (False, "align")
    for cycle in (complete, complete + 1, complete + 40, complete + DRAIN_CYCLES):
        run.ignored_marker(cycle)
    in_flight = [b for b in range(restart) if run.alive(b) and run.start(b) + header_offset(num_calo) > complete]

    # STATUS in the drain: unlocked, draining, epoch of the last started crossing
    last = max(b for b in range(restart) if run.alive(b))
    probe = [(read(STATUS, label="draining"), 0, STATUS_DRAINING | STATUS_EPOCH * run.epoch(last))]
    run.at(complete + 20, probe[0][0])
    run.checks.append(expect_responses(probe))
    run.checks.append(expect_empty([restart]))
    run.checks.append(expect_headers({restart: {"CALO_BAD_MASK": 1, "TRACK_BAD_MASK": 0, "ORBIT_START": 1}}))
    run.checks.append(check_final)

    def flight(board):
        board.notes.append(f"resync completes in cycle {complete} with crossings {in_flight} in flight")
        return [] if len(in_flight) >= 3 else [f"plan: only crossings {in_flight} in flight at the resync"]

    run.checks.append(flight)
    await run_scenario(dut, run)


@cocotb.test()
async def test_resync_during_drain(dut):
    """A pending orbit marker dropped by RESYNC, a second RESYNC 40 cycles into the drain, then the relock.

    The drain restarts from the second write, so a marker in t + 81 of the
    first write is ignored and must not lock the timer.
    """
    delay = 100
    run = scenario(dut, "resync_during_drain", seed=904, crossings=72, orbit=8, delay=delay)
    run.finalize()
    dropped = 24
    first = run.marker_cycle(dropped) + 30
    second = first + 40
    restart = min(b for b in range(dropped, run.crossings, run.orbit)
                  if run.marker_cycle(b) >= second + DRAIN_CYCLES + 1)

    # The shadows change before the dropped marker, so an apply there shows in the epoch after the relock
    run.change_config(run.start(dropped - 10), new_cuts(run))
    run.resync(first - 2, restart)
    run.resync(second - 2, restart)
    run.ignored_marker(run.marker_cycle(dropped))
    for cycle in (first + DRAIN_CYCLES + 1, second + 1, second + DRAIN_CYCLES):
        run.ignored_marker(cycle)

    run.checks.append(expect_headers({restart: {"ORBIT_START": 1, "EPOCH": run.epoch(restart),
                                                "CALO_BAD_MASK": 0, "TRACK_BAD_MASK": 0}}))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)
