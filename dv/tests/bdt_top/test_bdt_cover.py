# =============================================================================
# test_bdt_cover.py : directed cases for the classifier cover points
# =============================================================================
import cocotb

from common import beat_of, check_latency, expect_bad, expect_beats, expect_responses, no_beats_between, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import (ALIGN_STICKY, CONTROL, COUNTER_CLEAR, ET_MAX, RESYNC, RINGS, SECTORS, Jet, read,
                                 tree_address, write)

# Accesses complete two cycles after their setup cycle
COMPLETE = 2
DRAIN_CYCLES = 80

# Back-to-back accesses take three cycles, so fourteen of them meet every
# cycle of a crossing once
BURST = 14

# PHI is a 5-bit field
PHI_VALUES = 32


# -----------------------------------------------------------------------------
# Resync in every timer state
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_resync_in_each_state(dut):
    """Resync while unlocked, mid-crossing, during a drain and while a lock waits, at an alignment delay of 63."""
    run = scenario(dut, "resync_in_each_state", seed=1201, crossings=72, skew=20, arrival=62, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize(setup=[write(CONTROL, RESYNC, label="resync unlocked")] + run.program())

    # Crossing 4 is being read when the first write completes and runs to its
    # beat. The second write restarts the drain, and the lock of the marker of
    # crossing 24 is cut by the third, so the marker of crossing 48 relocks.
    mid_crossing = run.start(4) + 3
    draining = mid_crossing + 40
    lock_pending = run.marker_cycle(24) + 10
    if draining + DRAIN_CYCLES >= run.marker_cycle(24) or lock_pending >= run.start(24):
        raise RuntimeError("stimulus: the resync writes do not fall in the planned timer states")
    run.at(mid_crossing - COMPLETE, write(CONTROL, RESYNC, label="resync mid-crossing"))
    run.at(draining - COMPLETE, write(CONTROL, RESYNC, label="resync draining"))
    run.at(lock_pending - COMPLETE, write(CONTROL, RESYNC, label="resync lock pending"))

    clean = {"EMPTY": 0, "BAD_MASK": 0, "DISABLED": 0}
    fields = {b: dict(clean, BC=b, ORBIT_START=int(b == 0)) for b in range(5)}
    fields.update({b: dict(clean, BC=b - 48, ORBIT_START=int(b == 48)) for b in range(48, 72)})

    def quiet(board):
        last = beat_of(board, 4)
        first = beat_of(board, 48)
        if last is None or first is None:
            return ["no beat for crossing 4 or 48"]
        return no_beats_between(last[0] + 1, first[0])(board)

    run.checks.append(expect_beats(fields))
    run.checks.append(quiet)
    run.checks.append(check_latency(crossings=range(48, 72), minimum=20))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Register requests meeting events
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_register_meetings(dut):
    """Sticky and counter clears in every cycle of a crossing, table reads over an apply, frames one cycle apart."""
    run = scenario(dut, "register_meetings", seed=1202, crossings=48, skew=20, orbit=24)
    run.random_config()
    run.random_trees()
    run.silence(0, 10, 20)

    # Frame 31 of input 1 follows frame 30 after a single idle cycle
    run.shift(1, 31, -6)
    run.finalize()

    run.at(run.start(12), *[write(ALIGN_STICKY, 1, label="sticky clear") for _ in range(BURST)])
    run.at(run.start(16), *[write(CONTROL, COUNTER_CLEAR, label="counter clear") for _ in range(BURST)])

    # The first read waits in the cycles around the apply at s(24). The table
    # is enabled, so every read is refused.
    reads = [(read(tree_address(index, 16 + index), label="table read at apply"), 1, 0) for index in range(3)]
    run.at(run.start(24) - 2, *[op for op, _, _ in reads])

    run.checks.append(expect_bad(run, {b: 1 for b in range(10, 20)}))
    run.checks.append(expect_responses(reads))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Jets outside the input format
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_phi_outside_format(dut):
    """Leading jets with PHI 18 to 31 leave framing, verdict, bias-only score and latency as for any crossing."""
    run = scenario(dut, "phi_outside_format", seed=1203, crossings=36, skew=20, orbit=24, jet_count=0)
    inputs = run.num_inputs
    run.config["bias"] = 3
    run.config["thresholds"] = [-5, 0, 5, 10]
    rng = run.rng

    # A phi distance of 19 or more reaches the empty column of the mass table
    for b in range(run.crossings):
        first = int(rng.integers(0, inputs))
        second = (first + 1) % inputs
        if b % 2:
            phi_a = int(rng.integers(SECTORS, PHI_VALUES))
            phi_b = int(rng.integers(0, SECTORS))
        else:
            phi_a = int(rng.integers(SECTORS + 1, PHI_VALUES))
            phi_b = int(rng.integers(0, phi_a - SECTORS))
        run.frame(first, b).jets = [Jet(int(rng.integers(0, RINGS)), phi_a, ET_MAX, 1, 7)]
        run.frame(second, b).jets = [Jet(int(rng.integers(0, RINGS)), phi_b, ET_MAX - 1, 0, 9)]
    run.trees = []
    run.tree_count = 0

    run.checks.append(expect_beats({b: {"EMPTY": 0, "BAD_MASK": 0, "SCORE": 3, "DECISION": 0x3}
                                    for b in range(run.crossings)}))
    run.checks.append(check_latency(minimum=run.crossings - 2))
    await run_scenario(dut, run)
