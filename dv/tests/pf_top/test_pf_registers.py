# =============================================================================
# test_pf_registers.py : access rules, shadows, epoch and clears
# =============================================================================
import cocotb

from common import check_final, check_latency, expect_empty, expect_headers, expect_responses, scenario, start_pins
from pjt_apb_pins import read_with_changing_pwdata
from pjt_pf_tb import CALO, TRACK, run_scenario, sizes
from pjt_pf_tb.agents import cycle_watchdog
from pjt_pf_tb.stimulus import (ALIGN_DELAY, ALIGN_STICKY, ALPHA_OFFSET, APPLY_HOLD, BLOCK_ID, BLOCK_VERSION, CALO_ALIGN_COUNT,
                                CALO_FRAMING_COUNT, CALO_MASK, CALO_UPSTREAM_COUNT, CONTROL, COUNTER_CLEAR,
                                CRC_STICKY, CROSSING, CROSSING_COUNT, DR2_LINK, DR2_MIN, DR2_PUPPI, EMPTY_COUNT,
                                ETA_OFFSET, FRAMING_STICKY, ID, NEUTRAL_MIN, NO_VERTEX_COUNT, ORBIT_ERROR_COUNT,
                                OVERFLOW_COUNT, PILEUP_COUNT, PT_MIN, QUALITY_MIN, RESYNC, SHADOW_FIELDS, SIZE,
                                STATUS, STATUS_EPOCH, STATUS_LOCKED, STATUS_MARKER_PENDING, TRACK_ALIGN_COUNT,
                                TRACK_CRC_COUNT, TRACK_FRAMING_COUNT, TRACK_MASK, TRACK_STICKY_SHIFT, UPSTREAM_STICKY,
                                VERSION, VERTEX_MIN, WEIGHT, WEIGHT_ONE, WEIGHTS, config_writes, header_offset, read,
                                register_offsets, write)

UNMAPPED = (0x00C, 0x01C, 0x05C, 0x070, 0x090, 0x0B8, 0x130, 0x170, 0x3FC, 0x500, 0xFFC)


def reset_values(num_calo, num_track):
    values = {addr: 0 for addr in register_offsets(num_calo, num_track)}
    values.update({ID: BLOCK_ID, VERSION: BLOCK_VERSION, SIZE: num_calo | (num_track << 8)})
    for _, addr, _, reset, _, _ in SHADOW_FIELDS:
        values[addr] = reset
    for i in range(WEIGHTS):
        values[WEIGHT + 4 * i] = WEIGHT_ONE
    return values


@cocotb.test()
async def test_reset_values_and_map(dut):
    """Every register at its reset value, low address bits ignored, and every unmapped address refused."""
    run = scenario(dut, "reset_values_and_map", seed=501, crossings=16, orbit=8)
    num_calo, num_track = run.num_calo, run.num_track
    table = [(read(addr, label="reset value"), 0, value) for addr, value in reset_values(num_calo, num_track).items()]
    table += [(read(ID + 1, label="low bits"), 0, BLOCK_ID), (read(VERSION + 3, label="low bits"), 0, BLOCK_VERSION)]
    absent = [ETA_OFFSET + 4 * p for p in range(num_calo, 4)]
    absent += [base + 4 * p for base in (CALO_FRAMING_COUNT, CALO_ALIGN_COUNT) for p in range(num_calo, 4)]
    absent += [TRACK_ALIGN_COUNT + 4 * t for t in range(num_track, 4)]
    for addr in UNMAPPED + tuple(absent):
        table.append((read(addr, label="unmapped"), 1, 0))
        table.append((write(addr, 0x5A5A5A5A, label="unmapped"), 1, None))
    run.finalize(setup=[op for op, _, _ in table] + run.setup_ops())
    run.checks.append(expect_responses(table))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_refused_writes_and_strobes(dut):
    """Refused values and read-only writes answer PSLVERR with no effect; strobes merge before the range check."""
    run = scenario(dut, "refused_writes_and_strobes", seed=502, crossings=16, orbit=8)
    num_calo, num_track = run.num_calo, run.num_track
    table = []

    def refused(addr, data, strb, kept, label):
        table.append((write(addr, data, strb=strb, label=label), 1, None))
        table.append((read(addr, label=label), 0, kept))

    def taken(addr, data, strb, value, label):
        table.append((write(addr, data, strb=strb, label=label), 0, None))
        table.append((read(addr, label=label), 0, value))

    # Out of range and read-only
    refused(VERTEX_MIN, 0, 0xF, 1, "vertex min 0")
    refused(VERTEX_MIN, 0xFFC00000, 0xF, 1, "vertex min 0 under junk")
    refused(NEUTRAL_MIN, 0, 0xF, 1, "neutral min 0")
    refused(DR2_LINK, 256, 0xF, 64, "dr2 link 256")
    refused(DR2_PUPPI, 300, 0xF, 255, "dr2 puppi 300")
    refused(DR2_MIN, 0, 0xF, 1, "dr2 min 0")
    refused(DR2_MIN, 256, 0xF, 1, "dr2 min 256")
    refused(ETA_OFFSET + 4 * (num_calo - 1), 115, 0xF, 0, "eta offset 115")
    refused(WEIGHT + 4 * 7, 257, 0xF, WEIGHT_ONE, "weight 257")
    for addr, value in ((ID, BLOCK_ID), (VERSION, BLOCK_VERSION), (SIZE, num_calo | num_track << 8), (STATUS, 0),
                        (CROSSING_COUNT, 0), (CALO_ALIGN_COUNT, 0)):
        refused(addr, 0xFFFFFFFF, 0xF, value, "read-only")

    # Byte strobes, with the range check on the merged field
    refused(WEIGHT + 4 * 3, 0x01, 0x1, WEIGHT_ONE, "weight 0x100 merged to 257")
    taken(WEIGHT + 4 * 4, 0, 0x2, 0, "weight high lane cleared")
    refused(WEIGHT + 4 * 5, 0xFFFFFF80, 0x1, WEIGHT_ONE, "weight 0x100 merged to 0x180")
    taken(WEIGHT + 4 * 4, 0xFFFFFF80, 0x1, 0x80, "weight low lane")
    refused(ETA_OFFSET, 0x73, 0x1, 0, "eta offset 115 in lane 0")
    taken(ETA_OFFSET, 0x7F00, 0x2, 0, "eta offset lane 1 only")
    refused(DR2_LINK, 0x100, 0x2, 64, "dr2 link merged to 320")
    taken(DR2_LINK, 0xFFFF0010, 0xF, 16, "dr2 link with junk above")
    taken(DR2_PUPPI, 0x40, 0x1, 0x40, "dr2 puppi low lane")
    taken(ALPHA_OFFSET, 0xFFFFFF05, 0x1, 0x05, "alpha offset low lane")
    taken(VERTEX_MIN, 0, 0x2, 1, "vertex min lane 1")
    taken(VERTEX_MIN, 0x00123456, 0x4, 0x120001, "vertex min lane 2")
    taken(PT_MIN, 0xFFFFFFFF, 0x3, 0x1FFF, "pt min two lanes")
    taken(QUALITY_MIN, 0xFF, 0x0, 0, "no lanes")
    taken(ALIGN_DELAY, 0x1FF, 0x1, 0xFF, "align delay")
    taken(CALO_MASK, 0xFF, 0xF, (1 << num_calo) - 1, "calo mask of absent inputs")
    taken(TRACK_MASK, 0xFF, 0xF, (1 << num_track) - 1, "track mask of absent links")
    taken(CONTROL, APPLY_HOLD | 0xF0, 0xF, APPLY_HOLD, "apply hold")
    taken(CONTROL, 0, 0xF, 0, "hold off")
    for addr in (FRAMING_STICKY, ALIGN_STICKY, UPSTREAM_STICKY):
        taken(addr, 0xFFFFFFFF, 0xF, 0, "w1c while clear")

    # Every shadow and ALIGN_DELAY loaded again before the lock
    setup = [op for op, _, _ in table] + [write(ALIGN_DELAY, run.delay, label="align delay")]
    setup += config_writes(run.config, num_calo, num_track)
    run.finalize(setup=setup)
    run.checks.append(expect_responses(table))
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=run.crossings))
    run.checks.append(check_final)
    await run_scenario(dut, run)


@cocotb.test()
async def test_shadow_apply_and_hold(dut):
    """Shadow writes just before and at s(0), APPLY_HOLD over one marker, and STATUS around the markers."""
    run = scenario(dut, "shadow_apply_and_hold", seed=503, crossings=80, orbit=16, delay=60)
    run.finalize()
    start = run.start

    # DZ_MAX done in s(16) - 1 is applied at 16; PT_MIN done in s(32) waits, held over 48, until 64
    run.change_config(start(16) - 3, {"dz_max": 8})
    run.change_config(start(32) - 2, {"pt_min": 20})
    run.hold(48)
    run.change_config(start(40), {"quality_min": 6})
    status = [(read(STATUS, label="locked"), 0, STATUS_LOCKED | STATUS_EPOCH),
              (read(STATUS, label="pending"), 0, STATUS_LOCKED | STATUS_MARKER_PENDING),
              (read(STATUS, label="held"), 0, STATUS_LOCKED | STATUS_EPOCH),
              (read(CONTROL, label="hold set"), 0, APPLY_HOLD)]
    run.at(start(2), status[0][0])
    run.at(run.marker_cycle(32) + 2, status[1][0])
    run.at(start(50), status[2][0])
    run.at(start(48) - 20, status[3][0])
    epochs = {0: 1, 16: 0, 31: 0, 32: 1, 48: 1, 63: 1, 64: 0}
    run.checks.append(expect_headers({b: {"EPOCH": epoch} for b, epoch in epochs.items()}))
    run.checks.append(expect_responses(status))
    run.checks.append(expect_empty([]))
    run.checks.append(check_latency(minimum=run.crossings))
    run.checks.append(check_final)

    def banks(board):
        """Stimulus check: the planned banks change where intended."""
        plan = board.scenario
        dz_max, pt_min = plan.config["dz_max"], plan.config["pt_min"]
        wanted = {15: (dz_max, pt_min), 16: (8, pt_min), 47: (8, pt_min), 48: (8, pt_min), 64: (8, 20)}
        errors = []
        for b, (dz_max, pt_min) in wanted.items():
            bank = plan.bank_config(b)
            if (bank["dz_max"], bank["pt_min"]) != (dz_max, pt_min):
                errors.append(f"plan: crossing {b} bank has DZ_MAX {bank['dz_max']} PT_MIN {bank['pt_min']}")
        return errors

    run.checks.append(banks)
    await run_scenario(dut, run)


@cocotb.test()
async def test_clears_meeting_events(dut):
    """A sticky set meeting its write 1 to clear, and an increment meeting COUNTER_CLEAR."""
    run = scenario(dut, "clears_meeting_events", seed=504, crossings=40, orbit=20)
    last = run.num_calo - 1
    run.silence(CALO, last, 10, 11)
    run.silence(CALO, 0, 20, 21)
    run.silence(CALO, last, 30, 31)
    run.finalize()

    # Alignment errors are recorded in s + 14
    run.sticky_clear(run.start(10) + 14 - 2, ALIGN_STICKY, 1 << last)
    run.counter_clear(run.start(20) + 14 - 3)
    run.sticky_clear(run.start(25), ALIGN_STICKY, 0xFF)
    probe = [(read(ALIGN_STICKY, label="set wins"), 0, 1 << last),
             (read(CALO_ALIGN_COUNT, label="clear wins"), 0, 0),
             (read(CONTROL, label="pulses read zero"), 0, 0)]
    run.at(run.start(12), probe[0][0])
    run.at(run.start(22), probe[1][0], probe[2][0])
    run.checks.append(expect_responses(probe))
    run.checks.append(expect_empty([10, 20, 30]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Helpers of the access timing cases
# -----------------------------------------------------------------------------
SPACING = 3


def place(run, cycle, ops):
    """Each access held to its own setup cycle, three cycles apart."""
    for index, op in enumerate(ops):
        run.at(cycle + SPACING * index, op)
    return cycle + SPACING * len(ops)


def expect_waits(table):
    """(op, PSLVERR, read data or None) of accesses that must have exactly one wait state."""

    def check(board):
        errors = []
        for op, slverr, data in table:
            access = op.access
            if access is None or access.ready_cycle is None:
                errors.append(f"{op}: did not complete")
                continue
            if access.setup_cycle != op.cycle:
                errors.append(f"stimulus: {op} set up in cycle {access.setup_cycle}")
            if access.ready_cycle != access.setup_cycle + 2:
                errors.append(f"{op}: apb_pready high in cycle {access.ready_cycle}, expected "
                              f"{access.setup_cycle + 2} (one wait state)")
        return errors

    return check


def lanes(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)


# -----------------------------------------------------------------------------
# Wait states of every register kind
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_wait_states_every_kind(dut):
    """One wait state on reads and writes of every kind, refused and unmapped accesses included."""
    run = scenario(dut, "wait_states_every_kind", seed=505, crossings=16, orbit=16)
    run.finalize()
    num_calo, num_track = run.num_calo, run.num_track
    config = run.config
    table = [(read(addr, label="read"), 0, None) for addr in
             (ID, VERSION + 2, SIZE, CONTROL, ALIGN_DELAY, STATUS, CALO_MASK, TRACK_MASK, VERTEX_MIN, DR2_MIN,
              ETA_OFFSET + 4 * (num_calo - 1), WEIGHT + 4 * (WEIGHTS - 1), FRAMING_STICKY, CRC_STICKY,
              CROSSING_COUNT, PILEUP_COUNT, ORBIT_ERROR_COUNT, CALO_FRAMING_COUNT + 4 * (num_calo - 1),
              TRACK_CRC_COUNT + 4 * (num_track - 1))]
    table[0] = (table[0][0], 0, BLOCK_ID)
    table += [(write(addr, value, label="write"), 0, None) for addr, value in
              ((CONTROL, 0), (ALIGN_DELAY, run.delay), (CALO_MASK, config["calo_mask"]),
               (VERTEX_MIN, config["vertex_min"]), (WEIGHT + 4 * (WEIGHTS - 1), config["weight"][WEIGHTS - 1]),
               (ETA_OFFSET, config["eta_offset"][0]), (FRAMING_STICKY, 0), (ALIGN_STICKY, 0xFFFFFFFF))]
    table += [(write(addr, value, label="refused value"), 1, None) for addr, value in
              ((VERTEX_MIN, 0), (DR2_LINK, 256), (WEIGHT, 257), (ETA_OFFSET, 115))]
    table += [(write(addr, 0xFFFFFFFF, label="read-only"), 1, None) for addr in
              (ID, STATUS, CROSSING_COUNT, TRACK_ALIGN_COUNT)]
    unmapped = [0x00C, 0x05C, 0xFFC] + [ETA_OFFSET + 4 * p for p in range(num_calo, 4)][:1]
    table += [(read(addr, label="unmapped"), 1, 0) for addr in unmapped]
    table += [(write(addr, 0xFFFFFFFF, label="unmapped"), 1, None) for addr in unmapped]
    place(run, run.start(2), [op for op, _, _ in table])
    run.checks.append(expect_waits(table))
    run.checks.append(expect_responses(table))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Byte strobes of the sticky flags and CONTROL
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_strobes_sticky_and_control(dut):
    """W1C lanes of calorimeter and track bits, and CONTROL pulses and APPLY_HOLD with and without lane 0."""
    run = scenario(dut, "strobes_sticky_and_control", seed=506, crossings=28, orbit=32)
    run.silence(CALO, 0, 3, 4)
    run.silence(TRACK, 0, 4, 5)
    run.crc_error(0, 5)
    run.run_length(0, 6, 3)
    run.drop_valid(0, 7, 5)
    run.upstream_empty(0, 8)
    run.finalize()
    track = 1 << TRACK_STICKY_SHIFT

    # Each sticky register from its value after the faults, cleared lane by lane
    table = []
    clears = []
    sequences = {ALIGN_STICKY: (1 | track, [(0xFFFF, 0x2), (0xFFFFFF00, 0xF), (0xFFFF, 0x1)]),
                 FRAMING_STICKY: (1 | track, [(0xFFFF, 0x1), (0xFFFF, 0x0), (0xFFFF, 0x2)]),
                 CRC_STICKY: (track, [(0xFFFF, 0x1), (0xFFFFFFFF, 0xD), (0xFFFF, 0x2)]),
                 UPSTREAM_STICKY: (1, [(0xFF, 0xE), (0xFF, 0x1)])}
    for addr, (value, writes) in sequences.items():
        table.append((read(addr, label="sticky before the clears"), 0, value))
        for data, strb in writes:
            value &= ~(data & lanes(strb))
            op = write(addr, data, strb=strb, label=f"clear {data:#x} strobe {strb:#x}")
            table.append((op, 0, None))
            clears.append((op, (addr, data & lanes(strb) & 0xFFFF)))
            table.append((read(addr, label=f"sticky after {data:#x} strobe {strb:#x}"), 0, value))

    # Pulses and APPLY_HOLD need lane 0
    counter = CALO_ALIGN_COUNT
    control = [(write(CONTROL, COUNTER_CLEAR | RESYNC, strb=0xE, label="clear and resync without lane 0"),
                counter, 1),
               (write(CONTROL, COUNTER_CLEAR, strb=0x0, label="clear without lanes"), counter, 1),
               (write(CONTROL, COUNTER_CLEAR, strb=0x1, label="clear in lane 0"), counter, 0),
               (write(CONTROL, APPLY_HOLD, strb=0xE, label="hold without lane 0"), CONTROL, 0),
               (write(CONTROL, APPLY_HOLD, strb=0x1, label="hold in lane 0"), CONTROL, APPLY_HOLD),
               (write(CONTROL, 0, strb=0xE, label="release without lane 0"), CONTROL, APPLY_HOLD),
               (write(CONTROL, 0, strb=0x1, label="release in lane 0"), CONTROL, 0)]
    for op, addr, value in control:
        table += [(op, 0, None), (read(addr, label=f"after {op.label}"), 0, value)]
    end = place(run, run.start(12), [op for op, _, _ in table])
    if end > run.marker_cycle(32) or end > run.start(run.crossings - 1):
        raise RuntimeError("stimulus: the accesses run past the last crossing")
    for op, (addr, mask) in clears:
        if mask:
            run.clears.append((op.cycle + 2, (addr, mask)))
    run.clears.append((control[2][0].cycle + 3, "counters"))

    run.checks.append(expect_responses(table))
    run.checks.append(expect_empty([3, 4, 5, 6, 7, 8]))
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Meetings of the counters and sticky flags not covered elsewhere
# -----------------------------------------------------------------------------
def count_between(times, low, high):
    return sum(1 for time in times if low < time < high)


@cocotb.test()
async def test_counter_meetings(dut):
    """Track framing, track alignment and upstream-empty records, track CRC and frame counts against clears."""
    run = scenario(dut, "counter_meetings", seed=507, crossings=52, orbit=56)
    last_calo, last_track = run.num_calo - 1, run.num_track - 1
    track_bit = 1 << (TRACK_STICKY_SHIFT + last_track)
    kinds = {
        "track framing": (range(3, 13, 2), TRACK_FRAMING_COUNT + 4 * last_track, FRAMING_STICKY, track_bit),
        "track alignment": (range(13, 23, 2), TRACK_ALIGN_COUNT + 4 * last_track, ALIGN_STICKY, track_bit),
        "upstream-empty": (range(23, 33, 2), CALO_UPSTREAM_COUNT + 4 * last_calo, UPSTREAM_STICKY, 1 << last_calo),
    }
    for b in kinds["track framing"][0]:
        run.drop_valid(last_track, b, 5)
    for b in kinds["track alignment"][0]:
        run.silence(TRACK, last_track, b, b + 1)
    for b in kinds["upstream-empty"][0]:
        run.upstream_empty(last_calo, b)
    crc = (33, 35)
    for b in crc:
        run.crc_error(last_track, b)
    empty = 40
    run.silence(CALO, 0, empty, empty + 1)
    run.finalize()
    start = run.start
    records = {}
    for b in kinds["track framing"][0]:
        records[b] = run.header_cycle(TRACK, last_track, b) + 5 + 2
    for b in list(kinds["track alignment"][0]) + list(kinds["upstream-empty"][0]):
        records[b] = start(b) + CROSSING
    for b in crc:
        records[b] = run.header_cycle(TRACK, last_track, b) + 13 + 2
    headers = [start(b) + header_offset(run.num_calo) for b in range(run.crossings)]

    probes = []
    clear_acts = []
    w1c = {}

    def counter_clear(act):
        clear_acts.append(act)
        run.counter_clear(act - 3)

    def sticky_clear(done, addr, bit):
        w1c.setdefault(addr, []).append(done)
        run.sticky_clear(done - 2, addr, bit)

    def read_at(first, addr, label):
        op = read(addr, label=label)
        run.at(first - 1, op)
        probes.append(op)

    # Per kind: W1C in the set cycle and a cycle later, COUNTER_CLEAR in the record cycle, reads in both
    for kind, (crossings, counter, sticky, bit) in kinds.items():
        times = [records[b] for b in crossings]
        sticky_clear(times[0], sticky, bit)
        read_at(times[0] + 4, sticky, f"{kind} sticky after a clear in its set cycle")
        sticky_clear(times[1] + 1, sticky, bit)
        read_at(times[1] + 4, sticky, f"{kind} sticky after a clear a cycle later")
        counter_clear(times[2])
        read_at(times[2] + 3, counter, f"{kind} count after a clear in its record cycle")
        read_at(times[3], counter, f"{kind} count read in its record cycle")
        read_at(times[3] + 3, counter, f"{kind} count read after its record cycle")
        sticky_clear(times[3] + 7, sticky, bit)
        read_at(times[4], sticky, f"{kind} sticky read in its set cycle")
        read_at(times[4] + 3, sticky, f"{kind} sticky read after its set cycle")

    # Track CRC count against a clear, then read in its record cycle
    crc_counter = TRACK_CRC_COUNT + 4 * last_track
    counter_clear(records[crc[0]])
    read_at(records[crc[0]] + 3, crc_counter, "track CRC count after a clear in its record cycle")
    read_at(records[crc[1]], crc_counter, "track CRC count read in its record cycle")
    read_at(records[crc[1]] + 3, crc_counter, "track CRC count read after its record cycle")

    # Every frame counter against a clear in the header cycle of a full and of an EMPTY frame, and read in
    # a header cycle
    frame_counters = (CROSSING_COUNT, EMPTY_COUNT, NO_VERTEX_COUNT, OVERFLOW_COUNT, PILEUP_COUNT)
    for b, counters in ((empty - 2, frame_counters), (empty, frame_counters[:2])):
        counter_clear(headers[b])
        for index, addr in enumerate(counters):
            read_at(headers[b] + 2 + SPACING * index, addr, f"{addr:#05x} after a clear in the header cycle of {b}")
    for index, addr in enumerate(frame_counters):
        read_at(headers[empty + 2 + index], addr, f"{addr:#05x} read in a header cycle")
        read_at(headers[empty + 2 + index] + SPACING, addr, f"{addr:#05x} read after a header cycle")
    ordered = sorted((op.cycle, op.label) for _, ops in run.timed for op in ops)
    close = [(earlier, later) for earlier, later in zip(ordered, ordered[1:]) if later[0] - earlier[0] < SPACING]
    if close:
        raise RuntimeError(f"stimulus: planned accesses overlap: {close}")

    # Counter and sticky values from the record cycles
    events = {counter: [records[b] for b in crossings] for _, (crossings, counter, _, _) in kinds.items()}
    events[crc_counter] = [records[b] for b in crc]
    events[CROSSING_COUNT] = headers
    stickies = {sticky: (bit, events[counter]) for _, (_, counter, sticky, bit) in kinds.items()}

    def spec_value(op):
        first = op.cycle + 1
        if op.addr in stickies:
            bit, times = stickies[op.addr]
            done = max([cycle for cycle in w1c.get(op.addr, []) if cycle < first], default=-1)
            return bit if any(done <= time < first for time in times) else 0
        if op.addr in events:
            floor = max([act for act in clear_acts if act < first], default=-1)
            return count_between(events[op.addr], floor, first)
        return None

    def check(board):
        errors = []
        for op in probes:
            access = op.access
            if access is None or access.ready_cycle is None or access.setup_cycle != op.cycle:
                errors.append(f"stimulus: {op} not set up in its planned cycle or never completed")
                continue
            plan = run.expected_final(op.cycle + 1)[op.addr]
            spec = spec_value(op)
            if spec is not None and plan != spec:
                errors.append(f"plan: {op.label} gives {plan:#x}, the record cycles give {spec:#x}")
            if access.pslverr or access.prdata != plan:
                errors.append(f"{op.label}: read {access.prdata:#x} PSLVERR {access.pslverr} in cycle "
                              f"{access.ready_cycle}, expected {plan:#x}")
        return errors

    run.checks.append(check)
    run.checks.append(check_final)
    await run_scenario(dut, run)


# -----------------------------------------------------------------------------
# Accesses just after reset
# -----------------------------------------------------------------------------
RESET_LENGTH = 6


@cocotb.test()
async def test_access_after_reset_edges(dut):
    """A write set up in the first cycle after reset takes effect, and a read in the second has one wait state."""
    run = scenario(dut, "access_after_reset_edges", seed=508, crossings=76, orbit=32, delay=30)
    run.finalize()
    size = run.num_calo | (run.num_track << 8)
    first_write = write(ALIGN_DELAY, run.delay, label="write in the first cycle after reset")
    readback = read(ALIGN_DELAY, label="ALIGN_DELAY after the first write")
    second_read = read(SIZE, label="read in the second cycle after reset")
    for b, restart, ops, offset in ((4, 32, (first_write, readback), RESET_LENGTH),
                                    (40, 64, (second_read,), RESET_LENGTH + 1)):
        first = run.start(b) + 3
        run.reset(first, RESET_LENGTH, restart)
        run.at(first + offset, *ops)
        run.at(first + RESET_LENGTH + 30, write(ALIGN_DELAY, run.delay, label="align delay"))
        run.change_config(first + RESET_LENGTH + 34, run.config)

    def edges(board):
        errors = []
        access = first_write.access
        if access is None or access.ready_cycle is None or access.ready_cycle <= access.setup_cycle + 2:
            errors.append(f"{first_write}: completed without the extra wait states of the synchronized reset")
        access = second_read.access
        if access is None or access.ready_cycle != access.setup_cycle + 2:
            errors.append(f"{second_read}: expected one wait state, the block is out of reset from its first "
                          f"access cycle")
        return errors

    run.checks.append(edges)
    run.checks.append(expect_responses([(first_write, 0, None), (readback, 0, run.delay), (second_read, 0, size)]))
    run.checks.append(expect_empty([]))
    run.checks.append(check_final)
    await run_scenario(dut, run)



# -----------------------------------------------------------------------------
# Reads whose PWDATA changes within the transfer
# -----------------------------------------------------------------------------
FIRST_ACCESS = 20


@cocotb.test()
async def test_read_pwdata_changes(dut):
    """Reads of every kind with PWDATA changed in each cycle of the transfer, and ordinary reads after them."""
    num_calo, num_track = sizes(dut)
    timebase, bus = start_pins(dut)
    watchdog = cocotb.start_soon(cycle_watchdog(timebase, 2000, "read_pwdata_changes"))
    await timebase.sampled(FIRST_ACCESS)
    last_weight = WEIGHT + 4 * (WEIGHTS - 1)
    written = {ALIGN_DELAY: 0x5A, PT_MIN: 0x0ABC, last_weight: 0xFF}
    expected = {ID: BLOCK_ID, ALIGN_DELAY: 0x5A, PT_MIN: 0x0ABC, DR2_LINK: 64, last_weight: 0xFF, STATUS: 0,
                CRC_STICKY: 0, CROSSING_COUNT: 0, TRACK_CRC_COUNT + 4 * (num_track - 1): 0}
    errors = await read_with_changing_pwdata(bus, written, {addr: (value, 1) for addr, value in expected.items()},
                                             UNMAPPED[0])
    watchdog.cancel()
    if errors:
        raise AssertionError(f"{len(errors)} mismatches\n" + "\n".join(errors))
