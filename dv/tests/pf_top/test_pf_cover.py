# =============================================================================
# test_pf_cover.py : directed cases for the correlator cover points
# =============================================================================
import cocotb
from pjt_pf_model.block import Access, Block, Stimulus

from common import candidate_mix, check_final, check_latency, expect_empty, expect_headers, scenario
from pjt_pf_tb import TRACK, run_scenario, sizes
from pjt_pf_tb.stimulus import (CONTROL, DRAIN_CYCLES, RESYNC, TRACK_BEATS, TRACK_EARLIEST, TRACK_LATEST, TYPE_NONE,
                                WEIGHT_ONE, WEIGHTS, write)

ORBIT = 8
DR2_MIN_MAX = 255
ALIGN_DELAY_TOP_BIN = 63

# Accesses complete two cycles after their setup cycle
COMPLETE = 2

# Type field of a 64-bit track beat
TYPE_SHIFT = 62
PAYLOAD_MASK = (1 << TYPE_SHIFT) - 1
BEAT_MASK = (1 << 64) - 1

# Crossings and track header offsets from s(b), after the first check and in time for the second
LATE_HEADERS = ((6, 0), (14, 11))

# Inputs other than the last track link sit this many cycles before their late edge
OTHERS_EARLY = 12

# Kept below one orbit of 8 crossings, because a longer delay puts the second marker in the pending lock
LATE_DELAY = 30


# -----------------------------------------------------------------------------
# Reciprocal table
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_every_dr2_min(dut):
    """DR2_MIN stepped from 1 to 255, one value an orbit, under neutral clusters with tracks near them.

    Every pair with dr2 below DR2_MIN reads the reciprocal of DR2_MIN, so the
    sweep reads every entry of the table in a PUPPI term.
    """
    orbits = DR2_MIN_MAX
    run = scenario(dut, "every_dr2_min", seed=1301, crossings=ORBIT * orbits, orbit=ORBIT, delay=20, neutral=True,
                   clusters=2, tracks=4, primary_share=0.9)
    run.config.update({"dr2_min": 1, "dr2_puppi": 255, "dz_max": 40, "quality_min": 0, "pt_min": 0,
                       "calo_scale": 200, "neutral_min": 1, "puppi_min": 1})
    run.config["weight"] = [64 + (WEIGHT_ONE - 64) * i // (WEIGHTS - 1) for i in range(WEIGHTS)]
    run.finalize()

    # Each write lands early in an orbit and is applied at the next marker
    for index in range(1, orbits):
        run.change_config(run.start(ORBIT * (index - 1)) + 5, {"dr2_min": index + 1})

    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=run.crossings))
    run.checks.append(check_final)
    run.checks.append(candidate_mix)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Track framing
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_wrong_type_at_trailer(dut):
    """A track frame whose last beat has type 2'b00 in place of the trailer, with the next frame back to back.

    The receiver hunts from the bad beat. The next frame follows with no idle
    cycle, so it is passed over up to its trailer and its crossing misses the
    tag of that link.
    """
    run = scenario(dut, "wrong_type_at_trailer", seed=1302, crossings=24, orbit=ORBIT)
    last = run.num_track - 1
    bad = (5, 13)
    for b in bad:
        frame = run.frame(TRACK, last, b)
        frame.beats[-1] = (frame.beats[-1] & PAYLOAD_MASK) | (TYPE_NONE << TYPE_SHIFT)
        frame.fault = "type"
        frame.error_at = TRACK_BEATS - 1
        run.overrides[(TRACK, last, b + 1)] = (False, "align")
    run.finalize()

    lost = sorted(bad + tuple(b + 1 for b in bad))
    run.checks.append(expect_empty(lost))
    run.checks.append(expect_headers({b: {"TRACK_BAD_MASK": 1 << last, "CALO_BAD_MASK": 0} for b in lost}))
    run.checks.append(check_latency(minimum=run.crossings - len(lost)))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Resync before and during the lock
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_resync_before_and_during_lock(dut):
    """RESYNC while unlocked, then again while the lock at ALIGN_DELAY 63 waits, and the relock at crossing 8.

    The second drain ends as the headers of crossing 3 are written, so its
    flush meets a track header that it drops.
    """
    num_calo, num_track = sizes(dut)
    skew = ([0] * num_calo, [7] + [6] * (num_track - 1))
    run = scenario(dut, "resync_before_and_during_lock", seed=1303, crossings=32, orbit=ORBIT,
                   delay=ALIGN_DELAY_TOP_BIN, skew=skew)
    setup = [write(CONTROL, RESYNC, label="resync unlocked")] + run.setup_ops()
    drained = run.setup_cycle + COMPLETE + DRAIN_CYCLES + 1
    run.finalize(setup=setup, lock=max(drained, run.setup_cycle + 3 * len(setup) + 4))

    # The relock crossing 8 needs its marker after the second drain
    flush = run.header_cycle(TRACK, 0, 3) + 1
    complete = flush - DRAIN_CYCLES - 1
    if not run.lock_cycle < complete < run.start(0) or run.marker_cycle(8) <= flush:
        raise RuntimeError("stimulus: the second resync does not fall in the pending lock")
    run.ignored_marker(run.lock_cycle)
    run.resync(complete - COMPLETE, 8)

    run.checks.append(expect_empty([]))
    run.checks.append(expect_headers({8: {"ORBIT_START": 1, "BC": 0}}))
    run.checks.append(check_latency(minimum=run.crossings - 8))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Track headers against the slot checks and the frame close
# -----------------------------------------------------------------------------
def last_link_latest(dut):
    """Skew with the last track link at its late edge and every other input earlier."""
    num_calo, num_track = sizes(dut)
    return [OTHERS_EARLY] * num_calo, [OTHERS_EARLY] * (num_track - 1) + [0]


def cycle_model(board):
    """The cycle model run on the pins and the accesses as they completed."""
    run = board.scenario
    pins = run.pins
    ops = [op for op in run.setup + [op for _, group in run.timed for op in group] + run.final
           if op.access is not None and op.access.ready_cycle is not None]
    cycles = max([len(pins["rst_n"])] + [op.access.ready_cycle + 2 for op in ops])
    stimulus = Stimulus(run.num_calo, run.num_track, cycles)
    for cycle in range(len(pins["rst_n"])):
        stimulus.rst_n[cycle] = bool(pins["rst_n"][cycle])
        stimulus.orbit_marker[cycle] = bool(pins["orbit_marker"][cycle])
        for p in range(run.num_calo):
            stimulus.calo_valid[cycle][p] = (pins["calo_valid"][cycle] >> p) & 1
            stimulus.calo_data[cycle][p] = (pins["calo_data"][cycle] >> (64 * p)) & BEAT_MASK
        for t in range(run.num_track):
            stimulus.track_valid[cycle][t] = (pins["track_valid"][cycle] >> t) & 1
            stimulus.track_data[cycle][t] = (pins["track_data"][cycle] >> (64 * t)) & BEAT_MASK
    for op in ops:
        access = op.access
        stimulus.accesses.append(Access(access.ready_cycle, access.write, access.addr, access.wdata, access.strb))
    return Block(run.num_calo, run.num_track).run(stimulus), ops


def agrees_with_cycle_model(board):
    """Bad-input masks of every crossing and the final read-back as the cycle model gives them."""
    run = board.scenario
    result, ops = cycle_model(board)
    errors = []
    planned = {prediction.start: prediction for prediction in run.predictions}
    for crossing in result.crossings:
        prediction = planned.get(crossing.start)
        if prediction is None:
            errors.append(f"cycle model: crossing started in cycle {crossing.start} is not in the plan")
            continue
        seen = (crossing.calo_bad_mask, crossing.track_bad_mask, crossing.empty)
        wanted = (prediction.calo_bad, prediction.track_bad, prediction.empty)
        if seen != wanted:
            errors.append(f"cycle model: crossing {prediction.b} bad masks and EMPTY {seen}, plan {wanted}")
    if len(result.crossings) != len(run.predictions):
        errors.append(f"cycle model: {len(result.crossings)} crossings, plan {len(run.predictions)}")
    final = set(map(id, run.final))
    for op, (prdata, _) in zip(ops, result.apb):
        if id(op) in final and op.access.prdata != prdata:
            errors.append(f"read-back of {op.addr:#05x}: {op.access.prdata:#x}, cycle model {prdata:#x}")
    return errors[:16]


@cocotb.test()
async def test_track_header_after_first_check(dut):
    """Track headers in s and s + 11 of their crossing, after its first check and in time for the second.

    Only the second check sees the tag, and the frame is still open there,
    so the link is misaligned for that crossing. The frame of the next
    crossing, which the late frame overlaps, is not sent.
    """
    run = scenario(dut, "track_header_after_first_check", seed=1304, crossings=24, orbit=ORBIT, delay=LATE_DELAY,
                   skew=last_link_latest(dut))
    last = run.num_track - 1
    run.finalize()
    lost = set()
    for b, offset in LATE_HEADERS:
        lost |= {b, *run.place(TRACK, last, b, offset)}

    run.checks.append(expect_empty(sorted(lost)))
    run.checks.append(expect_headers({b: {"TRACK_BAD_MASK": 1 << last, "CALO_BAD_MASK": 0} for b in lost}))
    run.checks.append(agrees_with_cycle_model)
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_header_meets_close(dut):
    """A track frame one cycle past the late edge, cut by valid low at its trailer, then the next header of its slot.

    The header of crossing b + 4, at the early edge of its window, is
    written in the cycle in which the cut closes the slot, so the slot stays
    open and b + 4 is good. Crossing b is misaligned, because its frame is
    still open at the second check, and the cut is a framing error.
    """
    probe = 5
    run = scenario(dut, "header_meets_close", seed=1305, crossings=24, orbit=ORBIT, delay=LATE_DELAY,
                   skew=last_link_latest(dut))
    last = run.num_track - 1
    run.finalize()
    lost = {probe, *run.place(TRACK, last, probe, TRACK_LATEST + 1)}
    run.drop_valid(last, probe, TRACK_BEATS - 1)
    lost |= set(run.place(TRACK, last, probe + 4, TRACK_EARLIEST))
    if run.header_cycle(TRACK, last, probe + 4) != run.header_cycle(TRACK, last, probe) + TRACK_BEATS or \
            probe + 4 in lost:
        raise RuntimeError("stimulus: the next header of the slot does not follow the cut")

    run.checks.append(expect_empty(sorted(lost)))
    run.checks.append(expect_headers({b: {"TRACK_BAD_MASK": int(b in lost) << last, "CALO_BAD_MASK": 0}
                                      for b in range(probe, probe + 5)}))
    run.checks.append(agrees_with_cycle_model)
    run.checks.append(check_final)
    await run_scenario(dut, run)
