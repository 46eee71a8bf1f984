# =============================================================================
# test_bdt_errors.py : framing, alignment, upstream-empty and orbit errors
# =============================================================================
import cocotb

from common import check_latency, expect_bad, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import CONTROL, COUNTER_CLEAR, FRAMING_STICKY, write


def setup(dut, name, seed, **options):
    run = scenario(dut, name, seed=seed, **options)
    run.random_config()
    run.random_trees()
    return run


@cocotb.test()
async def test_framing_errors(dut):
    run = setup(dut, "framing_errors", 301, crossings=40, skew=30, orbit=24)
    last = run.num_inputs - 1
    run.run_length(0, 5, 6)
    run.run_length(1, 8, 8)
    run.merge_next(last, 11)
    run.break_prefix(2 % run.num_inputs, 15)
    run.wrong_count(3 % run.num_inputs, 19)
    run.run_length(0, 22, 1)
    run.break_prefix(1, 26)
    run.wrong_count(0, 26, 1)
    bad = {5: 1, 8: 2, 11: 1 << last, 12: 1 << last, 15: 1 << (2 % run.num_inputs),
           19: 1 << (3 % run.num_inputs), 22: 1, 26: 3}
    run.finalize()

    # Sticky clear and counter clear between the faults
    run.at(run.start(30), write(FRAMING_STICKY, 0xFF, label="sticky clear"),
           write(CONTROL, COUNTER_CLEAR, label="counter clear"))
    run.checks.append(expect_bad(run, bad))
    run.checks.append(check_latency(minimum=20))
    await run_scenario(dut, run)


@cocotb.test()
async def test_alignment_errors(dut):
    inputs = len(dut.in_valid)
    offsets = [0, 48] + list(range(5, 5 + 7 * (inputs - 2), 7))
    run = setup(dut, "alignment_errors", 302, crossings=40, skew=offsets, arrival=60, orbit=24)
    last = inputs - 1
    run.drop(0, 6)
    run.shift(0, 9, 1)
    run.shift(1, 12, -1)
    run.wrong_bc(last, 16, run.bc(16) + 4)
    run.wrong_bc(last, 20, run.bc(20) + 1)
    run.drop(1, 24)
    run.drop(0, 24)
    run.finalize()

    # The early header of crossing 12 also overwrites the slot of crossing 8
    # before its second check, and the header of crossing 20 with the BC of
    # 21 does the same to crossing 17 on an input of large offset
    bad = {6: 1, 8: 2, 9: 1, 12: 2, 16: 1 << last, 20: 1 << last, 24: 3}
    if run.header_cycle(last, 20) + 2 <= run.start(17) + 7:
        bad[17] = 1 << last
    run.checks.append(expect_bad(run, bad))
    run.checks.append(check_latency(minimum=20))
    await run_scenario(dut, run)


@cocotb.test()
async def test_upstream_empty(dut):
    run = setup(dut, "upstream_empty", 303, crossings=24, skew=20, orbit=24)
    last = run.num_inputs - 1
    run.upstream_empty(0, 4)
    run.upstream_empty(1, 4)
    run.upstream_empty(last, 10)
    run.checks.append(expect_bad(run, {4: 3, 10: 1 << last}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_masked_input_errors(dut):
    run = scenario(dut, "masked_input_errors", seed=304, crossings=40, skew=24, orbit=24)
    run.random_config()
    masked = run.num_inputs - 1
    run.mask_inputs(1 << masked)
    run.offsets[masked] = 1
    run.random_trees()
    run.run_length(masked, 4, 6)
    run.run_length(masked, 7, 8)
    run.drop(masked, 10)
    run.wrong_bc(masked, 13, run.bc(13) + 8)
    run.upstream_empty(masked, 16)
    run.shift(masked, 19, 3)
    run.break_prefix(masked, 22)
    run.wrong_count(masked, 25)
    bad = {b: 1 << masked for b in (4, 7, 10, 13, 16, 19, 22, 25)}
    run.checks.append(expect_bad(run, bad))
    run.checks.append(check_latency(minimum=25))
    await run_scenario(dut, run)


@cocotb.test()
async def test_silent_input(dut):
    run = setup(dut, "silent_input", 305, crossings=72, skew=30, orbit=24)
    run.silence(0, 20, 50)
    run.checks.append(expect_bad(run, {b: 1 for b in range(20, 50)}))
    run.checks.append(check_latency(crossings=range(50, 72), minimum=20))
    await run_scenario(dut, run)


@cocotb.test()
async def test_orbit_errors(dut):
    run = setup(dut, "orbit_errors", 306, crossings=64, skew=16, arrival=120, orbit=24)
    run.finalize()

    # Off phase, closing an orbit of 26 crossings, and a marker for crossing
    # 56 while the accepted marker of crossing 48 still waits out the delay
    run.extra_markers.append(run.marker_cycle(8) + 5)
    run.extra_markers.append(run.marker_cycle(26))
    run.extra_markers.append(run.marker_cycle(56))
    run.checks.append(expect_bad(run, {}))
    await run_scenario(dut, run)
