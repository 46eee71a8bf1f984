# =============================================================================
# test_engine.py : tree engines against the reference walk
# =============================================================================
import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import bdt_engine_reference as ref

LEVELS = 4
FEATURES = 32
FEATURE_BITS = 16
COPY_BITS = FEATURES * FEATURE_BITS
CROSSING_CLOCKS = 14
COPY_HOLD = 14
SCORE_DELAY = 23
TABLE_LEAF = 4
NODE_BITS = 21
LEAF_BITS = 16
RESET_CYCLES = 4
DRAIN_CYCLES = 40
READ_SPACING = 3
REPORT_LIMIT = 20

# Fields of table_req_t from the least significant bit up
REQ_DATA = 0
REQ_INDEX = 21
REQ_ROW = 25
REQ_TABLE_SEL = 29
REQ_ENGINE = 32
REQ_READ = 35
REQ_WRITE = 36


def pack_req(write, read, engine, table_sel, row, index, data=0):
    return (
        int(write) << REQ_WRITE
        | int(read) << REQ_READ
        | engine << REQ_ENGINE
        | table_sel << REQ_TABLE_SEL
        | row << REQ_ROW
        | index << REQ_INDEX
        | (data & ((1 << NODE_BITS) - 1)) << REQ_DATA
    )


def pack_vector(vector):
    value = 0
    for index, feature in enumerate(vector):
        value |= int(feature) << (FEATURE_BITS * index)
    return value


# -----------------------------------------------------------------------------
# Random tables and vectors
# -----------------------------------------------------------------------------
NARROW = 8
SPECIAL = (0, 1, 0x7FFF, 0x8000, 0xFFFE, 0xFFFF)


def random_value(rng, mode):
    if mode == 0:
        return int(rng.integers(0, NARROW))
    if mode == 1:
        return int(rng.choice(SPECIAL))
    return int(rng.integers(0, 1 << FEATURE_BITS))


def random_tree(rng, leaf=None):
    feature = rng.integers(0, FEATURES, ref.NODES)
    threshold = [random_value(rng, int(rng.choice(3, p=[0.4, 0.2, 0.4]))) for _ in range(ref.NODES)]
    if leaf is None:
        leaf = rng.integers(-(1 << 15), 1 << 15, ref.LEAVES)
    else:
        leaf = [leaf] * ref.LEAVES
    return ref.Tree(feature, threshold, leaf)


def random_tables(rng, engines, leaf=None):
    return [[random_tree(rng, leaf) for _ in range(ref.ROWS)] for _ in range(engines)]


def random_vector(rng):
    # Narrow values meet the narrow thresholds often, so equality is taken
    mode = rng.choice(3, FEATURES, p=[0.45, 0.15, 0.4])
    return [random_value(rng, int(m)) for m in mode]


# -----------------------------------------------------------------------------
# Stimulus plan
# -----------------------------------------------------------------------------
class Plan:
    """Per-cycle inputs and the outputs expected of them."""

    def __init__(self, engines, rng):
        self.engines = engines
        self.rng = rng
        self.cycle = RESET_CYCLES + 2
        self.requests = {}
        self.tree_count = {}
        self.valid = set()
        self.copies = {}
        self.reads = []
        self.crossings = []
        self.garbage = [pack_vector(rng.integers(0, 1 << FEATURE_BITS, FEATURES)) for _ in range(7)]

    def idle(self, cycles):
        self.cycle += cycles

    def write_tables(self, tables, engines=None):
        for engine in engines if engines is not None else range(self.engines):
            for row, tree in enumerate(tables[engine]):
                for level in range(LEVELS):
                    for j in range(1 << level):
                        feature, threshold = tree.node(level, j)
                        data = feature << 16 | threshold
                        self.requests[self.cycle] = pack_req(1, 0, engine, level, row, j, data)
                        self.cycle += 1
                for leaf in range(ref.LEAVES):
                    data = tree.leaf[leaf] & ((1 << LEAF_BITS) - 1)
                    self.requests[self.cycle] = pack_req(1, 0, engine, TABLE_LEAF, row, leaf, data)
                    self.cycle += 1
        self.cycle += 2

    def read_tables(self, tables):
        for engine in range(self.engines):
            for row, tree in enumerate(tables[engine]):
                for level in range(LEVELS):
                    for j in range(1 << level):
                        feature, threshold = tree.node(level, j)
                        self.read(engine, level, row, j, feature << 16 | threshold, NODE_BITS)
                for leaf in range(ref.LEAVES):
                    self.read(engine, TABLE_LEAF, row, leaf, tree.leaf[leaf] & 0xFFFF, LEAF_BITS)
        self.cycle += 2

    def read(self, engine, table_sel, row, index, expected, bits):
        self.requests[self.cycle] = pack_req(0, 1, engine, table_sel, row, index)
        self.reads.append((self.cycle + 1, engine, table_sel, row, index, expected, bits))
        self.cycle += READ_SPACING

    def run_crossings(self, tables, tree_count, count, gaps=None):
        """count crossings, back to back unless gaps gives extra cycles before each."""
        first = self.cycle
        for b in range(count):
            if gaps is not None:
                self.cycle += int(gaps[b])
            start = self.cycle
            vector = random_vector(self.rng)
            packed = pack_vector(vector)
            self.valid.add(start)
            for level in range(LEVELS):
                for cycle in range(start + 2 * level + 1, start + 2 * level + 1 + COPY_HOLD):
                    self.copies[(cycle, level)] = packed
            expected = [ref.engine_sum(tables[e], e, tree_count, vector) for e in range(self.engines)]
            self.crossings.append((start, tree_count, vector, expected))
            self.cycle += CROSSING_CLOCKS
        for cycle in range(first, self.cycle + DRAIN_CYCLES):
            self.tree_count[cycle] = tree_count
        self.cycle += DRAIN_CYCLES

    def copy_word(self, cycle):
        value = 0
        for level in range(LEVELS):
            word = self.copies.get((cycle, level))
            if word is None:
                word = self.garbage[(cycle + 3 * level) % len(self.garbage)]
            value |= word << (COPY_BITS * level)
        return value


# -----------------------------------------------------------------------------
# Driver and checks
# -----------------------------------------------------------------------------
async def execute(dut, plan):
    engines = plan.engines
    end = plan.cycle + SCORE_DELAY + 4
    pulses = []
    read_data = {}
    read_cycles = {read[0] for read in plan.reads}
    current_count = 0

    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.feature_valid.value = 0
    dut.feature_copy.value = 0
    dut.tree_count.value = 0
    dut.table_req.value = 0
    for cycle in range(end):
        await FallingEdge(dut.clk)
        if cycle >= RESET_CYCLES:
            dut.rst_n.value = 1

        # outputs of this cycle
        if cycle > RESET_CYCLES:
            valid = dut.score_valid.value
            if not valid.is_resolvable:
                pulses.append((cycle, None, None))
            elif int(valid):
                sums = dut.score_sum.value
                values = None
                if sums.is_resolvable:
                    word = int(sums)
                    values = [ref.to_signed(word >> (ref.ENGINE_SUM_BITS * e), ref.ENGINE_SUM_BITS)
                              for e in range(engines)]
                pulses.append((cycle, int(valid), values))
            if cycle in read_cycles:
                rdata = dut.table_rdata.value
                read_data[cycle] = int(rdata) if rdata.is_resolvable else None

        # inputs of this cycle
        dut.feature_valid.value = int(cycle in plan.valid)
        dut.feature_copy.value = plan.copy_word(cycle)
        count = plan.tree_count.get(cycle, current_count)
        if count != current_count:
            dut.tree_count.value = count
            current_count = count
        dut.table_req.value = plan.requests.get(cycle, 0)

    return pulses, read_data


def check(dut, plan, pulses, read_data):
    engines = plan.engines
    all_engines = (1 << engines) - 1
    failures = []

    # score pulses and sums
    expected = {start + SCORE_DELAY: (start, count, vector, sums) for start, count, vector, sums in plan.crossings}
    seen = set()
    for cycle, valid, values in pulses:
        if cycle not in expected:
            failures.append(f"cycle {cycle}: score_valid {valid} with no crossing due")
            continue
        seen.add(cycle)
        start, count, vector, sums = expected[cycle]
        if valid != all_engines:
            failures.append(f"crossing X={start}: score_valid {valid}, expected {all_engines:#x}")
        for engine in range(engines):
            got = None if values is None else values[engine]
            if got != sums[engine]:
                failures.append(f"crossing X={start} engine {engine} TREE_COUNT {count}: sum {got}, "
                                f"expected {sums[engine]}, vector {vector}")
    for cycle in sorted(set(expected) - seen):
        failures.append(f"crossing X={expected[cycle][0]}: no score_valid at X + {SCORE_DELAY}")

    # table read-back
    for cycle, engine, table_sel, row, index, value, bits in plan.reads:
        word = read_data.get(cycle)
        got = None if word is None else (word >> (NODE_BITS * engine)) & ((1 << bits) - 1)
        if got != value:
            failures.append(f"read engine {engine} table {table_sel} row {row} index {index}: "
                            f"{got if got is None else hex(got)}, expected {value:#x}")

    dut._log.info("%d crossings, %d score pulses, %d table reads", len(plan.crossings), len(pulses), len(plan.reads))
    for failure in failures[:REPORT_LIMIT]:
        dut._log.error(failure)
    assert not failures, f"{len(failures)} failures"


def engine_count(dut):
    return len(dut.score_valid)


def make_rng():
    return np.random.default_rng(int(cocotb.RANDOM_SEED))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def table_read_back(dut):
    """Every node and leaf of every engine read back after two write passes."""
    engines = engine_count(dut)
    rng = make_rng()
    plan = Plan(engines, rng)
    plan.write_tables(random_tables(rng, engines))
    tables = random_tables(rng, engines)
    plan.write_tables(tables)
    plan.read_tables(tables)
    check(dut, plan, *await execute(dut, plan))


@cocotb.test()
async def tree_counts(dut):
    """TREE_COUNT 0, 1, row and engine edges, 14 x E and random values."""
    engines = engine_count(dut)
    rng = make_rng()
    plan = Plan(engines, rng)
    tables = random_tables(rng, engines)
    plan.write_tables(tables)
    limit = ref.ROWS * engines
    counts = [0, 1, 13, 14, 15, 27, 28, 29, limit - 1, limit] + [int(x) for x in rng.integers(0, limit + 1, 4)]
    for count in dict.fromkeys(c for c in counts if c <= limit):
        plan.run_crossings(tables, count, 8)
    check(dut, plan, *await execute(dut, plan))


@cocotb.test()
async def back_to_back_stream(dut):
    """A long back-to-back stream, gapped crossings, and a table rewrite in between."""
    engines = engine_count(dut)
    rng = make_rng()
    plan = Plan(engines, rng)
    limit = ref.ROWS * engines
    tables = random_tables(rng, engines)
    plan.write_tables(tables)
    plan.run_crossings(tables, limit, 120)
    plan.run_crossings(tables, limit, 20, gaps=rng.integers(1, 30, 20))

    # Rewrite one engine only while idle; the others keep their trees
    changed = int(rng.integers(0, engines))
    tables[changed] = [random_tree(rng) for _ in range(ref.ROWS)]
    plan.write_tables(tables, engines=[changed])
    plan.run_crossings(tables, int(rng.integers(1, limit + 1)), 40)
    check(dut, plan, *await execute(dut, plan))


@cocotb.test()
async def extreme_leaves(dut):
    """Every leaf at -32768, then at 32767, over all 14 rows."""
    engines = engine_count(dut)
    rng = make_rng()
    plan = Plan(engines, rng)
    limit = ref.ROWS * engines
    for leaf in (-(1 << 15), (1 << 15) - 1):
        tables = random_tables(rng, engines, leaf=leaf)
        plan.write_tables(tables)
        plan.run_crossings(tables, limit, 6)
    check(dut, plan, *await execute(dut, plan))
