# =============================================================================
# test_pf_errors.py : framing, CRC, alignment and upstream-empty errors
# =============================================================================
import cocotb

from common import check_final, check_latency, expect_empty, expect_headers, scenario
from pjt_pf_tb import CALO, TRACK, run_scenario
from pjt_pf_tb.stimulus import ALIGN_STICKY, FRAMING_STICKY, TRACK_STICKY_SHIFT


def finish(run, empty, masks=None):
    run.checks.append(expect_empty(empty))
    if masks:
        run.checks.append(expect_headers(masks))
    run.checks.append(check_final)


@cocotb.test()
async def test_track_errors(dut):
    """CRC, wrong beat type, valid dropped and a hole, each followed by clean crossings."""
    run = scenario(dut, "track_errors", seed=301, crossings=40, orbit=20)
    last = run.num_track - 1
    run.crc_error(0, 5)
    run.wrong_type(last, 9, 4)
    run.drop_valid(0, 13, 7)
    run.valid_hole(last, 17, 6)
    run.wrong_type(0, 21, 12)
    run.crc_error(last, 25)
    run.crc_error(0, 26)
    run.finalize()
    run.sticky_clear(run.start(23), FRAMING_STICKY, 1 << TRACK_STICKY_SHIFT)
    run.counter_clear(run.start(24))
    masks = {5: 1, 9: 1 << last, 13: 1, 17: 1 << last, 21: 1, 25: 1 << last, 26: 1}
    finish(run, sorted(masks), {b: {"TRACK_BAD_MASK": value, "CALO_BAD_MASK": 0} for b, value in masks.items()})
    run.checks.append(check_latency(minimum=run.crossings - len(masks)))
    await run_scenario(dut, run)


@cocotb.test()
async def test_calo_errors(dut):
    """Short and long runs, a broken prefix, a wrong count, upstream EMPTY, silence and a wrong BC."""
    run = scenario(dut, "calo_errors", seed=302, crossings=40, orbit=40)
    last = run.num_calo - 1
    run.run_length(0, 5, 3)
    run.run_length(last, 9, 10)
    run.break_prefix(0, 13)
    run.wrong_count(last, 17)
    run.upstream_empty(0, 21)
    run.silence(CALO, last, 25, 29)
    run.wrong_bc(CALO, 0, 31, run.bc(31) + 4)
    run.run_length(0, 34, 1)
    run.finalize()
    run.sticky_clear(run.start(23), ALIGN_STICKY, 0xFFFFFFFF)
    run.counter_clear(run.start(30))
    masks = {5: 1, 9: 1 << last, 13: 1, 17: 1 << last, 21: 1, 31: 1, 34: 1}
    for b in range(25, 29):
        masks[b] = masks.get(b, 0) | 1 << last
    finish(run, sorted(masks), {b: {"CALO_BAD_MASK": value, "TRACK_BAD_MASK": 0} for b, value in masks.items()})
    run.checks.append(check_latency(minimum=run.crossings - len(masks)))
    await run_scenario(dut, run)


@cocotb.test()
async def test_silent_track_link(dut):
    """A track link silent for six crossings, then back."""
    run = scenario(dut, "silent_track_link", seed=303, crossings=32, orbit=16)
    last = run.num_track - 1
    run.silence(TRACK, last, 8, 14)
    run.finalize()
    masks = {b: 1 << last for b in range(8, 14)}
    finish(run, sorted(masks), {b: {"TRACK_BAD_MASK": value} for b, value in masks.items()})
    await run_scenario(dut, run)


@cocotb.test()
async def test_masked_input_errors(dut):
    """Errors on masked inputs are recorded and set the bad masks, and never empty the frame."""
    run = scenario(dut, "masked_input_errors", seed=304, crossings=32, orbit=16)
    run.mask(calo=1, track=1)
    run.crc_error(0, 5)
    run.silence(CALO, 0, 9, 12)
    run.upstream_empty(0, 14)
    run.wrong_type(0, 18, 2)
    run.run_length(0, 22, 9)
    run.finalize()
    calo = {9: 1, 10: 1, 11: 1, 14: 1, 22: 1}
    track = {5: 1, 18: 1}
    headers = {b: {"EMPTY": 0, "CALO_BAD_MASK": calo.get(b, 0), "TRACK_BAD_MASK": track.get(b, 0)}
               for b in sorted(set(calo) | set(track))}
    finish(run, [], headers)
    await run_scenario(dut, run)
