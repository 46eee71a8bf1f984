# =============================================================================
# test_bdt_review.py : directed cases at the edges of framing and timing
# =============================================================================
import cocotb
import numpy as np

from common import check_latency, check_scores, expect_bad, expect_beats, expect_responses, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import (ALIGN_COUNT, ENABLE, FRAMING_COUNT, FRAMING_STICKY, SKEW_MAX, SYNC_CYCLES, Jet,
                                 Tree, probe_tree, read, tree_address, write)


def weight(index):
    """Distinct leaf weights inside the 16-bit leaf range."""
    return 1 << index if index < 15 else 3 << (index - 15)


@cocotb.test()
async def test_silent_over_orbit(dut):
    """An unmasked and later a masked input silent for more than an orbit, then sending again."""
    run = scenario(dut, "silent_over_orbit", seed=1001, crossings=100, skew=30, orbit=24)
    run.random_config()
    inputs = run.num_inputs
    loud = 0
    masked = inputs - 1
    run.mask_inputs(1 << masked)
    run.random_trees()
    run.silence(loud, 20, 50)
    run.silence(masked, 60, 90)
    run.finalize()
    bad = {b: 1 << loud for b in range(20, 50)}
    bad.update({b: 1 << masked for b in range(60, 90)})

    # Alignment counts just before and after the first and last silent crossings
    reads = []
    for p, first, last in ((loud, 20, 50), (masked, 60, 90)):
        for b, lag, count in ((first, 8, 0), (first + 1, 9, 2), (last, 9, 30), (last + 1, 9, 30)):
            op = read(ALIGN_COUNT + 4 * p, label=f"align count {p} at {b}")
            run.at(run.start(b) + lag - 1, op)
            reads.append((op, 0, count))
    run.checks.append(expect_bad(run, bad))
    run.checks.append(expect_responses(reads))
    run.checks.append(check_latency(crossings=list(range(0, 20)) + list(range(50, 100)), minimum=60))
    await run_scenario(dut, run)


@cocotb.test()
async def test_tiled_offsets(dut):
    """Offsets 0, 14, ... tile global eta with jets on the top rings, at equal and at random ET."""
    run = scenario(dut, "tiled_offsets", seed=1002, crossings=48, skew=40, orbit=24, jet_count=0)
    inputs = run.num_inputs
    run.config["eta_offset"] = [14 * p for p in range(inputs)]
    run.config["ht_threshold"] = 0
    run.config["mass_shift"] = 10
    rng = run.rng
    for b in range(run.crossings):
        equal = b % 2 == 0
        et = int(rng.integers(1, 8192))
        for p in range(inputs):
            phis = rng.permutation(18)
            rings = (13, 12, 11) if b % 4 < 2 else (13, 12, 11, 10, 9, 0)
            run.frame(p, b).jets = [Jet(ring, int(phis[index]), et if equal else int(rng.integers(1, 8192)),
                                        index % 2, 16 + 32 * p) for index, ring in enumerate(rings)]
    probes = []
    top = 14 * inputs - 1
    for rank in range(4):
        for threshold in (12, 13, 26, 54, 96, top - 1):
            probes.append((4 + rank, threshold))
        for step in range(1, inputs):
            probes.append((12 + rank, 32 * step))
    probes += [(24, 0), (24, 13), (25, 1), (25, 14), (26, 13), (30, 0), (31, 100)]
    run.trees = [probe_tree(feature, threshold, weight(index % 20)) for index, (feature, threshold)
                 in enumerate(probes)][:run.max_trees]
    run.tree_count = len(run.trees)
    if len(probes) > run.max_trees:
        run.notes.append(f"{len(probes) - run.max_trees} eta and tie probes left out for lack of trees")
    run.checks.append(check_scores())
    run.checks.append(expect_bad(run, {}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_runs_on_latest_input(dut):
    """Runs of 6, 8 and 14 beats on the latest input at the minimum alignment delay."""
    inputs = len(dut.in_valid)
    latest = inputs - 1
    offsets = [int(value) for value in np.random.default_rng(1003).integers(1, 41, inputs)]
    offsets[latest] = 0
    run = scenario(dut, "runs_on_latest_input", seed=1003, crossings=44, skew=offsets, orbit=24)
    run.random_config()
    run.random_trees()
    run.run_length(latest, 10, 6)
    run.run_length(latest, 20, 8)
    run.merge_next(latest, 30)
    run.finalize()
    bit = 1 << latest
    counts = [(read(FRAMING_COUNT + 4 * latest, label="framing count"), 0, 3),
              (read(FRAMING_STICKY, label="framing sticky"), 0, bit)]
    run.at(run.start(40), *[op for op, _, _ in counts])
    run.checks.append(expect_bad(run, {10: bit, 20: bit, 30: bit, 31: bit}))
    run.checks.append(expect_responses(counts))
    run.checks.append(check_latency(minimum=36))
    await run_scenario(dut, run)


@cocotb.test()
async def test_reset_at_each_beat(dut):
    """Reset released at each beat of a frame and in the gap after it, with no framing error counted."""
    run = scenario(dut, "reset_at_each_beat", seed=1004, crossings=96, skew=0, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    inputs = run.num_inputs
    reads = []
    length = 3
    for position in range(8):
        b = 8 + 10 * position
        live = run.header_cycle(0, b) + position
        release = live - SYNC_CYCLES
        run.reset(release - length, length)
        ops = [(read(FRAMING_COUNT + 4 * p, label=f"after reset {position}"), 0, 0) for p in range(inputs)]
        ops.append((read(FRAMING_STICKY, label=f"after reset {position}"), 0, 0))
        run.at(run.start(b + 6), *[op for op, _, _ in ops])
        reads += ops
    run.checks.append(expect_responses(reads))
    await run_scenario(dut, run)


@cocotb.test()
async def test_last_rows_fast_features(dut):
    """Back-to-back random crossings with row 13 of every engine split on features that change every crossing."""
    run = scenario(dut, "last_rows_fast_features", seed=1005, crossings=200, skew=40, orbit=200, junk=True)
    run.random_config()
    count = min(56, run.max_trees)
    run.random_trees(count)
    samples = run.samples()
    rng = run.rng
    fast = (0, 12, 8, 20, 1, 13, 21, 27)
    for tree in range(13, count, 14):
        nodes = []
        for word in range(15):
            feature = fast[int(rng.integers(0, len(fast)))]
            nodes.append((feature, int(np.quantile(samples[:, feature], rng.uniform(0.3, 0.7)))))
        run.trees[tree] = Tree(nodes, [int(value) for value in rng.integers(-3000, 3001, 16)])

    def varied(board):
        """The last rows take many leaves, and change leaf between most neighbouring crossings."""
        errors = []
        for tree in range(13, count, 14):
            leaves = []
            for row in samples:
                node = 0
                for level in range(4):
                    feature, threshold = run.trees[tree].nodes[(1 << level) - 1 + node]
                    node = 2 * node + int(row[feature] > threshold)
                leaves.append(node)
            changes = sum(a != b for a, b in zip(leaves, leaves[1:]))
            board.notes.append(f"tree {tree}: {len(set(leaves))} leaves reached, {changes} changes between "
                               f"neighbouring crossings")
            if changes < len(leaves) // 2:
                errors.append(f"stimulus: tree {tree} changes leaf on only {changes} of {len(leaves) - 1} crossings")
        return errors

    run.checks.append(varied)
    run.checks.append(check_scores())
    run.checks.append(check_latency(minimum=190))
    await run_scenario(dut, run)


@cocotb.test()
async def test_table_after_enable(dut):
    """Table writes after ENABLE is written, before and in the cycle of the apply, read back once idle."""
    run = scenario(dut, "table_after_enable", seed=1006, crossings=60, skew=20, orbit=16)
    run.random_config()
    run.random_trees()
    run.config["enable"] = 0
    run.finalize()
    new_leaf = 0x1357
    table = []

    def group(cycle, *entries):
        run.at(cycle, *[op for op, _, _ in entries])
        table.extend(entries)

    group(run.start(4),
          (write(tree_address(0, 16), new_leaf, label="idle"), 0, None),
          (write(ENABLE, 1, label="enable"), 0, None),
          (write(tree_address(0, 17), 0x0BAD, label="after enable"), 1, None),
          (write(tree_address(1, 0), 0x1F0BAD, label="after enable"), 1, None))
    group(run.start(16) - 1, (write(tree_address(0, 18), 0x0BAD, label="apply cycle"), 1, None),
          (write(tree_address(0, 19), 0x0BAD, label="after apply"), 1, None))
    group(run.start(18), (write(ENABLE, 0, label="disable"), 0, None))
    group(run.start(48) + 2,
          (read(tree_address(0, 16), label="read back"), 0, new_leaf),
          (read(tree_address(0, 17), label="read back"), 0, run.trees[0].leaves[1] & 0xFFFF),
          (read(tree_address(0, 18), label="read back"), 0, run.trees[0].leaves[2] & 0xFFFF),
          (read(tree_address(0, 19), label="read back"), 0, run.trees[0].leaves[3] & 0xFFFF),
          (read(tree_address(1, 0), label="read back"), 0,
           (run.trees[1].nodes[0][0] << 16) | run.trees[1].nodes[0][1]))
    run.trees[0] = Tree(run.trees[0].nodes, [new_leaf] + run.trees[0].leaves[1:])
    run.checks.append(expect_responses(table))
    run.checks.append(expect_beats({b: {"DISABLED": int(not 16 <= b < 32)} for b in range(run.crossings)}))
    run.checks.append(check_scores(range(16, 32)))
    await run_scenario(dut, run)


@cocotb.test()
async def test_window_limits(dut):
    """Headers at s(b) - 50 and s(b) - 2, and one cycle past each."""
    inputs = len(dut.in_valid)
    latest = 0
    earliest = inputs - 1
    offsets = [int(value) for value in np.random.default_rng(1007).integers(1, SKEW_MAX, inputs)]
    offsets[latest] = 0
    offsets[earliest] = SKEW_MAX
    run = scenario(dut, "window_limits", seed=1007, crossings=40, skew=offsets, arrival=60, orbit=24)
    run.random_config()
    run.random_trees()
    run.shift(latest, 10, 1)
    run.shift(earliest, 20, -1)
    run.finalize()

    # The early header of crossing 20 lands on the check of crossing 16 and is cleared by it
    bad = {10: 1 << latest, 16: 1 << earliest, 20: 1 << earliest}
    counts = [(read(ALIGN_COUNT + 4 * latest, label="align count"), 0, 1),
              (read(ALIGN_COUNT + 4 * earliest, label="align count"), 0, 2)]
    run.at(run.start(32), *[op for op, _, _ in counts])
    run.checks.append(expect_bad(run, bad))
    run.checks.append(expect_responses(counts))
    run.checks.append(check_latency(minimum=30))
    await run_scenario(dut, run)
