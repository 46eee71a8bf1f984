# =============================================================================
# test_pf_saturation.py : orbit error counter held at full scale
# =============================================================================
import time
from bisect import bisect_left

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time
from pjt_pf_model.registers import lookup
from pjt_pf_model.timing import CrossingTimer
from pjt_pf_tb import sizes
from pjt_pf_tb.agents import PERIOD_PS
from pjt_pf_tb.stimulus import CONTROL, COUNTER_CLEAR, ORBIT_ERROR_COUNT, RESET_CYCLES

# Cycle c starts at the rising edge FIRST_EDGE_PS + c * PERIOD_PS
FIRST_EDGE_PS = PERIOD_PS // 2
DRIVE_PS = PERIOD_PS // 4
SAMPLE_PS = 3 * PERIOD_PS // 4

LOCK = 12
BELOW_LIMIT = 3
PAST_LIMIT = 500
QUIET = 20
LATE_MARKERS = (30, 47, 85)


# -----------------------------------------------------------------------------
# Pins by cycle
# -----------------------------------------------------------------------------
async def until(cycle, offset):
    target = FIRST_EDGE_PS + cycle * PERIOD_PS + offset
    now = get_sim_time("ps")
    if target < now:
        raise RuntimeError(f"cycle {cycle} has already passed")
    if target > now:
        await Timer(target - now, "ps")


async def access(dut, setup, write, addr, data=0):
    """One APB access set up in the given cycle, returning (PSLVERR, PRDATA, wait state seen).

    The accesses are driven here rather than through the APB agent because
    the run waits on timers, not on every clock edge, and each access must
    start in a planned cycle.
    """
    await until(setup, DRIVE_PS)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(write)
    dut.apb_paddr.value = addr
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    await until(setup + 1, DRIVE_PS)
    dut.apb_penable.value = 1
    await until(setup + 1, SAMPLE_PS)
    waited = not int(dut.apb_pready.value)
    await until(setup + 2, SAMPLE_PS)
    ready = int(dut.apb_pready.value)
    response = (int(dut.apb_pslverr.value), int(dut.apb_prdata.value), waited and ready)
    await until(setup + 3, DRIVE_PS)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    return response


# -----------------------------------------------------------------------------
# Expected counts
# -----------------------------------------------------------------------------
def orbit_errors(markers, cycles):
    """Cycles in which the timer model records an orbit error, ALIGN_DELAY at its reset value 0."""
    return CrossingTimer(markers, align_delay=[(0, 0)]).run(cycles).orbit_errors


def recorded(errors, first, last):
    """Orbit errors recorded from cycle first to cycle last - 1."""
    return bisect_left(errors, last) - bisect_left(errors, first)


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_orbit_error_count_saturates(dut):
    """The marker held high from the lock, so that nearly every cycle is an orbit error, past the 16-bit limit.

    ORBIT_ERROR_COUNT is read just below and at full scale and 500 cycles
    later, then cleared with the marker low, and read again after three more
    markers.
    """
    began = time.monotonic()
    num_calo, num_track = sizes(dut)
    limit = lookup(ORBIT_ERROR_COUNT, num_calo, num_track).mask

    # Markers, with one accepted every 8 crossings of the held span
    held_last = LOCK + limit + limit // 64 + PAST_LIMIT
    clear = held_last + 2 * QUIET
    cleared = clear + 3 + QUIET
    late = [cleared + 3 + QUIET + offset for offset in LATE_MARKERS]
    final = late[-1] + 3 + QUIET
    errors = orbit_errors(list(range(LOCK, held_last + 1)) + late, final + 4)

    # A read returns the count of its first access cycle, the cycle after its setup
    below = errors[limit - BELOW_LIMIT - 1] + 1
    reads = [below - 1, below + 2, below + PAST_LIMIT]
    expected = [min(limit, recorded(errors, 0, setup + 1)) for setup in reads]
    expected.append(recorded(errors, clear, cleared + 1))
    expected.append(recorded(errors, clear, final + 1))
    problems = []
    if not expected[0] < limit <= recorded(errors, 0, reads[1] + 1):
        problems.append("stimulus: the first two reads do not straddle the limit")
    if recorded(errors, 0, reads[2] + 1) < limit + PAST_LIMIT // 2 or reads[2] + 3 > held_last:
        problems.append("stimulus: the third read is not well past the limit inside the held span")
    if recorded(errors, clear - QUIET, clear + QUIET + 1) or not expected[-1]:
        problems.append("stimulus: an orbit error meets the clear, or none follows it")
    if problems:
        raise RuntimeError("\n".join(problems))

    # Reset, then the marker held high and dropped before the clear
    Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False)
    for name in ("orbit_marker", "calo_valid", "calo_data", "track_valid", "track_data", "apb_psel",
                 "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await until(RESET_CYCLES, DRIVE_PS)
    dut.rst_n.value = 1
    await until(LOCK, DRIVE_PS)
    dut.orbit_marker.value = 1
    seen = [await access(dut, setup, False, ORBIT_ERROR_COUNT) for setup in reads]
    await until(held_last + 1, DRIVE_PS)
    dut.orbit_marker.value = 0

    # Clear, then three single markers
    cleared_by = await access(dut, clear, True, CONTROL, COUNTER_CLEAR)
    seen.append(await access(dut, cleared, False, ORBIT_ERROR_COUNT))
    for cycle in late:
        await until(cycle, DRIVE_PS)
        dut.orbit_marker.value = 1
        await until(cycle + 1, DRIVE_PS)
        dut.orbit_marker.value = 0
    seen.append(await access(dut, final, False, ORBIT_ERROR_COUNT))

    if cleared_by[0] or not cleared_by[2]:
        problems.append(f"COUNTER_CLEAR write: PSLVERR {cleared_by[0]}, one wait state {cleared_by[2]}")
    labels = ["below the limit", "at the limit", f"{PAST_LIMIT} cycles later", "after the clear",
              "after three markers"]
    for label, want, (slverr, data, waited) in zip(labels, expected, seen):
        dut._log.info(f"ORBIT_ERROR_COUNT {label}: read {data:#06x}, expected {want:#06x}")
        if slverr or not waited:
            problems.append(f"read {label}: PSLVERR {slverr}, one wait state {waited}")
        if data != want:
            problems.append(f"read {label}: {data:#06x}, expected {want:#06x}")
    dut._log.info(f"{len(errors)} orbit errors in {final + 4} cycles, {time.monotonic() - began:.1f} s wall")
    if problems:
        raise AssertionError("\n".join(problems))
