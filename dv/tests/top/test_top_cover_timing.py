# =============================================================================
# test_top_cover_timing.py : resync in the lock wait, clear meeting counts
# =============================================================================
import cocotb
import numpy as np

from common import completed, counters_at, expect_headers, frame_of, tag_build
from pjt_tb import run_scenario
from pjt_tb.stimulus import (ALIGN_COUNT, CONTROL, COUNTER_CLEAR, CRC_COUNT, CROSSING, CROSSING_COUNT, DRAIN,
                             EMPTY_COUNT, HEADER_DELAY, LINKS, MAC_OP_COUNT, ORBIT_ERROR_COUNT, STATUS, ApbOp)
from test_top_cover import cover_scenario, expect_final, expect_status, relock_after

LOCK_DELAY = 63
SPACING = 3


# -----------------------------------------------------------------------------
# Resync while a lock is pending
# -----------------------------------------------------------------------------
async def resync_in_lock_wait(dut, name, after):
    """Lock with the largest alignment delay and resync `after` cycles past the lock marker."""
    run = cover_scenario(dut, name, crossings=10, skew=20, delay=LOCK_DELAY, orbit=None)
    lock = run.marker_cycle(0)
    first = run.start(0)
    done = lock + after
    if not lock < done < first:
        raise AssertionError(f"stimulus: resync in cycle {done} outside the lock wait {lock} to {first}")
    run.resync(done - 2)
    resync = run.timed[-1]

    # A marker in the wait is an orbit error, markers in the drain are ignored
    errors = 0
    if after >= 8:
        run.extra_markers.add(lock + after // 2)
        errors = 1
        pending = ApbOp(False, STATUS, label="status in the lock wait")
        run.burst(lock + 2, [pending])
        run.checks.append(expect_status(pending, {"LOCKED": 0, "MARKER_PENDING": 1, "DRAINING": 0}, "lock wait"))
    run.extra_markers.update({done + 1, done + DRAIN})

    # Crossing 0 never starts, the drain runs its full length
    draining = ApbOp(False, STATUS, label="status where crossing 0 would start")
    run.burst(first + 2, [draining])
    relock = relock_after(run, done + DRAIN + 1)
    locked = ApbOp(False, STATUS, label="status after the relock")
    run.burst(run.start(relock) + 2, [locked])

    def sequence(board):
        problems = []
        if completed(resync) != done:
            problems.append(f"stimulus: resync completed in cycle {completed(resync)}, planned {done}")
        early = [frame[0] for frame in board.frames if frame[0] < run.start(relock)]
        if early:
            problems.append(f"frames with headers in cycles {early} before the relock")
        if frame_of(board, 0) is not None:
            problems.append("crossing 0 of the dropped lock emitted a frame")
        return problems

    run.checks.append(sequence)
    run.checks.append(expect_status(draining, {"LOCKED": 0, "MARKER_PENDING": 0, "DRAINING": 1}, "drain"))
    run.checks.append(expect_status(locked, {"LOCKED": 1, "MARKER_PENDING": 0, "DRAINING": 0}, "relock"))
    run.checks.append(expect_final(ORBIT_ERROR_COUNT, errors, "ORBIT_ERROR_COUNT"))
    run.checks.append(expect_headers({relock + n: {"bc": n, "orbit_start": int(n == 0), "empty": 0}
                                      for n in range(run.crossings)}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_resync_first_cycle_of_lock_wait(dut):
    await resync_in_lock_wait(dut, "resync_lock_wait_first", 1)


@cocotb.test()
async def test_resync_mid_lock_wait(dut):
    await resync_in_lock_wait(dut, "resync_lock_wait_mid", 32)


@cocotb.test()
async def test_resync_last_cycle_of_lock_wait(dut):
    await resync_in_lock_wait(dut, "resync_lock_wait_last", LOCK_DELAY)


# -----------------------------------------------------------------------------
# COUNTER_CLEAR around the cycle of an increment
# -----------------------------------------------------------------------------
CLEAR_OFFSETS = (-1, 0, 1)
EMPTY_LINK = 5
CRC_LINK = 9
ALIGN_LINK = 13
LINK_OFFSET = 6
SWEPT = (3, 6, 9)
LAST_SWEPT = 14
RELOCKED = 8


def sweep_offsets():
    """Random skew, with the two CRC links placed so their records avoid every header."""
    offsets = np.random.default_rng(23).integers(0, 21, LINKS)
    offsets[[EMPTY_LINK, CRC_LINK]] = LINK_OFFSET
    return offsets


async def clear_sweep(dut, name, kind):
    """COUNTER_CLEAR one cycle before, in and after an increment of three crossings.

    Each swept crossing is emptied by a fault on one link, so CROSSING_COUNT,
    EMPTY_COUNT and that link's counter are read back after every clear.
    """
    tag = tag_build(dut)
    delay = HEADER_DELAY[tag]
    run = cover_scenario(dut, name, crossings=RELOCKED, skew=sweep_offsets(), orbit=None)

    def word13(link, n):
        return run.origin + CROSSING * n - int(run.offsets[link]) + 13

    # Faults and the cycles in which they are recorded
    records = {}
    if kind == "alignment record":
        link = ALIGN_LINK
        counter = ALIGN_COUNT + 4 * link
        for n in SWEPT:
            run.wrong_bc(link, n, (run.bc(n) + 2050) % 4096)
            records[n] = run.start(n) + 15
    else:
        link = CRC_LINK if kind == "CRC record" else EMPTY_LINK
        counter = CRC_COUNT + 4 * link
        for n in SWEPT:
            run.corrupt(link, n)
            records[n] = word13(link, n) + 2
    increments = records if kind != "header" else {n: run.start(n) + delay for n in SWEPT}

    # One clear per crossing, each read back at once
    sweeps = []
    for n, offset in zip(SWEPT, CLEAR_OFFSETS):
        cycle = increments[n] + offset
        label = f"clear at the {kind} of crossing {n} {offset:+d}"
        clear = ApbOp(True, CONTROL, COUNTER_CLEAR, label=label)
        reads = [ApbOp(False, address, label=f"{title} after the {label}")
                 for address, title in ((CROSSING_COUNT, "CROSSING_COUNT"), (EMPTY_COUNT, "EMPTY_COUNT"),
                                        (counter, f"counter {counter:#05x}"))]
        run.burst(cycle - 2, [clear] + reads, spacing=SPACING)
        sweeps.append((cycle, clear, reads))

    # Stop, clear with nothing running, relock and count whole crossings
    resync = run.start(LAST_SWEPT) + 5
    run.resync(resync)
    idle = max(resync + 20, run.start(LAST_SWEPT) + delay + 10)
    idle_clear = ApbOp(True, CONTROL, COUNTER_CLEAR, label="clear while idle")
    idle_reads = [ApbOp(False, address, label=f"{address:#05x} after the idle clear")
                  for address in (CROSSING_COUNT, EMPTY_COUNT, ORBIT_ERROR_COUNT, MAC_OP_COUNT, counter)]
    run.burst(idle - 2, [idle_clear] + idle_reads, spacing=SPACING)
    relock = relock_after(run, max(resync + DRAIN + 1, idle + SPACING * len(idle_reads) + 6))

    def check(board):
        problems = []
        headers = [run.start(n) + delay for n in range(LAST_SWEPT + 1)]
        empty_headers = [run.start(n) + delay for n in SWEPT]
        for cycle, clear, reads in sweeps:
            if completed(clear) != cycle:
                problems.append(f"stimulus: {clear.label} completed in cycle {completed(clear)}, planned {cycle}")
                continue
            for read in reads:
                if completed(read) is None:
                    problems.append(f"{read.label}: never completed")
                    continue
                first = completed(read) - 1
                model = counters_at(board, first)[read.addr]

                # The clear acts a cycle after its write completes and wins a record in that cycle
                acting = cycle + 1
                if read.addr == counter:
                    times = list(records.values())
                else:
                    times = headers if read.addr == CROSSING_COUNT else empty_headers
                allowed = {sum(1 for time in times if acting < time < first)}
                if read.result not in allowed:
                    problems.append(f"{read.label}: read {read.result}, the specification gives {sorted(allowed)}")
                elif read.result != model:
                    problems.append(f"{read.label}: read {read.result}, model {model}")
                if model not in allowed:
                    problems.append(f"model: {read.label} gives {model}, the specification {sorted(allowed)}")
        if completed(idle_clear) is None:
            problems.append("clear while idle never completed")
        for read in idle_reads:
            if read.result != 0:
                problems.append(f"{read.label}: read {read.result}, expected 0")
        return problems

    run.checks.append(check)
    run.checks.append(expect_final(CROSSING_COUNT, RELOCKED, "CROSSING_COUNT"))
    run.checks.append(expect_final(EMPTY_COUNT, 0, "EMPTY_COUNT"))
    run.checks.append(expect_headers({n: {"empty": int(n in SWEPT)} for n in range(LAST_SWEPT + 1)}))
    run.checks.append(expect_headers({relock: {"bc": 0, "orbit_start": 1, "empty": 0}}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_counter_clear_at_header(dut):
    await clear_sweep(dut, "counter_clear_at_header", "header")


@cocotb.test()
async def test_counter_clear_at_crc_record(dut):
    await clear_sweep(dut, "counter_clear_at_crc_record", "CRC record")


@cocotb.test()
async def test_counter_clear_at_alignment_record(dut):
    await clear_sweep(dut, "counter_clear_at_alignment_record", "alignment record")
