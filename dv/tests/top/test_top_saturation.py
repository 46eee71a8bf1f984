# =============================================================================
# test_top_saturation.py : orbit error counter held at full scale
# =============================================================================
import cocotb

from common import completed, counters_at, expect_headers, tag_build
from pjt_tb import Scenario, run_scenario
from pjt_tb.stimulus import CONTROL, COUNTER_CLEAR, LINKS, ORBIT_ERROR_COUNT, ApbOp
from test_top_cover import expect_final

ORBIT = 8
HELD_ORBITS = 600
COUNT_LIMIT = 0xFFFF
ALL_LINKS = (1 << LINKS) - 1

# Orbits in which the marker drops for a read, below and above the limit
READ_ORBITS = (585, 595)
GAP_FIRST = 20
GAP_LENGTH = 20


class HeldMarkerScenario(Scenario):
    """The orbit marker held high over a range of cycles, with short gaps."""

    def __init__(self, *args, **options):
        super().__init__(*args, **options)
        self.held = None
        self.gaps = set()

    def marker(self, cycle):
        if cycle in self.marker_cycles:
            return 1
        if self.held is None:
            return 0
        first, last = self.held
        return int(first <= cycle <= last and cycle not in self.gaps)


@cocotb.test()
async def test_orbit_error_count_saturates(dut):
    run = HeldMarkerScenario(tag_build(dut), ORBIT * HELD_ORBITS + 12, orbit=ORBIT, name="orbit_error_saturation")

    # Idle links never leave hunting, so every link is bad in every crossing. They are masked
    # because the region storage of a link that never synced holds nothing written.
    for link in range(LINKS):
        run.kill(link)
    run.configure(mask=ALL_LINKS)
    run.finalize()

    # Every marker cycle after the lock is an orbit error, except one accepted marker per orbit of 8
    lock = run.marker_cycle(0)
    last = run.marker_cycle(ORBIT * HELD_ORBITS)
    run.held = (lock, last)
    reads = []
    for orbit in READ_ORBITS:
        gap = run.start(ORBIT * orbit) + GAP_FIRST
        run.gaps.update(range(gap, gap + GAP_LENGTH))
        read = ApbOp(False, ORBIT_ERROR_COUNT, label=f"ORBIT_ERROR_COUNT in orbit {orbit}")
        run.burst(gap + GAP_LENGTH // 2, [read])
        reads.append(read)

    # Clear at full scale, then three markers off phase
    after = ORBIT * HELD_ORBITS
    clear = ApbOp(True, CONTROL, COUNTER_CLEAR, label="clear after the held marker")
    cleared = ApbOp(False, ORBIT_ERROR_COUNT, label="ORBIT_ERROR_COUNT after the clear")
    run.burst(run.start(after + 1), [clear, cleared])
    run.extra_markers.update(run.marker_cycle(n) + 5 for n in (after + 3, after + 4, after + 5))
    accepted = [run.marker_cycle(ORBIT * orbit) for orbit in range(1, HELD_ORBITS + 1)]

    def errors_before(cycle):
        held = sum(1 for marker in range(lock + 1, min(cycle, last + 1)) if marker not in run.gaps)
        return held - sum(1 for marker in accepted if marker < cycle)

    def check(board):
        problems = []
        for read in reads:
            if completed(read) is None:
                problems.append(f"{read.label}: never completed")
                continue
            first = completed(read) - 1
            count = errors_before(first)
            want = min(count, COUNT_LIMIT)
            model = counters_at(board, first)[ORBIT_ERROR_COUNT]
            board.notes.append(f"{read.label}: {count} orbit errors, read {read.result:#06x}")
            if read.result != want:
                problems.append(f"{read.label}: read {read.result:#06x} after {count} orbit errors, "
                                f"expected {want:#06x}")
            if model != want:
                problems.append(f"model: {read.label} gives {model:#06x}, expected {want:#06x}")
        if completed(reads[0]) and errors_before(completed(reads[0])) >= COUNT_LIMIT:
            problems.append("stimulus: the first read is not below the limit")
        if completed(reads[1]) and errors_before(completed(reads[1])) <= COUNT_LIMIT + 100:
            problems.append("stimulus: the second read is not well past the limit")
        if cleared.result != 0:
            problems.append(f"{cleared.label}: read {cleared.result}, expected 0")
        return problems

    run.checks.append(check)
    run.checks.append(expect_final(ORBIT_ERROR_COUNT, 3, "ORBIT_ERROR_COUNT"))
    masks = {"empty": 0, "bad_mask": ALL_LINKS, "link_mask": ALL_LINKS, "jet_count": 0}
    run.checks.append(expect_headers({0: dict(masks, bc=0, orbit_start=1), 1: dict(masks, bc=1, orbit_start=0),
                                      ORBIT: dict(masks, bc=0, orbit_start=1),
                                      after + 8: dict(masks, bc=0, orbit_start=1)}))
    await run_scenario(dut, run)
