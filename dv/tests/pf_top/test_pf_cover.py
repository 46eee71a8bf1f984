# =============================================================================
# test_pf_cover.py : directed cases for the correlator cover points
# =============================================================================
import cocotb

from common import candidate_mix, check_final, check_latency, expect_empty, expect_headers, scenario
from pjt_pf_tb import TRACK, run_scenario, sizes
from pjt_pf_tb.stimulus import CONTROL, DRAIN_CYCLES, RESYNC, TRACK_BEATS, TYPE_NONE, WEIGHT_ONE, WEIGHTS, write

ORBIT = 8
DR2_MIN_MAX = 255
ALIGN_DELAY_TOP_BIN = 63

# Accesses complete two cycles after their setup cycle
COMPLETE = 2

# Type field of a 64-bit track beat
TYPE_SHIFT = 62
PAYLOAD_MASK = (1 << TYPE_SHIFT) - 1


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
