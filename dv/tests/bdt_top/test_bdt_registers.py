# =============================================================================
# test_bdt_registers.py : register access rules and TREE_COUNT
# =============================================================================
import cocotb

from common import beat_of, expect_bad, expect_final, scenario, start_pins
from pjt_apb_pins import read_with_changing_pwdata
from pjt_bdt_tb import run_scenario, sizes
from pjt_bdt_tb.agents import cycle_watchdog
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


# -----------------------------------------------------------------------------
# Wait states of every register kind
# -----------------------------------------------------------------------------
TABLE_READ_WAITS = 3


def expect_waits(table):
    """(op, wait states, PSLVERR) of planned accesses."""

    def check(board):
        errors = []
        for op, waits, slverr in table:
            access = op.access
            if access is None or access.ready_cycle is None:
                errors.append(f"{op}: did not complete")
                continue
            want = access.setup_cycle + 1 + waits
            if access.ready_cycle != want:
                errors.append(f"{op}: apb_pready high in cycle {access.ready_cycle}, expected {want} "
                              f"({waits} wait states)")
            if access.pslverr != slverr:
                errors.append(f"{op}: PSLVERR {access.pslverr}, expected {slverr}")
        return errors

    return check


@cocotb.test()
async def test_wait_states_every_kind(dut):
    run = scenario(dut, "wait_states_every_kind", seed=509, crossings=12, skew=10, orbit=24)
    run.random_config()
    run.random_trees()
    inputs, engines = run.num_inputs, run.num_engines
    last_tree = run.max_trees - 1

    # Idle table: one wait state everywhere except for table reads
    idle = [(read(offset, label="read"), 1, 0) for offset in
            (ID, VERSION + 1, SIZE, CONTROL, ALIGN_DELAY, STATUS, TREE_COUNT, INPUT_MASK, ENABLE, THRESHOLD + 12,
             ETA_OFFSET + 4 * (inputs - 1), FRAMING_STICKY, CROSSING_COUNT, ORBIT_ERROR_COUNT,
             DECISION_COUNT + 12, UPSTREAM_COUNT + 4 * (inputs - 1))]
    idle += [(write(offset, value, label="write"), 1, 0) for offset, value in
             ((CONTROL, 0), (ALIGN_DELAY, run.delay), (TREE_COUNT, 0), (INPUT_MASK, 0), (HT_THRESHOLD, 0),
              (BIAS, 0), (THRESHOLD, 0), (ETA_OFFSET, 0), (ALIGN_STICKY, 0xFF),
              (tree_address(0, 0), 0x12345), (tree_address(last_tree, 31), 0xFEDC))]
    idle += [(read(tree_address(tree, word), label="table read"), TABLE_READ_WAITS, 0)
             for tree, word in ((0, 0), (last_tree, 31), (last_tree, 14))]
    idle += [(read(addr, label="unmapped"), 1, 1) for addr in (0x000C, tree_address(0, 15), 0xFFFC)]
    idle += [(write(addr, 0xFFFFFFFF, label="unmapped"), 1, 1) for addr in (0x000C, tree_address(0, 15), 0xFFFC)]
    idle += [(write(addr, 0xFFFFFFFF, label="read-only"), 1, 1) for addr in (ID, STATUS, CROSSING_COUNT)]
    idle += [(write(TREE_COUNT, ROWS * engines + 1, label="count above range"), 1, 1),
             (write(ETA_OFFSET, 115, label="offset above range"), 1, 1)]
    run.finalize(setup=[op for op, _, _ in idle] + run.program())

    # Enabled ensemble: refused table accesses keep their wait states
    enabled = [(read(tree_address(0, 16), label="refused table read"), TABLE_READ_WAITS, 1),
               (write(tree_address(0, 16), 0x1, label="refused table write"), 1, 1),
               (write(TREE_COUNT, 1, label="refused count write"), 1, 1),
               (read(TREE_COUNT, label="count read"), 1, 0),
               (read(STATUS, label="status read"), 1, 0),
               (write(CONTROL, 0, label="control write"), 1, 0),
               (read(tree_address(last_tree, 3), label="refused table read"), TABLE_READ_WAITS, 1)]
    run.at(run.start(3), *[op for op, _, _ in enabled])
    run.checks.append(expect_waits(idle + enabled))
    run.checks.append(expect_responses([(op, slverr, 0) for op, _, slverr in enabled if not op.write and slverr]))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Byte strobes of every writable kind
# -----------------------------------------------------------------------------
def lanes(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)


def strobe_sequence(addr, bits, writes, label, limit=None):
    """Writes with their strobes, each read back, with the values the merge rule gives."""
    table = []
    value = 0
    for data, strb in writes:
        merged = ((value & ~lanes(strb)) | (data & lanes(strb))) & bits
        refused = limit is not None and merged > limit
        if not refused:
            value = merged
        table.append((write(addr, data, strb=strb, label=f"{label} {data:#x} strobe {strb:#x}"), int(refused), None))
        table.append((read(addr, label=f"{label} after {data:#x} strobe {strb:#x}"), 0, value))
    return table


@cocotb.test()
async def test_byte_strobes_every_kind(dut):
    run = scenario(dut, "byte_strobes_every_kind", seed=510, crossings=30, skew=10, orbit=24)
    run.random_config()
    run.random_trees()
    inputs, engines = run.num_inputs, run.num_engines
    rows = ROWS * engines

    # Idle table, before the program: every writable kind, each sequence from a full write
    table = strobe_sequence(CONTROL, APPLY_HOLD, [(APPLY_HOLD, 0xE), (APPLY_HOLD, 0x1), (0, 0xE), (0, 0x1)],
                            "CONTROL")
    table += strobe_sequence(TREE_COUNT, 0x7F, [(5, 0xF), (0x7F00, 0x2), (rows + 1, 0x0), (0xFFFFFF03, 0x1),
                                                (rows + 1, 0x1), (rows, 0xF)], "TREE_COUNT", limit=rows)
    table += strobe_sequence(ETA_OFFSET + 4 * (inputs - 1), 0x7F,
                             [(100, 0xF), (0x7300, 0x2), (0xFFFFFF73, 0x1), (0x72, 0x1)], "ETA_OFFSET", limit=114)
    table += strobe_sequence(THRESHOLD + 4, 0xFFFFFF, [(0x123456, 0xF), (0xFFFFFFFF, 0x2), (0xAB000000, 0x8),
                                                       (0x00780000, 0x4)], "THRESHOLD[1]")
    table += strobe_sequence(BIAS, 0x3FFFFF, [(0x3FFFFF, 0xF), (0, 0x4), (0x00C00000, 0xC), (0, 0x1)], "BIAS")
    table += strobe_sequence(HT_THRESHOLD, 0x1FFF, [(0x1FFF, 0xF), (0, 0x2), (0x1234, 0x2)], "HT_THRESHOLD")
    table += strobe_sequence(INPUT_MASK, (1 << inputs) - 1, [(0xFF, 0xF), (0, 0xE), (0, 0x1)], "INPUT_MASK")

    # The tree table ignores the strobes and is written whole
    for addr, data, strb, value in ((tree_address(1, 3), 0xFF1FBEEF, 0x0, 0x1FBEEF),
                                    (tree_address(1, 16), 0xFFFF1234, 0x2, 0x1234),
                                    (tree_address(rows - 1, 31), 0x8001, 0x1, 0x8001)):
        table += [(write(addr, data, strb=strb, label=f"table write strobe {strb:#x}"), 0, None),
                  (read(addr, label="table read after a strobed write"), 0, value)]
    run.finalize(setup=[op for op, _, _ in table] + run.program())

    # Sticky flags of every kind set, then cleared lane by lane
    last = inputs - 1
    run.silence(0, 3, 4)
    run.run_length(1, 4, 3)
    run.upstream_empty(last, 5)
    stickies = {ALIGN_STICKY: 1, FRAMING_STICKY: 1 << 1, UPSTREAM_STICKY: 1 << last}
    traffic = []
    for addr, bit in stickies.items():
        traffic += [(read(addr, label="sticky before clears"), 0, bit),
                    (write(addr, 0xFF, strb=0xE, label="clear without lane 0"), 0, None),
                    (read(addr, label="sticky after a clear without lane 0"), 0, bit),
                    (write(addr, 0xFFFFFF00, label="clear of zero in lane 0"), 0, None),
                    (read(addr, label="sticky after a clear of zero"), 0, bit),
                    (write(addr, 0xFF, strb=0x1, label="clear in lane 0"), 0, None),
                    (read(addr, label="sticky after a clear in lane 0"), 0, 0)]

    # Pulses without lane 0 do nothing, and COUNTER_CLEAR in lane 0 clears
    counter = ALIGN_COUNT
    traffic += [(write(CONTROL, COUNTER_CLEAR | RESYNC, strb=0xE, label="clear and resync without lane 0"), 0, None),
                (read(counter, label="count after pulses without lane 0"), 0, 1),
                (write(CONTROL, COUNTER_CLEAR, strb=0x0, label="clear without lanes"), 0, None),
                (read(counter, label="count after a clear without lanes"), 0, 1),
                (write(CONTROL, COUNTER_CLEAR, strb=0x1, label="clear in lane 0"), 0, None),
                (read(counter, label="count after a clear in lane 0"), 0, 0)]
    run.at(run.start(8), *[op for op, _, _ in traffic])
    if run.start(8) + 3 * len(traffic) > run.start(run.crossings - 2):
        raise RuntimeError("stimulus: the accesses in traffic run past the last crossing")

    run.checks.append(expect_responses(table + traffic))
    run.checks.append(expect_bad(run, {3: 1, 4: 1 << 1, 5: 1 << last}))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Meetings of every counter and sticky kind
# -----------------------------------------------------------------------------
def count_between(times, low, high):
    return sum(1 for time in times if low < time < high)


@cocotb.test()
async def test_counter_meetings(dut):
    run = scenario(dut, "counter_meetings", seed=511, crossings=44, skew=0, orbit=48)
    run.random_config()
    run.random_trees()
    run.finalize()
    start = run.start
    beat_delay = 4 + run.latency()

    # Five events of each kind, two crossings apart, with their record cycles
    kinds = {
        "alignment": (range(4, 14, 2), ALIGN_COUNT, ALIGN_STICKY, 1),
        "upstream-empty": (range(14, 24, 2), UPSTREAM_COUNT + 4, UPSTREAM_STICKY, 1 << 1),
        "framing": (range(24, 34, 2), FRAMING_COUNT + 4, FRAMING_STICKY, 1 << 1),
    }
    records = {}
    for b in kinds["alignment"][0]:
        run.silence(0, b, b + 1)
        records[("alignment", b)] = start(b) + 8
    for b in kinds["upstream-empty"][0]:
        run.upstream_empty(1, b)
        records[("upstream-empty", b)] = start(b) + 8
    for b in kinds["framing"][0]:
        run.run_length(1, b, 3)
        records[("framing", b)] = run.header_cycle(1, b) + 3 + 2
    markers = [run.marker_cycle(b) + 5 for b in (36, 38)]
    run.extra_markers += markers
    orbit_records = [marker + 2 for marker in markers]
    beats = [start(b) + beat_delay for b in range(run.crossings)]
    empty_beats = [start(b) + beat_delay for b in range(4, 34, 2)]

    clears = []
    w1c = {}

    def at(cycle, op):
        run.at(cycle, op)
        return op

    def counter_clear(act):
        clears.append(act)
        at(act - 3, write(CONTROL, COUNTER_CLEAR, label=f"counter clear acting in cycle {act}"))

    def sticky_clear(done, addr, bit):
        w1c.setdefault(addr, []).append(done)
        at(done - 2, write(addr, bit, label=f"sticky clear completing in cycle {done}"))

    def read_at(first, addr, label):
        return at(first - 1, read(addr, label=label))

    # Per kind: W1C in the set cycle and a cycle later, COUNTER_CLEAR in the record cycle, reads in both
    probes = []
    for kind, (crossings, counter, sticky, bit) in kinds.items():
        times = [records[(kind, b)] for b in crossings]
        sticky_clear(times[0], sticky, bit)
        probes.append(read_at(times[0] + 4, sticky, f"{kind} sticky after a clear in its set cycle"))
        sticky_clear(times[1] + 1, sticky, bit)
        probes.append(read_at(times[1] + 4, sticky, f"{kind} sticky after a clear a cycle later"))
        counter_clear(times[2])
        probes.append(read_at(times[2] + 3, counter, f"{kind} count after a clear in its record cycle"))
        probes.append(read_at(times[3], counter, f"{kind} count read in its record cycle"))
        probes.append(read_at(times[3] + 3, counter, f"{kind} count read after its record cycle"))
        sticky_clear(times[3] + 7, sticky, bit)
        probes.append(read_at(times[4], sticky, f"{kind} sticky read in its set cycle"))
        probes.append(read_at(times[4] + 3, sticky, f"{kind} sticky read after its set cycle"))

    # Orbit errors and decision beats
    counter_clear(orbit_records[0])
    probes.append(read_at(orbit_records[0] + 3, ORBIT_ERROR_COUNT, "orbit errors after a clear in the record cycle"))
    probes.append(read_at(orbit_records[1], ORBIT_ERROR_COUNT, "orbit errors read in the record cycle"))
    probes.append(read_at(orbit_records[1] + 3, ORBIT_ERROR_COUNT, "orbit errors read after the record cycle"))
    counter_clear(beats[38])
    for index, addr in enumerate((CROSSING_COUNT, EMPTY_COUNT, DECISION_COUNT, DECISION_COUNT + 12)):
        probes.append(read_at(beats[38] + 2 + 3 * index, addr, f"{addr:#06x} after a clear in the beat cycle"))
    probes.append(read_at(beats[40], CROSSING_COUNT, "CROSSING_COUNT read in the beat cycle"))
    probes.append(read_at(beats[40] + 3, CROSSING_COUNT, "CROSSING_COUNT read after the beat cycle"))
    ordered = sorted((op.cycle, op.label) for _, ops in run.timed for op in ops)
    close = [(earlier, later) for earlier, later in zip(ordered, ordered[1:]) if later[0] - earlier[0] < 3]
    if close:
        raise RuntimeError(f"stimulus: planned accesses overlap: {close}")

    # Values from the record cycles: a clear wins an increment in its cycle, a set wins a W1C in its cycle
    events = {ORBIT_ERROR_COUNT: orbit_records, CROSSING_COUNT: beats, EMPTY_COUNT: empty_beats}
    stickies = {}
    for kind, (crossings, counter, sticky, bit) in kinds.items():
        events[counter] = [records[(kind, b)] for b in crossings]
        stickies[sticky] = events[counter]

    def expected(op):
        first = op.cycle + 1
        if op.addr in stickies:
            done = max([cycle for cycle in w1c.get(op.addr, []) if cycle < first], default=-1)
            return int(any(done <= time < first for time in stickies[op.addr])) * kinds_bit[op.addr]
        if op.addr in events:
            floor = max([act for act in clears if act < first], default=-1)
            return count_between(events[op.addr], floor, first)
        return 0

    kinds_bit = {sticky: bit for _, _, sticky, bit in kinds.values()}
    table = [(op, 0, expected(op)) for op in probes]

    def placed(board):
        errors = []
        for op in probes + [op for cycle, ops in run.timed for op in ops if op.write]:
            if op.access is None or op.access.setup_cycle != op.cycle:
                errors.append(f"stimulus: {op} not set up in its planned cycle {op.cycle}")
        for b in (38, 40):
            if beat_of(board, b) is None or beat_of(board, b)[0] != beats[b]:
                errors.append(f"stimulus: no decision beat of crossing {b} in cycle {beats[b]}")
        return errors

    run.checks.append(placed)
    run.checks.append(expect_responses(table))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Accesses just after reset
# -----------------------------------------------------------------------------
RESET_LENGTH = 6


@cocotb.test()
async def test_access_after_reset_edges(dut):
    run = scenario(dut, "access_after_reset_edges", seed=512, crossings=56, skew=10, orbit=24)
    run.random_config()
    run.random_trees()
    run.finalize()

    # A write set up in the first cycle after reset, and a read set up in the second
    first_write = write(ALIGN_DELAY, run.delay, label="write in the first cycle after reset")
    readback = read(ALIGN_DELAY, label="ALIGN_DELAY after the first write")
    second_read = read(SIZE, label="read in the second cycle after reset")
    resets = []
    for b, ops, offset in ((5, (first_write, readback), RESET_LENGTH), (30, (second_read,), RESET_LENGTH + 1)):
        first = run.start(b) + 3
        run.reset(first, RESET_LENGTH)
        resets.append(first)
        run.at(first + offset, *ops)
        reprogram = [write(ALIGN_DELAY, run.delay, label="align delay"),
                     write(TREE_COUNT, run.tree_count, label="tree count")] + run.config_writes()
        run.at(first + RESET_LENGTH + 30, *reprogram)

    def edges(board):
        errors = []
        access = first_write.access
        if access is None or access.ready_cycle is None or access.ready_cycle <= access.setup_cycle + 2:
            errors.append(f"{first_write}: completed without the extra wait states of the synchronized reset")
        if readback.access is None or readback.access.prdata != run.delay:
            errors.append(f"ALIGN_DELAY after the write in the first cycle is not {run.delay}")
        access = second_read.access
        if access is None or access.ready_cycle != access.setup_cycle + 2:
            errors.append(f"{second_read}: expected one wait state, the block is out of reset from its first "
                          f"access cycle")
        return errors

    run.checks.append(edges)
    run.checks.append(expect_responses([(second_read, 0, run.num_inputs | (run.num_engines << 8)
                                         | (ROWS * run.num_engines) << 16), (first_write, 0, None)]))
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Reads whose PWDATA changes within the transfer
# -----------------------------------------------------------------------------
FIRST_ACCESS = 20


@cocotb.test()
async def test_read_pwdata_changes(dut):
    inputs, engines = sizes(dut)
    timebase, bus = start_pins(dut)
    watchdog = cocotb.start_soon(cycle_watchdog(timebase, 2000, "read_pwdata_changes"))
    await timebase.sampled(FIRST_ACCESS)
    node = tree_address(0, 0)
    leaf = tree_address(ROWS * engines - 1, 31)

    # The table is idle from reset, so its words can be written and read
    written = {ALIGN_DELAY: 0xA5, HT_THRESHOLD: 0x1ABC, TREE_COUNT: 5, node: 0x0013A5C3, leaf: 0xFFFF8001}
    expected = {ID: (BLOCK_ID, 1), ALIGN_DELAY: (0xA5, 1), HT_THRESHOLD: (0x1ABC, 1), STATUS: (TABLE_IDLE, 1),
                TREE_COUNT: (5, 1), FRAMING_STICKY: (0, 1), CROSSING_COUNT: (0, 1),
                FRAMING_COUNT + 4 * (inputs - 1): (0, 1), node: (0x0013A5C3, TABLE_READ_WAITS),
                leaf: (0x8001, TABLE_READ_WAITS)}
    errors = await read_with_changing_pwdata(bus, written, expected, 0x000C)
    watchdog.cancel()
    if errors:
        raise AssertionError(f"{len(errors)} mismatches\n" + "\n".join(errors))
