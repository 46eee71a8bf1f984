# =============================================================================
# test_pf_windows.py : arrival window edges and silent inputs
# =============================================================================
import cocotb

from common import check_final, expect_empty, scenario
from pjt_pf_tb import CALO, TRACK, run_scenario
from pjt_pf_tb.stimulus import CALO_EARLIEST, CALO_LATEST, TRACK_EARLIEST, TRACK_LATEST

# Header offsets from s(b) of the probed frames, with the crossings that must lose the input
PROBES = (
    ("early edge",          0,  "early", 0,  ()),
    ("late edge",           6,  "late",  0,  ()),
    ("one before the edge", 12, "early", -1, (-4, 0)),
    ("one after the edge",  18, "late",  1,  (0,)),
)


def edge(kind, side):
    if kind == CALO:
        return CALO_EARLIEST if side == "early" else CALO_LATEST
    return TRACK_EARLIEST if side == "early" else TRACK_LATEST


def plan_probes(run, first):
    """Probe frames on the last input of each kind, returning the expected bad crossings per input."""
    bad = {}
    for kind, index, base in ((TRACK, run.num_track - 1, first), (CALO, run.num_calo - 1, first + 26)):
        lost = set()
        for _, step, side, past, losers in PROBES:
            b = base + step
            lost |= set(run.place(kind, index, b, edge(kind, side) + past))
            lost |= {b + loser for loser in losers}
        bad[(kind, index)] = lost
    return bad


def check_bad_inputs(bad):
    """Stimulus check: the plan loses exactly the intended crossings on the probed inputs."""

    def check(board):
        errors = []
        for (kind, index), wanted in bad.items():
            seen = {prediction.b for prediction in board.scenario.predictions
                    if not prediction.good[(kind, index)][0]}
            if seen != wanted:
                errors.append(f"plan: {kind} {index} bad for crossings {sorted(seen)}, intended {sorted(wanted)}")
        return errors

    return check


async def window_edges(dut, name, seed, delay, extra):
    run = scenario(dut, name, seed=seed, crossings=64, orbit=16, delay=delay, extra=extra)
    run.finalize()
    bad = plan_probes(run, 6)
    empty = set().union(*bad.values())
    run.checks.append(check_bad_inputs(bad))
    run.checks.append(expect_empty(sorted(empty)))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_window_edges_minimum_delay(dut):
    """Headers at both edges of each window and one cycle past them, the latest input at the late edge."""
    await window_edges(dut, "window_edges_minimum_delay", 801, 3, 0)


@cocotb.test()
async def test_window_edges_larger_delay(dut):
    """The same probes with ALIGN_DELAY 150 and every other input 20 cycles earlier."""
    await window_edges(dut, "window_edges_larger_delay", 802, 150, 20)


# -----------------------------------------------------------------------------
# Silent inputs
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_silent_over_orbit(dut):
    """A track link and then a calorimeter input silent for 11 crossings of an 8-crossing orbit, then back."""
    run = scenario(dut, "silent_over_orbit", seed=803, crossings=48, orbit=8)
    run.silence(TRACK, run.num_track - 1, 5, 16)
    run.silence(CALO, run.num_calo - 1, 24, 35)
    run.finalize()
    run.checks.append(expect_empty(list(range(5, 16)) + list(range(24, 35))))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_silent_over_orbit_masked(dut):
    """The same silences on masked inputs: bad masks and alignment errors, but no EMPTY frame."""
    run = scenario(dut, "silent_over_orbit_masked", seed=804, crossings=48, orbit=8)
    calo, track = run.num_calo - 1, run.num_track - 1
    run.mask(calo=1 << calo, track=1 << track)
    run.silence(TRACK, track, 5, 16)
    run.silence(CALO, calo, 24, 35)
    run.finalize()
    run.checks.append(expect_empty([]))

    def masks(board):
        errors = []
        for prediction in board.scenario.predictions:
            wanted = (int(5 <= prediction.b < 16) << track, int(24 <= prediction.b < 35) << calo)
            if (prediction.track_bad, prediction.calo_bad) != wanted:
                errors.append(f"plan: crossing {prediction.b} bad masks {prediction.track_bad:#x} "
                              f"{prediction.calo_bad:#x}, intended {wanted[0]:#x} {wanted[1]:#x}")
        return errors[:8]

    run.checks.append(masks)
    run.checks.append(check_final)
    await run_scenario(dut, run)
