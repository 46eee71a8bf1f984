# =============================================================================
# test_top_cover.py : directed cases for the test plan's cover points
# =============================================================================
import cocotb

from common import MapMaker, expect_headers, final_register, frame_of, header_of, quiet, tag_build, with_shower
from pjt_tb import Scenario, run_scenario
from pjt_tb.scoreboard import jet_fields
from pjt_tb.stimulus import (ALIGN_STICKY, CONTROL, CRC_STICKY, CROSSING, DRAIN, INCOMPLETE_STICKY, LINK_MASK,
                             ORBIT_ERROR_COUNT, RESYNC, SEED_THRESHOLD, STATUS, ApbOp)

MAX_DELAY = 63

STATUS_BITS = {"LOCKED": 1 << 0, "DRAINING": 1 << 1, "MARKER_PENDING": 1 << 2, "WEIGHT_HOLD": 1 << 3,
               "EPOCH": 1 << 4}


# -----------------------------------------------------------------------------
# Scenario with resyncs that end no segment
# -----------------------------------------------------------------------------
class CoverScenario(Scenario):
    """Adds RESYNC writes while the timer is unlocked or draining.

    Such a write starts or restarts a drain but stops no crossing, so it is
    left out of the crossing schedule.
    """

    def __init__(self, *args, **options):
        super().__init__(*args, **options)
        self.idle_resyncs = []

    def idle_resync(self, cycle):
        op = ApbOp(True, CONTROL, RESYNC, cycle=cycle, label="resync while idle")
        self.timed.append(op)
        self.idle_resyncs.append(op)
        return op

    def expected_crossings(self, resync_cycles, end_cycle):
        idle = {getattr(op, "done", None) for op in self.idle_resyncs}
        return super().expected_crossings([cycle for cycle in resync_cycles if cycle not in idle], end_cycle)


def cover_scenario(dut, name, crossings=12, **options):
    return CoverScenario(tag_build(dut), crossings, name=name, **options).finalize()


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def jets_of(board, n):
    frame = frame_of(board, n)
    if frame is None:
        return None
    jets = [jet_fields(beat) for beat in frame[1][1:]]
    return [(jet["et"], jet["eta"], jet["phi"]) for jet in jets if jet["valid"]]


def expect_jets(table):
    """Jets of each listed crossing as (ET, eta, phi), in frame order."""

    def check(board):
        errors = []
        for n, want in table.items():
            seen = jets_of(board, n)
            if seen != want:
                errors.append(f"crossing {n}: jets {seen}, expected {want}")
        return errors

    return check


def expect_status(op, want, label):
    def check(board):
        if op.result is None:
            return [f"{label}: STATUS read never completed"]
        errors = []
        for name, value in want.items():
            if bool(op.result & STATUS_BITS[name]) != bool(value):
                errors.append(f"{label}: STATUS {op.result:#x}, {name} expected {value}")
        return errors

    return check


def expect_read(op, value, label):
    def check(board):
        if op.result != value:
            return [f"{label}: read {op.result}, expected {value:#x}"]
        return []

    return check


def expect_final(offset, value, name):
    def check(board):
        seen = final_register(board, offset)
        if seen != value:
            return [f"{name} at the end read {seen}, expected {value}"]
        return []

    return check


def expect_masks(crossings, bad, empty):
    """Bad-link mask and EMPTY by crossing, zero where not listed."""

    def check(board):
        errors = []
        for n in crossings:
            header = header_of(board, n)
            if header is None:
                errors.append(f"crossing {n}: no frame")
                continue
            want = (bad.get(n, 0), empty.get(n, 0))
            if (header["bad_mask"], header["empty"]) != want:
                errors.append(f"crossing {n}: bad mask {header['bad_mask']:#x} EMPTY {header['empty']}, "
                              f"expected {want[0]:#x} and {want[1]}")
        return errors

    return check


def spikes(values):
    """A map of single regions on a zero background, all in ECAL."""
    ecal, hcal = MapMaker.empty()
    for (eta, phi), value in values.items():
        ecal[eta, phi] = value
    return ecal, hcal


def relock_after(run, cycle):
    """Lock marker in cycle `cycle` or later, keeping the slot order."""
    first = -(-(cycle + 1 + run.delay - run.origin - 2 - run.extra) // CROSSING)
    return run.lock(first)


# -----------------------------------------------------------------------------
# Clustering
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_zero_seeds(dut):
    run = cover_scenario(dut, "zero_seeds", crossings=8)
    ecal, hcal = MapMaker.empty()
    run.set_map(2, ecal, hcal)
    run.set_map(3, ecal + 25, hcal + 15)

    # Every ring flat, some below the seed threshold and some above
    levels = [5, 40, 12, 90, 200, 16, 15, 255, 0, 33, 100, 7, 60, 250]
    ecal, hcal = MapMaker.empty()
    for ring, level in enumerate(levels):
        ecal[ring, :] = level
        hcal[ring, :] = level // 4
    run.set_map(4, ecal, hcal)
    run.checks.append(expect_jets({2: [], 3: [], 4: []}))
    run.checks.append(expect_headers({n: {"jet_count": 0, "empty": 0} for n in (2, 3, 4)}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_phi_wrap_sums(dut):
    run = cover_scenario(dut, "phi_wrap_sums", crossings=8)

    # Seed in sector 0 with its neighbours in sector 17, and the mirror case
    run.set_map(2, *spikes({(6, 0): 200, (6, 17): 80, (5, 17): 40, (7, 1): 30}))
    run.set_map(3, *spikes({(9, 17): 200, (9, 0): 80, (10, 0): 40, (8, 16): 30}))

    # Both at once, with sector 1 and sector 16 beyond the 3x3 window
    run.set_map(4, *spikes({(3, 0): 150, (3, 17): 60, (3, 16): 50, (11, 17): 150, (11, 0): 60, (11, 1): 50}))
    run.checks.append(expect_jets({
        2: [(350, 6, 0)],
        3: [(350, 9, 17)],
        4: [(210, 3, 0), (210, 11, 17)],
    }))
    await run_scenario(dut, run)


@cocotb.test()
async def test_sort_ties(dut):
    run = cover_scenario(dut, "sort_ties", crossings=8)

    # Seven equal jets, the highest eta and phi drops out
    run.set_map(2, *spikes({(2, 4): 100, (9, 4): 100, (5, 1): 100, (5, 10): 100, (12, 15): 100,
                            (0, 13): 100, (7, 16): 100}))

    # Equal ET and eta, ordered by phi across the wrap
    run.set_map(3, *spikes({(6, 0): 100, (6, 9): 100, (6, 4): 100, (1, 17): 100, (1, 1): 100,
                            (11, 17): 100, (13, 8): 100}))

    # A later ring's equal jet stays out, a higher one goes first
    run.set_map(4, *spikes({(1, 0): 100, (1, 6): 100, (1, 12): 100, (3, 3): 100, (3, 9): 100,
                            (3, 15): 100, (12, 2): 100, (12, 8): 101}))

    # Equal window sums from different seed values
    run.set_map(5, *spikes({(4, 4): 60, (4, 5): 40, (4, 15): 100, (2, 12): 70, (3, 12): 30,
                            (10, 9): 99, (13, 0): 100}))

    run.checks.append(expect_jets({
        2: [(100, 0, 13), (100, 2, 4), (100, 5, 1), (100, 5, 10), (100, 7, 16), (100, 9, 4)],
        3: [(100, 1, 1), (100, 1, 17), (100, 6, 0), (100, 6, 4), (100, 6, 9), (100, 11, 17)],
        4: [(101, 12, 8), (100, 1, 0), (100, 1, 6), (100, 1, 12), (100, 3, 3), (100, 3, 9)],
        5: [(100, 2, 12), (100, 4, 4), (100, 4, 15), (100, 13, 0), (99, 10, 9)],
    }))
    await run_scenario(dut, run)


@cocotb.test()
async def test_top_six_replaced(dut):
    run = cover_scenario(dut, "top_six_replaced", crossings=8)
    early = [0, 3, 6, 9, 12, 15]
    late = [1, 4, 7, 10, 13, 16]

    # Six small early jets, all replaced by six larger ones
    values = {(1, phi): 50 + index for index, phi in enumerate(early)}
    values.update({(11, phi): 200 + index for index, phi in enumerate(late)})
    run.set_map(2, *spikes(values))

    # Half of the list replaced
    values = {(2, phi): 100 + index for index, phi in enumerate(early)}
    values.update({(12, 2): 150, (12, 8): 160, (12, 14): 170})
    run.set_map(3, *spikes(values))

    # Large early jets, none replaced
    values = {(1, phi): 200 + index for index, phi in enumerate(early)}
    values.update({(11, phi): 50 + index for index, phi in enumerate(late)})
    run.set_map(4, *spikes(values))

    # One replacement per ring
    run.set_map(5, *spikes({(0, 0): 30, (2, 5): 40, (4, 10): 50, (6, 15): 60, (8, 2): 70, (10, 7): 80,
                            (12, 12): 90}))

    run.checks.append(expect_jets({
        2: [(205, 11, 16), (204, 11, 13), (203, 11, 10), (202, 11, 7), (201, 11, 4), (200, 11, 1)],
        3: [(170, 12, 14), (160, 12, 8), (150, 12, 2), (105, 2, 15), (104, 2, 12), (103, 2, 9)],
        4: [(205, 1, 15), (204, 1, 12), (203, 1, 9), (202, 1, 6), (201, 1, 3), (200, 1, 0)],
        5: [(90, 12, 12), (80, 10, 7), (70, 8, 2), (60, 6, 15), (50, 4, 10), (40, 2, 5)],
    }))
    await run_scenario(dut, run)


@cocotb.test()
async def test_veto_set_and_clear(dut):
    run = cover_scenario(dut, "veto_set_and_clear", crossings=8)

    # With the reset fraction of 64/64 the veto needs T - S > S, so a halo of exactly S leaves it clear
    def halo(eta, phi, values):
        return {(eta - 2, phi): values[0], (eta + 2, phi): values[1], (eta, phi - 2): values[2],
                (eta, phi + 2): values[3]}

    def veto_map(first, second):
        values = {(4, 4): 100, (10, 12): 100}
        values.update(halo(4, 4, first))
        values.update(halo(10, 12, second))
        return spikes(values)

    clear = (25, 25, 25, 25)
    vetoed = (25, 25, 25, 26)
    for n in range(2, 6):
        run.set_map(n, *(veto_map(clear, vetoed) if n % 2 == 0 else veto_map(vetoed, clear)))

    def flags(board):
        errors = []
        for n in range(2, 6):
            frame = frame_of(board, n)
            if frame is None:
                errors.append(f"crossing {n}: no frame")
                continue
            jets = {(jet["eta"], jet["phi"]): jet["veto"] for jet in map(jet_fields, frame[1][1:]) if jet["valid"]}
            want = {(4, 4): int(n % 2 == 1), (10, 12): int(n % 2 == 0)}
            seen = {where: jets.get(where) for where in want}
            if seen != want:
                errors.append(f"crossing {n}: veto flags {seen}, expected {want}")
        return errors

    run.checks.append(flags)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_verdict_masked_and_unmasked(dut):
    run = cover_scenario(dut, "verdict_masked_and_unmasked", crossings=12, skew=20)
    masked = (1 << 3) | (1 << 7)
    run.configure(mask=masked)
    run.finalize()
    for n in range(12):
        run.set_map(n, *with_shower(with_shower(quiet(), 5, 3, 400), 9, 12, 300))

    # Masked links only, unmasked only, then both
    run.corrupt(3, 3)
    run.wrong_bc(7, 3, 99)
    run.corrupt(10, 5)
    run.corrupt(3, 7)
    run.lose(12, 7, [6])
    run.lose(7, 9, [0])
    bad = {3: masked, 5: 1 << 10, 7: (1 << 3) | (1 << 12), 9: 1 << 7}
    empty = {5: 1, 7: 1}
    run.checks.append(expect_masks(range(12), bad, empty))
    run.checks.append(expect_headers({n: {"link_mask": masked} for n in range(12)}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_two_crc_errors_hunt(dut):
    run = cover_scenario(dut, "two_crc_errors_hunt", crossings=12, skew=20)

    # Two mismatches in a row, then two with a lost word between, then two with a good frame between
    run.corrupt(5, 3)
    run.corrupt(5, 4)
    run.corrupt(9, 3)
    run.lose(9, 4, [6])
    run.corrupt(9, 5)
    run.corrupt(14, 3)
    run.corrupt(14, 5)

    # Hunting restarts on the next word, which is word 0 of the following frame, so that frame is the
    # candidate that is never written and the link is in sync again for the frame after it
    bad_crossings = {5: (3, 4, 5), 9: (3, 4, 5, 6), 14: (3, 5)}
    bad = {}
    for link, crossings in bad_crossings.items():
        for n in crossings:
            bad[n] = bad.get(n, 0) | 1 << link
    hunted = expect_masks(range(run.crossings), bad, {n: 1 for n in bad})

    run.checks.append(hunted)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Crossing timer
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_orbit_error_kinds(dut):
    run = cover_scenario(dut, "orbit_error_kinds", crossings=40, skew=20, delay=MAX_DELAY, orbit=None)

    # Marker while the lock is pending, off phase, orbit of 14 crossings
    run.extra_markers.add(run.marker_cycle(0) + 20)
    run.extra_markers.add(run.marker_cycle(10) + 5)
    run.extra_markers.add(run.marker_cycle(14))

    # Accepted marker for crossing 24, and one for crossing 28 while it is pending
    run.orbit_marker(24)
    run.extra_markers.add(run.marker_cycle(28))
    if not run.marker_cycle(24) < run.marker_cycle(28) < run.start(24):
        raise AssertionError("stimulus: the second marker is not inside the pending one's wait")
    status = ApbOp(False, STATUS, label="status with marker pending")
    run.burst(run.marker_cycle(24) + 4, [status])

    run.checks.append(expect_status(status, {"LOCKED": 1, "MARKER_PENDING": 1}, "marker pending"))
    run.checks.append(expect_final(ORBIT_ERROR_COUNT, 4, "ORBIT_ERROR_COUNT"))
    run.checks.append(expect_headers({10: {"bc": 10}, 14: {"bc": 14, "orbit_start": 0}, 23: {"bc": 23},
                                      24: {"bc": 0, "orbit_start": 1}, 28: {"bc": 4, "orbit_start": 0}}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_marker_pending_apply(dut):
    run = cover_scenario(dut, "marker_pending_apply", crossings=24, skew=20, delay=40, orbit=None)
    run.orbit_marker(16)
    marker = run.marker_cycle(16)
    first = run.start(16)
    for n in range(12, 20):
        ecal, hcal = with_shower(with_shower(quiet(), 5, 6, 420), 8, 4, 300)
        ecal[10, 12] = 20
        ecal[2, 14] = 26
        run.set_map(n, ecal, hcal)

    # Shadow writes between the marker and its crossing 0 join the apply
    before = ApbOp(False, STATUS, label="status before the marker")
    threshold = ApbOp(True, SEED_THRESHOLD, 30, label="threshold while pending")
    mask = ApbOp(True, LINK_MASK, 1 << 4, label="mask while pending")
    pending = ApbOp(False, STATUS, label="status while pending")
    run.burst(marker - 8, [before])
    run.burst(marker + 4, [threshold, mask, pending], spacing=6)
    after = ApbOp(False, STATUS, label="status after crossing 0")
    run.burst(first + 4, [after])
    run.change_config(16, threshold=30, mask=1 << 4)

    def timing(board):
        errors = []
        for op in (threshold, mask):
            done = getattr(op, "done", None)
            if done is None or not marker < done < first:
                errors.append(f"stimulus: {op.label} completed in cycle {done}, outside {marker} to {first}")
        return errors

    run.checks.append(timing)
    run.checks.append(expect_status(before, {"LOCKED": 1, "MARKER_PENDING": 0, "EPOCH": 1}, "before marker"))
    run.checks.append(expect_status(pending, {"LOCKED": 1, "MARKER_PENDING": 1, "EPOCH": 1}, "pending"))
    run.checks.append(expect_status(after, {"LOCKED": 1, "MARKER_PENDING": 0, "EPOCH": 0}, "after crossing 0"))
    run.checks.append(expect_headers({15: {"epoch": 1, "link_mask": 0},
                                      16: {"epoch": 0, "link_mask": 1 << 4, "orbit_start": 1, "bc": 0},
                                      17: {"epoch": 0, "link_mask": 1 << 4}}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_resync_while_unlocked(dut):
    run = cover_scenario(dut, "resync_while_unlocked", crossings=10, skew=20)

    # The drain ends in the cycle before the lock marker, and a marker in its last cycle is ignored
    lock = run.marker_cycle(0)
    done = lock - DRAIN - 1
    resync = run.idle_resync(done - 2)
    run.extra_markers.update({done + 30, done + DRAIN})
    draining = ApbOp(False, STATUS, label="status in drain")
    run.burst(done + 20, [draining])
    locked = ApbOp(False, STATUS, label="status after lock")
    run.burst(run.start(0) + 2, [locked])

    def timing(board):
        if getattr(resync, "done", None) != done:
            return [f"stimulus: resync completed in cycle {getattr(resync, 'done', None)}, planned {done}"]
        return []

    run.checks.append(timing)
    run.checks.append(expect_status(draining, {"LOCKED": 0, "DRAINING": 1, "MARKER_PENDING": 0}, "drain"))
    run.checks.append(expect_status(locked, {"LOCKED": 1, "DRAINING": 0}, "after lock"))
    run.checks.append(expect_final(ORBIT_ERROR_COUNT, 0, "ORBIT_ERROR_COUNT"))
    run.checks.append(expect_headers({0: {"bc": 0, "orbit_start": 1}, 1: {"bc": 1}}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_resync_while_draining(dut):
    run = cover_scenario(dut, "resync_while_draining", crossings=10, skew=20, orbit=None)

    # Resync while locked, a second one 40 cycles into the drain
    first_op = run.start(8) + 5
    run.resync(first_op)
    first_done = first_op + 2
    second = run.idle_resync(first_op + 40)
    second_done = first_op + 42

    # Markers after the first drain would have ended and in the last cycle of the second
    run.extra_markers.update({first_done + DRAIN + 1, second_done + DRAIN})
    relock = relock_after(run, second_done + DRAIN + 1)
    status = ApbOp(False, STATUS, label="status in the restarted drain")
    run.burst(first_done + DRAIN + 4, [status])

    def timing(board):
        errors = []
        if getattr(second, "done", None) != second_done:
            errors.append(f"stimulus: second resync completed in cycle {getattr(second, 'done', None)}, "
                          f"planned {second_done}")
        if run.marker_cycle(relock) <= second_done + DRAIN:
            errors.append(f"stimulus: relock marker in cycle {run.marker_cycle(relock)} inside the drain")
        return errors

    run.checks.append(timing)
    run.checks.append(expect_status(status, {"LOCKED": 0, "DRAINING": 1}, "restarted drain"))
    run.checks.append(expect_final(ORBIT_ERROR_COUNT, 0, "ORBIT_ERROR_COUNT"))
    run.checks.append(expect_headers({relock: {"bc": 0, "orbit_start": 1}, relock + 1: {"bc": 1}}))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Sticky flags
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_sticky_clear(dut):
    run = cover_scenario(dut, "sticky_clear", crossings=14, skew=20)
    for link in (1, 2, 3):
        run.corrupt(link, 2)
    for link in (4, 5):
        run.lose(link, 2, [5])
    for link in (6, 7):
        run.wrong_bc(link, 2, 1000)

    # Read, clear some bits with and without byte lanes, read again
    reads_before = [ApbOp(False, offset, label=f"{name} before clear")
                    for offset, name in ((CRC_STICKY, "CRC_STICKY"), (INCOMPLETE_STICKY, "INCOMPLETE_STICKY"),
                                         (ALIGN_STICKY, "ALIGN_STICKY"))]
    clears = [ApbOp(True, CRC_STICKY, 1 << 1, label="clear CRC link 1"),
              ApbOp(True, INCOMPLETE_STICKY, 0x3FFFF, label="clear every incomplete flag"),
              ApbOp(True, ALIGN_STICKY, 0xC0, strobe=0, label="clear align without lanes"),
              ApbOp(True, ALIGN_STICKY, 1 << 7, strobe=1, label="clear align link 7"),
              ApbOp(True, CRC_STICKY, 0, label="write zero")]
    reads_after = [ApbOp(False, offset, label=f"{name} after clear")
                   for offset, name in ((CRC_STICKY, "CRC_STICKY"), (INCOMPLETE_STICKY, "INCOMPLETE_STICKY"),
                                        (ALIGN_STICKY, "ALIGN_STICKY"))]
    run.burst(run.start(4), reads_before + clears + reads_after)

    # Set again after the clear
    run.corrupt(1, 9)
    run.lose(4, 10, [2])

    want_before = (0b1110, 0b110000, 0b11000000)
    want_after = (0b1100, 0, 0b01000000)
    for op, value in zip(reads_before + reads_after, want_before + want_after):
        run.checks.append(expect_read(op, value, op.label))
    run.checks.append(expect_final(CRC_STICKY, 0b1110, "CRC_STICKY"))
    run.checks.append(expect_final(INCOMPLETE_STICKY, 1 << 4, "INCOMPLETE_STICKY"))
    run.checks.append(expect_final(ALIGN_STICKY, 1 << 6, "ALIGN_STICKY"))
    await run_scenario(dut, run)


@cocotb.test()
async def test_sticky_set_meets_clear(dut):
    run = cover_scenario(dut, "sticky_set_meets_clear", crossings=14, skew=20)

    # An alignment error of crossing n is recorded in cycle s(n) + 15
    cases = ((3, 6, 15), (6, 8, 16), (9, 10, 14))
    reads = []
    for n, link, cycle in cases:
        run.wrong_bc(link, n, 2000)
        clear = ApbOp(True, ALIGN_STICKY, 1 << link, label=f"clear link {link} in cycle s({n}) + {cycle}")
        read = ApbOp(False, ALIGN_STICKY, label=f"ALIGN_STICKY after the clear of link {link}")
        run.burst(run.start(n) + cycle - 2, [clear, read])
        run.checks.append(lambda board, op=clear, done=run.start(n) + cycle: (
            [] if getattr(op, "done", None) == done else
            [f"stimulus: {op.label} completed in cycle {getattr(op, 'done', None)}, planned {done}"]))
        reads.append(read)

    # Set wins in the same cycle, the clear wins a cycle later, and a set after the clear stands
    for read, value in zip(reads, (1 << 6, 1 << 6, (1 << 6) | (1 << 10))):
        run.checks.append(expect_read(read, value, read.label))
    run.checks.append(expect_final(ALIGN_STICKY, (1 << 6) | (1 << 10), "ALIGN_STICKY"))
    await run_scenario(dut, run)


@cocotb.test()
async def test_crc_sticky_meets_clear(dut):
    run = cover_scenario(dut, "crc_sticky_meets_clear", crossings=14)

    # A CRC error is recorded two cycles after word 13 is at the pins
    cases = ((3, 6, 2), (6, 8, 3), (9, 10, 1))
    reads = []
    for n, link, after in cases:
        run.corrupt(link, n)
        word13 = run.origin + CROSSING * n - int(run.offsets[link]) + 13
        clear = ApbOp(True, CRC_STICKY, 1 << link, label=f"clear link {link} in cycle {word13 + after}")
        read = ApbOp(False, CRC_STICKY, label=f"CRC_STICKY after the clear of link {link}")
        run.burst(word13 + after - 2, [clear, read])
        run.checks.append(lambda board, op=clear, done=word13 + after: (
            [] if getattr(op, "done", None) == done else
            [f"stimulus: {op.label} completed in cycle {getattr(op, 'done', None)}, planned {done}"]))
        reads.append(read)

    # Set wins in the same cycle, the clear wins a cycle later, and a set after the clear stands
    for read, value in zip(reads, (1 << 6, 1 << 6, (1 << 6) | (1 << 10))):
        run.checks.append(expect_read(read, value, read.label))
    run.checks.append(expect_final(CRC_STICKY, (1 << 6) | (1 << 10), "CRC_STICKY"))
    await run_scenario(dut, run)
