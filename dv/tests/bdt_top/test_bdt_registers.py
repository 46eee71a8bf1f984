# =============================================================================
# test_bdt_registers.py : register access rules and TREE_COUNT
# =============================================================================
import cocotb

from common import beat_of, expect_bad, expect_final, scenario
from pjt_bdt_tb import run_scenario
from pjt_bdt_tb.stimulus import (ALIGN_COUNT, ALIGN_DELAY, ALIGN_STICKY, APPLY_HOLD, BIAS, BLOCK_ID, BLOCK_VERSION,
                                 CONTROL, COUNTER_CLEAR, CROSSING_COUNT, DECISION_COUNT, EMPTY_COUNT, ENABLE,
                                 ETA_OFFSET, FRAMING_COUNT, FRAMING_STICKY, HT_THRESHOLD, ID, INPUT_MASK, MASS_SHIFT,
                                 ORBIT_ERROR_COUNT, RESYNC, ROWS, SIZE, STATUS, THRESHOLD, TREE, TREE_COUNT,
                                 UPSTREAM_COUNT, UPSTREAM_STICKY, VERSION, Tree, read, tree_address, write)

TABLE_IDLE = 1 << 3


def expect_responses(table):
    """(op, PSLVERR, read data or None) checked against the spec's access rules."""

    def check(board):
        errors = []
        for op, slverr, data in table:
            access = op.access
            if access is None or access.ready_cycle is None:
                errors.append(f"{op}: did not complete")
                continue
            if access.pslverr != slverr:
                errors.append(f"{op}: PSLVERR {access.pslverr}, expected {slverr}")
            if data is not None and access.prdata != data:
                errors.append(f"{op}: read {access.prdata:#010x}, expected {data:#010x}")
        return errors

    return check


def random_value(rng, bits=32):
    return int(rng.integers(0, 1 << bits))


@cocotb.test()
async def test_register_readback(dut):
    run = scenario(dut, "register_readback", seed=501, crossings=16, skew=10, orbit=24)
    run.random_config()
    run.random_trees()
    rng = run.rng
    inputs, engines = run.num_inputs, run.num_engines
    table = [(read(ID), 0, BLOCK_ID), (read(VERSION), 0, BLOCK_VERSION),
             (read(SIZE), 0, inputs | (engines << 8) | (ROWS * engines) << 16),
             (read(ID + 1), 0, BLOCK_ID), (read(VERSION + 3), 0, BLOCK_VERSION)]

    # Every writable register with junk above its fields and random strobes
    writable = [CONTROL, ALIGN_DELAY, INPUT_MASK, HT_THRESHOLD, MASS_SHIFT, ENABLE, BIAS] + \
        [THRESHOLD + 4 * k for k in range(4)]
    ops = []
    for offset in writable:
        data = random_value(rng)
        if offset == CONTROL:
            data = (data & ~(RESYNC | COUNTER_CLEAR)) | APPLY_HOLD
        ops += [write(offset, data, strb=int(rng.integers(1, 16)), label="junk"), read(offset, label="junk"),
                write(offset, random_value(rng), strb=0, label="no lanes"), read(offset, label="no lanes")]
    for p in range(inputs):
        ops += [write(ETA_OFFSET + 4 * p, int(rng.integers(0, 115)), label="eta offset"),
                read(ETA_OFFSET + 4 * p, label="eta offset")]
    ops += [write(TREE_COUNT, int(rng.integers(0, ROWS * engines + 1)), label="tree count"),
            read(TREE_COUNT, label="tree count")]
    ops += [write(CONTROL, 0, label="hold off"), read(STATUS, label="status")]

    # Sticky flags written 1 while clear, and the tree table with junk in unused bits
    ops += [write(offset, 0xFFFFFFFF, label="w1c") for offset in (FRAMING_STICKY, ALIGN_STICKY, UPSTREAM_STICKY)]
    run.table_junk = True
    table_ops = run.table_writes(run.trees[:2] + run.trees[-1:], first=0)
    ops += table_ops
    ops += [read(tree_address(tree, word), label="table read") for tree in (0, 2) for word in (0, 7, 14, 16, 31)]
    setup = [op for op, _, _ in table] + ops
    run.finalize(setup=setup + run.program())
    run.checks.append(expect_responses(table))
    run.checks.append(expect_bad(run, {}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_refused_accesses(dut):
    run = scenario(dut, "refused_accesses", seed=502, crossings=16, skew=10, orbit=24)
    run.random_config()
    run.random_trees()
    inputs, engines = run.num_inputs, run.num_engines
    unmapped = [0x000C, 0x0034, 0x003C, 0x0050, 0x005C, 0x008C, 0x009C, 0x00AC, 0x00C0, 0x00FC, 0x0160,
                0x01FC, 0x1000, 0x3FFC, tree_address(0, 15), TREE + 0x80 * ROWS, TREE + 0x80 * 15 + 4,
                0x8000, 0xC000, 0xFFFC]
    if inputs < 8:
        unmapped += [ETA_OFFSET + 4 * inputs, FRAMING_COUNT + 4 * inputs, ALIGN_COUNT + 4 * inputs,
                     UPSTREAM_COUNT + 4 * inputs]
    if engines < 8:
        unmapped += [tree_address(ROWS * engines, 0), tree_address(ROWS * engines, 16)]
    table = []
    for addr in unmapped:
        table += [(read(addr, label="unmapped"), 1, 0), (write(addr, 0xFFFFFFFF, label="unmapped"), 1, None)]
    for addr in (ID, VERSION, SIZE, STATUS, CROSSING_COUNT, FRAMING_COUNT):
        table.append((write(addr, 0x5A5A5A5A, label="read-only"), 1, None))
    table += [(write(TREE_COUNT, ROWS * engines + 1, label="count"), 1, None),
              (write(TREE_COUNT, 127, label="count"), 1, None),
              (write(ETA_OFFSET, 115, label="offset"), 1, None),
              (write(ETA_OFFSET + 4 * (inputs - 1), 127, label="offset"), 1, None),
              (write(TREE_COUNT, ROWS * engines, label="count"), 0, None),
              (read(TREE_COUNT, label="count"), 0, ROWS * engines),
              (write(ETA_OFFSET, 114, label="offset"), 0, None),
              (read(ETA_OFFSET, label="offset"), 0, 114)]
    for addr in (ID, VERSION, SIZE):
        table.append((read(addr, label="after writes"), 0, None))
    run.finalize(setup=[op for op, _, _ in table] + run.program())
    run.checks.append(expect_responses(table))
    await run_scenario(dut, run)


@cocotb.test()
async def test_table_idle_rule(dut):
    run = scenario(dut, "table_idle_rule", seed=503, crossings=100, skew=20, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    last = run.max_trees - 1
    rng = run.rng
    table = []

    # Enabled ensemble: table and TREE_COUNT are refused, TREE_COUNT reads
    group = [(write(tree_address(0, 0), 0x1234, label="enabled"), 1, None),
             (read(tree_address(last, 16), label="enabled"), 1, 0),
             (write(TREE_COUNT, 1, label="enabled"), 1, None),
             (read(TREE_COUNT, label="enabled"), 0, run.max_trees),
             (write(ENABLE, 0, label="disable"), 0, None),
             (write(tree_address(1, 3), 0x5678, label="shadow clear"), 1, None),
             (read(STATUS, label="shadow clear"), 0, None)]
    run.at(run.start(3), *[op for op, _, _ in group])
    table += group

    # The apply of crossing 24 clears one bank, and the one of crossing 48 the other
    group = [(read(STATUS, label="one bank"), 0, None),
             (write(tree_address(2, 5), 0x9ABC, label="one bank"), 1, None)]
    run.at(run.start(26), *[op for op, _, _ in group])
    table += group

    # Idle is taken before the apply in the first access cycle of an access
    refused = write(tree_address(3, 20), 0x00FF, label="apply cycle")
    accepted = write(tree_address(3, 21), 0x0F0F, label="after apply")
    run.at(run.start(48) - 1, refused, accepted)
    table += [(refused, 1, None), (accepted, 0, None)]

    # Idle: new table and TREE_COUNT, then ENABLE, after which the table is refused again
    trees = run.trees[:]
    for index in range(3):
        trees[index] = Tree(trees[index].nodes, [int(value) for value in rng.integers(-900, 900, 16)])
    group = [(read(STATUS, label="idle"), 0, None)]
    group += [(op, 0, None) for op in run.table_writes(trees[:3])]
    group += [(write(TREE_COUNT, run.max_trees - 1, label="idle"), 0, None),
              (read(tree_address(2, 16), label="idle"), 0, trees[2].leaves[0] & 0xFFFF),
              (write(ENABLE, 1, label="enable"), 0, None),
              (write(tree_address(0, 16), 0x0001, label="after enable"), 1, None),
              (write(TREE_COUNT, 2, label="after enable"), 1, None)]
    run.at(run.start(50), *[op for op, _, _ in group])
    table += group

    def status_bits(board):
        errors = []
        for label, idle in (("shadow clear", 0), ("one bank", 0), ("idle", 1)):
            op = next(op for op, _, _ in table if op.label == label and not op.write and op.addr == STATUS)
            if op.access is not None and op.access.prdata is not None and bool(op.access.prdata & TABLE_IDLE) != idle:
                errors.append(f"STATUS {op.access.prdata:#x} at '{label}': TABLE_IDLE expected {idle}")
        return errors

    run.checks.append(expect_responses(table))
    run.checks.append(status_bits)
    run.checks.append(expect_bad(run, {}))
    await run_scenario(dut, run)


async def tree_count_run(dut, name, seed, count):
    run = scenario(dut, name, seed=seed, crossings=30, skew=24, orbit=24)
    run.random_config()
    run.random_trees()
    run.tree_count = run.max_trees if count is None else count

    def bias_only(board):
        if run.tree_count:
            return []
        errors = []
        for b in range(run.crossings):
            found = beat_of(board, b)
            if found and found[1]["SCORE"] != run.config["bias"]:
                errors.append(f"crossing {b}: SCORE {found[1]['SCORE']} with no tree, BIAS {run.config['bias']}")
        return errors[:8]

    run.checks.append(bias_only)
    run.checks.append(expect_bad(run, {}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_tree_count_zero(dut):
    await tree_count_run(dut, "tree_count_zero", 504, 0)


@cocotb.test()
async def test_tree_count_one(dut):
    await tree_count_run(dut, "tree_count_one", 505, 1)


@cocotb.test()
async def test_tree_count_full(dut):
    await tree_count_run(dut, "tree_count_full", 506, None)


@cocotb.test()
async def test_read_only_counters(dut):
    run = scenario(dut, "read_only_counters", seed=507, crossings=40, skew=16, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()
    inputs = run.num_inputs

    # Every counter written with ones and zeros while it counts
    counters = [CROSSING_COUNT, EMPTY_COUNT, ORBIT_ERROR_COUNT] + [DECISION_COUNT + 4 * k for k in range(4)]
    counters += [base + 4 * p for base in (FRAMING_COUNT, ALIGN_COUNT, UPSTREAM_COUNT) for p in range(inputs)]
    table = []
    for addr in counters:
        table += [(write(addr, 0xFFFFFFFF, label="read-only"), 1, None),
                  (write(addr, 0, strb=0x3, label="read-only"), 1, None)]
    run.at(run.start(20), *[op for op, _, _ in table])

    run.checks.append(expect_responses(table))
    run.checks.append(expect_bad(run, {}))
    await run_scenario(dut, run)


@cocotb.test()
async def test_orbit_error_count(dut):
    run = scenario(dut, "orbit_error_count", seed=508, crossings=40, skew=16, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()

    # Off phase, then bunch counter 14, then bunch counter 2 after the clear
    run.extra_markers += [run.marker_cycle(8) + 5, run.marker_cycle(14), run.marker_cycle(26)]
    first = read(ORBIT_ERROR_COUNT, label="one error")
    second = read(ORBIT_ERROR_COUNT, label="two errors")
    cleared = read(ORBIT_ERROR_COUNT, label="cleared")
    run.at(run.marker_cycle(8) + 12, first)
    run.at(run.marker_cycle(14) + 8, second)
    run.at(run.marker_cycle(14) + 40, write(CONTROL, COUNTER_CLEAR, label="counter clear"), cleared)
    table = [(first, 0, 1), (second, 0, 2), (cleared, 0, 0)]

    run.checks.append(expect_responses(table))
    run.checks.append(expect_bad(run, {}))
    run.checks.append(expect_final({ORBIT_ERROR_COUNT: 1}))
    await run_scenario(dut, run)
