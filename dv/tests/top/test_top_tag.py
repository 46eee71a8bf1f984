# =============================================================================
# test_top_tag.py : tagger cases of the tag build
# =============================================================================
import cocotb

from common import MapMaker, frame_of, quiet, scenario, with_shower
from pjt_tb import run_scenario
from pjt_tb.scoreboard import header_fields, jet_fields
from pjt_tb.stimulus import APPLY_HOLD, CONTROL, STATUS, TAG_WEIGHT, ApbOp

HOLD_LIMIT = 48


def require_tag(run):
    if not run.tag_build:
        raise AssertionError("this module runs on the tag build only (TAG_BUILD = 1)")


@cocotb.test()
async def test_veto_on_consecutive_crossings(dut):
    run = scenario(dut, "veto_consecutive", crossings=16, skew=20)
    require_tag(run)
    run.configure(fraction=24)
    run.finalize()
    for n in range(2, 12):
        if n % 2:
            ecal, hcal = with_shower(quiet(), 4 + n % 6, 2 * n % 18, 480, spread=0.6)
            MapMaker.add_shower(ecal, hcal, 6, (2 * n + 2) % 18, 200, spread=0.3)
        else:
            ecal, hcal = with_shower(quiet(), 4 + n % 6, 2 * n % 18, 480, spread=0.05)
        run.set_map(n, ecal, hcal)

    def alternate(board):
        errors = []
        flags = []
        for n in range(2, 12):
            frame = frame_of(board, n)
            flags.append(jet_fields(frame[1][1])["veto"] if frame else None)
        if len(set(flags[0::2])) != 1 or len(set(flags[1::2])) != 1 or flags[0] == flags[1]:
            errors.append(f"leading jet veto flags on crossings 2 to 11: {flags}, expected alternating")
        return errors

    run.checks.append(alternate)
    await run_scenario(dut, run)


@cocotb.test()
async def test_weight_write_in_hold_window(dut):
    run = scenario(dut, "weight_hold", crossings=40, skew=20, orbit=16)
    require_tag(run)
    start = run.start(16)
    status = ApbOp(False, STATUS, label="status in window")
    weight = ApbOp(True, TAG_WEIGHT + 8, 0x7F80017F, label="held weight")
    run.burst(start, [status])
    run.burst(start + 4, [weight])

    def held(board):
        errors = []
        if status.result is None or not (status.result >> 3) & 1:
            errors.append(f"STATUS in the hold window read {status.result}, WEIGHT_HOLD clear")
        done = getattr(weight, "done", None)
        if done is None:
            errors.append("held weight write never completed")
        elif done <= weight.cycle + 2 or done > start + HOLD_LIMIT + 2:
            errors.append(f"held weight write completed in cycle {done}, window opened in cycle {start}")
        return errors

    run.checks.append(held)
    await run_scenario(dut, run)


@cocotb.test()
async def test_weight_write_mid_orbit(dut):
    run = scenario(dut, "weight_mid_orbit", crossings=72, skew=20, orbit=32)
    require_tag(run)
    run.burst(run.start(36), run.network_writes(shifts=(6, 8, 5)))
    await run_scenario(dut, run)


@cocotb.test()
async def test_weight_update_across_marker(dut):
    run = scenario(dut, "weight_across_marker", crossings=110, skew=20, orbit=32)
    require_tag(run)

    # Without the hold, half of the set lands in each orbit
    ops = run.network_writes(shifts=(6, 8, 5))
    run.burst(run.start(32) - 2 * len(ops), ops)

    # With the hold, the whole set waits for the apply after the release
    ops = [ApbOp(True, CONTROL, APPLY_HOLD, label="hold")] + run.network_writes(shifts=(7, 7, 6))
    end = run.burst(run.start(64) - 2 * len(ops), ops)
    run.burst(max(end, run.start(65)) + 8, [ApbOp(True, CONTROL, 0, label="release")])
    await run_scenario(dut, run)


@cocotb.test()
async def test_eta_edge_padded_patch(dut):
    run = scenario(dut, "padded_patch", crossings=12, skew=10)
    require_tag(run)
    for n, (eta, phi) in enumerate([(0, 3), (13, 9), (1, 17), (12, 0), (0, 0), (13, 17)], start=2):
        run.set_map(n, *with_shower(quiet(), eta, phi, 500, spread=0.5))

    def edge(board):
        frame = frame_of(board, 2)
        if frame is None or header_fields(frame[1][0])["empty"]:
            return ["crossing 2: no frame or empty frame"]
        return []

    run.checks.append(edge)
    await run_scenario(dut, run)
