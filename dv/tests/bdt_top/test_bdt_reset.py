# =============================================================================
# test_bdt_reset.py : reset under traffic and accesses around reset
# =============================================================================
import cocotb

from common import check_latency, expect_beats, expect_responses, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import (ALIGN_DELAY, BLOCK_ID, BLOCK_VERSION, ID, LEAF_WORD, SYNC_CYCLES, TREE_COUNT,
                                 VERSION, read, tree_address, write)

RESET_LENGTH = 6


def reprogram(run, cycle):
    """Shadows, ALIGN_DELAY and TREE_COUNT again after a reset; the table itself is kept."""
    ops = [write(ALIGN_DELAY, run.delay, label="align delay"),
           write(TREE_COUNT, run.tree_count, label="tree count")] + run.config_writes()
    run.at(cycle, *ops)


def no_beats(first, last):
    def check(board):
        seen = [cycle for cycle, _ in board.beats if first <= cycle < last]
        return [f"decision beats in cycles {seen[:8]} between reset and relock"] if seen else []

    return check


@cocotb.test()
async def test_reset_mid_traffic(dut):
    run = scenario(dut, "reset_mid_traffic", seed=601, crossings=80, skew=30, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()

    # Reset while crossings 27 to 30 are in flight, relock at the orbit of crossing 48
    first = run.start(30) + 5
    run.reset(first, RESET_LENGTH)
    reprogram(run, first + RESET_LENGTH + SYNC_CYCLES + 4)
    clean = {"EMPTY": 0, "BAD_MASK": 0, "DISABLED": 0}
    run.checks.append(expect_beats({b: clean for b in list(range(0, 26)) + list(range(48, 80))}))
    run.checks.append(no_beats(first, run.start(48)))
    run.checks.append(check_latency(crossings=range(48, 80), minimum=30))
    await run_scenario(dut, run)


def completes_late(op, value):
    def check(board):
        access = op.access
        if access is None or access.ready_cycle is None:
            return [f"{op}: did not complete"]
        errors = []
        if access.ready_cycle <= access.setup_cycle + 2:
            errors.append(f"{op}: ready in cycle {access.ready_cycle}, set up in {access.setup_cycle}, "
                          f"without the extra wait states of a synchronized reset")
        if access.pslverr or access.prdata != value:
            errors.append(f"{op}: read {access.prdata:#010x} PSLVERR {access.pslverr}, expected {value:#010x}")
        return errors

    return check


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    run = scenario(dut, "access_first_cycle_after_reset", seed=602, crossings=60, skew=20, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    first = run.start(26) + 3
    run.reset(first, RESET_LENGTH)
    identity = read(ID, label="first cycle")
    run.at(first + RESET_LENGTH, identity, read(VERSION, label="next"))
    reprogram(run, first + RESET_LENGTH + 20)
    run.checks.append(completes_late(identity, BLOCK_ID))
    run.checks.append(check_latency(crossings=range(48, 60), minimum=10))
    await run_scenario(dut, run)


@cocotb.test()
async def test_access_during_reset(dut):
    run = scenario(dut, "access_during_reset", seed=603, crossings=60, skew=20, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    first = run.start(22) + 9
    run.reset(first, RESET_LENGTH)
    version = read(VERSION, label="in reset")
    run.at(first + 2, version)
    reprogram(run, first + RESET_LENGTH + 20)
    run.checks.append(completes_late(version, BLOCK_VERSION))
    await run_scenario(dut, run)


def completes_in(op, cycle):
    def check(board):
        access = op.access
        if access is None or access.ready_cycle != cycle or access.pslverr:
            seen = "no completion" if access is None or access.ready_cycle is None else \
                f"ready in cycle {access.ready_cycle}, PSLVERR {access.pslverr}"
            return [f"{op}: {seen}, expected ready in cycle {cycle} without PSLVERR"]
        return []

    return check


@cocotb.test()
async def test_reset_after_table_write(dut):
    """A table write that completes in the cycle before rst_n falls is kept."""
    run = scenario(dut, "reset_after_table_write", seed=604, crossings=40, skew=20, orbit=24)
    run.random_config()
    run.random_trees()
    run.config["enable"] = 0
    run.finalize()

    # Node word with junk above FEATURE, so the read-back also checks the field mask
    last = run.max_trees - 1
    node = 5
    feature, threshold = run.trees[last].nodes[node]
    fresh_word = (threshold ^ 0x5A5A) | (((feature + 7) % 32) << 16)
    kept = run.trees[0].leaves[3] & 0xFFFF

    # Setup in cycle s, PREADY in s + 2, rst_n low from s + 3
    setup = run.start(12) + 3
    first = setup + 3
    update = write(tree_address(last, node), fresh_word | (0x5A3 << 21), label="before reset")
    run.at(setup, update)
    run.reset(first, RESET_LENGTH)
    fresh_read = read(tree_address(last, node), label="written before reset")
    kept_read = read(tree_address(0, LEAF_WORD + 3), label="written at setup")
    run.at(first + RESET_LENGTH + SYNC_CYCLES + 4, fresh_read, kept_read)
    run.checks.append(completes_in(update, first - 1))
    run.checks.append(expect_responses([(fresh_read, 0, fresh_word), (kept_read, 0, kept)]))
    await run_scenario(dut, run)
