# =============================================================================
# test_bdt_timer.py : resync, alignment delay limits, orbit errors, long runs
# =============================================================================
import time

import cocotb

from common import (beat_of, check_latency, expect_bad, expect_beats, expect_final, expect_responses,
                    no_beats_between, scenario, steady_beats)
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import CONTROL, ORBIT_ERROR_COUNT, RESYNC, STATUS, read, write

LOCKED = 1 << 0
DRAINING = 1 << 1
MARKER_PENDING = 1 << 2
STATUS_MASK = LOCKED | DRAINING | MARKER_PENDING
DRAIN_CYCLES = 80


def status_reads(run, table):
    """STATUS reads at planned first access cycles, checked on LOCKED, DRAINING and MARKER_PENDING."""
    checks = []
    for cycle, bits, label in table:
        op = read(STATUS, label=label)
        run.at(cycle - 1, op)
        checks.append((op, bits))

    def check(board):
        errors = []
        for op, bits in checks:
            access = op.access
            if access is None or access.ready_cycle is None:
                errors.append(f"{op}: did not complete")
            elif access.prdata & STATUS_MASK != bits:
                errors.append(f"STATUS {access.prdata:#x} read from cycle {access.setup_cycle + 1} ({op.label}): "
                              f"LOCKED, DRAINING, MARKER_PENDING expected {bits:#x}")
        return errors

    return check


def orbit_fields(run, applies):
    """BC, ORBIT_START and EPOCH of every planned crossing, with the epoch toggled at each listed apply."""
    table = {}
    epoch = 0
    for b in range(run.crossings):
        if b in applies:
            epoch ^= 1
        table[b] = {"BC": run.bc(b), "ORBIT_START": int(b % run.orbit == 0), "EPOCH": epoch}
    return table


# -----------------------------------------------------------------------------
# Resync and relock
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_resync_drain_relock(dut):
    """Resync with crossings in flight, markers dropped around it, the flush at the drain end, then relock."""
    inputs = len(dut.in_valid)
    offsets = [30, 31] + [0, 45, 12, 38, 20, 7][:inputs - 2]
    run = scenario(dut, "resync_drain_relock", seed=1101, crossings=72, skew=offsets, arrival=30, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()

    # The write completes in cycle t, one cycle before crossing 40 would start, so the
    # drain ends exactly at the marker of crossing 48, which relocks
    t = run.start(40) - 1
    relock = t + DRAIN_CYCLES + 1
    if run.marker_cycle(48) != relock:
        raise RuntimeError(f"stimulus: marker of crossing 48 in cycle {run.marker_cycle(48)}, drain ends {relock}")
    run.at(t - 2, write(CONTROL, RESYNC, label="resync"))
    run.extra_markers += [run.marker_cycle(40), t, t + 40]
    status = status_reads(run, [(t - 20, LOCKED | MARKER_PENDING, "pending before resync"),
                                (t + 10, DRAINING, "draining"),
                                (t + DRAIN_CYCLES, DRAINING, "last drain cycle"),
                                (relock + 2, MARKER_PENDING, "relock pending"),
                                (run.start(48), LOCKED, "relocked")])

    # A frame of the new orbit whose header is at the pins by t + 80 is flushed or lost
    fields = orbit_fields(run, {0, 24, 48})
    for b in range(run.crossings):
        if 40 <= b < 48:
            del fields[b]
            continue
        bad = 0
        if b >= 48:
            bad = sum(1 << p for p in range(inputs) if run.header_cycle(p, b) <= t + DRAIN_CYCLES)
        fields[b].update({"BAD_MASK": bad, "EMPTY": int(bool(bad))})
    if not fields[48]["BAD_MASK"] & 2 or fields[48]["BAD_MASK"] & 1:
        raise RuntimeError("stimulus: crossing 48 should lose input 1 and keep input 0")

    def quiet(board):
        last = beat_of(board, 39)
        first = beat_of(board, 48)
        if last is None or first is None:
            return ["no beat for crossing 39 or 48"]
        return no_beats_between(last[0] + 1, first[0])(board)

    run.checks.append(expect_beats(fields))
    run.checks.append(quiet)
    run.checks.append(status)
    run.checks.append(steady_beats(48, 72))
    run.checks.append(expect_final({ORBIT_ERROR_COUNT: 0}))
    if min(offsets) == 0:
        run.checks.append(check_latency(crossings=list(range(0, 40)) + list(range(50, 72)), minimum=50))
    else:
        run.notes.append("latency not measured, no input sits at the minimum alignment delay")
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Alignment delay limits
# -----------------------------------------------------------------------------
async def delay_run(dut, name, seed, delay, extra):
    run = scenario(dut, name, seed=seed, crossings=60, skew=48 - extra, arrival=delay - 1 - extra, extra=extra,
                   orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    if run.delay != delay:
        raise RuntimeError(f"stimulus: alignment delay {run.delay}, planned {delay}")
    lock = run.lock_cycle
    accepted = run.marker_cycle(24)
    table = [(run.start(0), LOCKED, "lock start"), (accepted + 1, LOCKED | (MARKER_PENDING if delay else 0),
                                                     "after accepted marker")]
    if delay:
        table += [(lock + 1, MARKER_PENDING, "lock pending"), (run.start(0) - 3, MARKER_PENDING, "lock pending"),
                  (run.start(24) - 1, LOCKED | MARKER_PENDING, "before orbit start")]
    run.checks.append(status_reads(run, sorted(table)))
    run.checks.append(expect_bad(run, {}))
    run.checks.append(steady_beats(0, run.crossings))
    run.checks.append(check_latency(minimum=run.crossings - 2))
    await run_scenario(dut, run)


@cocotb.test()
async def test_alignment_delay_zero(dut):
    """ALIGN_DELAY 0: crossing 0 starts the cycle after the marker."""
    await delay_run(dut, "alignment_delay_zero", 1102, 0, 0)


@cocotb.test()
async def test_alignment_delay_max(dut):
    """ALIGN_DELAY 255, with 20 cycles of it beyond the minimum."""
    await delay_run(dut, "alignment_delay_max", 1103, 255, 20)


# -----------------------------------------------------------------------------
# Orbit errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_orbit_errors_phase(dut):
    """Markers off phase, one cycle early, closing orbits of 9 and 4 crossings, and while the lock waits."""
    run = scenario(dut, "orbit_errors_phase", seed=1104, crossings=84, skew=30, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    off_phase = run.marker_cycle(30) + 5
    early = run.marker_cycle(36) - 1
    run.extra_markers += [run.lock_cycle + 10, off_phase, early, run.marker_cycle(57), run.marker_cycle(76)]
    counts = [(read(ORBIT_ERROR_COUNT, label="before"), 0, 1), (read(ORBIT_ERROR_COUNT, label="after"), 0, 3)]
    run.at(off_phase + 1, counts[0][0])
    run.at(early + 2, counts[1][0])
    run.checks.append(expect_responses(counts))
    run.checks.append(expect_beats(orbit_fields(run, {0, 24, 48, 72})))
    run.checks.append(expect_bad(run, {}))
    run.checks.append(expect_final({ORBIT_ERROR_COUNT: 5}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_orbit_error_pending(dut):
    """A second valid marker while an accepted one waits out a long delay."""
    run = scenario(dut, "orbit_error_pending", seed=1105, crossings=84, skew=30, arrival=119, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    second = run.marker_cycle(56)
    if not run.marker_cycle(48) < second < run.start(48):
        raise RuntimeError("stimulus: the second marker is not inside the wait of the first")
    run.extra_markers += [second, run.marker_cycle(32)]
    counts = [(read(ORBIT_ERROR_COUNT, label="after"), 0, 2)]
    run.at(second + 2, counts[0][0])
    run.checks.append(expect_responses(counts))
    run.checks.append(expect_beats(orbit_fields(run, {0, 24, 48, 72})))
    run.checks.append(expect_bad(run, {}))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Long random run
# -----------------------------------------------------------------------------
CROSSINGS = 2000


@cocotb.test()
async def test_long_random_run(dut):
    """2,000 random crossings back to back with skew, junk bits and orbits of 400 crossings."""
    run = scenario(dut, "long_random_run", seed=1106, crossings=CROSSINGS, skew=44, arrival=40, orbit=400,
                   junk=True)
    run.random_config()
    run.random_trees()

    def drops(board):
        first = run.start(0)
        last = run.start(run.crossings - 1) + 4 + run.latency()
        beats = [data for cycle, data in board.beats if first <= cycle <= last]
        empty = sum((data >> 12) & 1 for data in beats)
        board.notes.append(f"{run.crossings} crossings in, {len(beats)} beats out, {empty} EMPTY")
        errors = []
        if len(beats) != run.crossings:
            errors.append(f"{len(beats)} decision beats in cycles {first} to {last} for {run.crossings} crossings")
        if empty:
            errors.append(f"{empty} EMPTY beats in a clean run")
        return errors

    run.checks.append(drops)
    run.checks.append(steady_beats(0, CROSSINGS))
    run.checks.append(check_latency(minimum=CROSSINGS - 2))
    started = time.monotonic()
    await run_scenario(dut, run)
    dut._log.info(f"{CROSSINGS} crossings in {time.monotonic() - started:.0f} s of wall time")
