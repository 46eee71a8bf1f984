# =============================================================================
# test_top_registers.py : register access, meetings, decode and reset values
# =============================================================================
import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, Timer

from common import completed, counters_at, expect_headers, quiet, start_pins, tag_build, with_shower
from pjt_apb_pins import read_with_changing_pwdata
from pjt_model import cluster, network_score, patches
from pjt_tb import Scenario, run_scenario
from pjt_tb.env import cycle_watchdog
from pjt_tb.scoreboard import header_fields, jet_fields
from pjt_tb.stimulus import (ALIGN_COUNT, ALIGN_DELAY, ALIGN_STICKY, APPLY_HOLD, BIASES, BUILD, CONTROL,
                             COUNTER_CLEAR, CRC_COUNT, CRC_STICKY, CROSSING, CROSSING_COUNT, DRAIN,
                             EMPTY_COUNT, HEADER_DELAY, ID, INCOMPLETE_COUNT, INCOMPLETE_STICKY, LINK_MASK,
                             LINKS, MAC_OP_COUNT, ORBIT_ERROR_COUNT, RESET_CYCLES, RESYNC, SEED_THRESHOLD,
                             STATUS, TAG_BIAS, TAG_SHIFT, TAG_WEIGHT, VERSION, VETO_FRACTION, WEIGHTS, ApbOp)

MAC_PER_CROSSING = 3184
ALL_LINKS = (1 << LINKS) - 1
WEIGHT_WORDS = WEIGHTS // 4
TAG_JETS = 4
SPACING = 3
HUNT_LIMIT = 210
WINDOW_EARLY = 44

STATUS_LOCKED = 1 << 0
STATUS_HOLD = 1 << 3
STATUS_EPOCH = 1 << 4

LINK_COUNTERS = {"CRC_ERROR_COUNT": CRC_COUNT, "ALIGN_ERROR_COUNT": ALIGN_COUNT,
                 "INCOMPLETE_COUNT": INCOMPLETE_COUNT}
STICKIES = {"CRC_STICKY": CRC_STICKY, "ALIGN_STICKY": ALIGN_STICKY, "INCOMPLETE_STICKY": INCOMPLETE_STICKY}
GLOBAL_COUNTERS = {"MAC_OP_COUNT": MAC_OP_COUNT, "CROSSING_COUNT": CROSSING_COUNT, "EMPTY_COUNT": EMPTY_COUNT,
                   "ORBIT_ERROR_COUNT": ORBIT_ERROR_COUNT}

# Addresses just past each array and the holes of the map
UNMAPPED = [0x148, 0x1C8, 0x248, 0x324, 0x4DC, 0x00C, 0x01C, 0x03C, 0x050, 0x0FC, 0xFFC]
UNMAPPED_BYTE = [0x14A, 0x327, 0x4DE]


# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
def register_map(tag):
    """Offset to (name, access, reset value, tag register) for every register."""
    rows = {
        ID: ("ID", "RO", 0x504A5450, False),
        VERSION: ("VERSION", "RO", 0x00010001, False),
        BUILD: ("BUILD", "RO", tag | (14 << 8) | (18 << 16), False),
        CONTROL: ("CONTROL", "RW", 0, False),
        ALIGN_DELAY: ("ALIGN_DELAY", "RW", 0, False),
        STATUS: ("STATUS", "RO", 0, False),
        LINK_MASK: ("LINK_MASK", "RW", 0, False),
        SEED_THRESHOLD: ("SEED_THRESHOLD", "RW", 16, False),
        VETO_FRACTION: ("VETO_FRACTION", "RW", 64, False),
        TAG_SHIFT: ("TAG_SHIFT", "RW", 0, True),
        CROSSING_COUNT: ("CROSSING_COUNT", "RO", 0, False),
        EMPTY_COUNT: ("EMPTY_COUNT", "RO", 0, False),
        ORBIT_ERROR_COUNT: ("ORBIT_ERROR_COUNT", "RO", 0, False),
        MAC_OP_COUNT: ("MAC_OP_COUNT", "RO", 0, True),
    }
    for name, offset in STICKIES.items():
        rows[offset] = (name, "W1C", 0, False)
    for name, base in LINK_COUNTERS.items():
        for link in range(LINKS):
            rows[base + 4 * link] = (f"{name}[{link}]", "RO", 0, False)
    for index in range(BIASES):
        rows[TAG_BIAS + 4 * index] = (f"TAG_BIAS[{index}]", "RW", 0, True)
    for word in range(WEIGHT_WORDS):
        rows[TAG_WEIGHT + 4 * word] = (f"TAG_WEIGHT word {word}", "RW", 0, True)
    return rows


def name_of(offset, tag=1):
    row = register_map(tag).get(offset & 0xFFC)
    return row[0] if row else f"{offset:#05x}"


# -----------------------------------------------------------------------------
# Access helpers
# -----------------------------------------------------------------------------
def reads(offsets, label=""):
    return [ApbOp(False, offset, label=f"{label}{name_of(offset)}") for offset in offsets]


def timed(ops, cycle, spacing=SPACING):
    """Back-to-back accesses from the given cycle, held to no exact cycle."""
    for index, op in enumerate(ops):
        op.cycle = cycle + spacing * index
        op.exact = False
    return ops


def completion(board, op):
    """(read data, PSLVERR) as recorded in the cycle the access completed."""
    done = getattr(op, "done", None)
    if done is None:
        return None
    if op.write:
        hits = [slverr for cycle, addr, slverr in board.recorder.write_errors if cycle == done]
        return (None, hits[0]) if hits else None
    hits = [(value, slverr) for cycle, addr, value, slverr in board.recorder.reads if cycle == done]
    return hits[0] if hits else None


def one_wait_state(board, op):
    done = getattr(op, "done", None)
    if done is None:
        return [f"{op.label}: access from cycle {op.cycle} never completed"]
    if done != op.cycle + 2:
        return [f"{op.label}: setup in cycle {op.cycle}, apb_pready high in cycle {done}, "
                f"expected one wait state (cycle {op.cycle + 2})"]
    return []


async def watch_read_data(dut, found, seen):
    """Unknown bits on apb_prdata or apb_pslverr in a completing access."""
    while True:
        await FallingEdge(dut.clk)
        await Timer(500, "ps")
        try:
            busy = str(dut.apb_psel.value) == "1" and str(dut.apb_penable.value) == "1"
            ready = str(dut.apb_pready.value) == "1"
        except ValueError:
            continue
        if not (busy and ready):
            continue
        seen[0] += 1
        data = str(dut.apb_prdata.value)
        error = str(dut.apb_pslverr.value)
        writing = str(dut.apb_pwrite.value) == "1"
        if error not in ("0", "1") or (not writing and set(data) - {"0", "1"}):
            if len(found) < 20:
                found.append(f"address {str(dut.apb_paddr.value)}: prdata {data} pslverr {error}")


async def run_registers(dut, run):
    found = []
    seen = [0]
    task = cocotb.start_soon(watch_read_data(dut, found, seen))

    def unknown(board):
        completed = len(board.recorder.reads) + len(board.recorder.writes)
        if seen[0] != completed:
            return [f"testbench: {seen[0]} accesses watched for unknown bits, {completed} recorded"]
        return [f"unknown bits in a completed access at {text}" for text in found]

    run.checks.append(unknown)
    try:
        return await run_scenario(dut, run)
    finally:
        task.cancel()


# -----------------------------------------------------------------------------
# Counters after COUNTER_CLEAR
# -----------------------------------------------------------------------------
class FaultPlan:
    """Faults injected per crossing, with the counts the specification gives for them."""

    def __init__(self, run):
        self.run = run
        self.crc = {}
        self.incomplete = {}
        self.align = {}
        self.empty = set()

    def _add(self, table, link, n):
        table.setdefault(n, set()).add(link)
        self.empty.add(n)

    def corrupt(self, links, n):
        for link in links:
            self.run.corrupt(link, n)
            self._add(self.crc, link, n)

    def lose(self, links, n, word):
        for link in links:
            self.run.lose(link, n, [word])
            self._add(self.incomplete, link, n)
            if word == 0:
                self._add(self.align, link, n)

    def wrong_bc(self, links, n):
        for link in links:
            self.run.wrong_bc(link, n, (self.run.bc(n) + 2050) % 4096)
            self._add(self.align, link, n)

    def counts(self, first, last):
        """Per-link counts of the faults of crossings first to last."""
        result = {}
        for name, table in (("CRC_ERROR_COUNT", self.crc), ("ALIGN_ERROR_COUNT", self.align),
                            ("INCOMPLETE_COUNT", self.incomplete)):
            base = LINK_COUNTERS[name]
            for link in range(LINKS):
                result[base + 4 * link] = sum(1 for n, links in table.items() if first <= n <= last and link in links)
        return result


def headers_between(run, crossings, low, high):
    """Crossings whose header leaves in a cycle after low and before high."""
    delay = HEADER_DELAY[run.tag_build]
    return [n for n, bc, start in crossings if low < start + delay < high]


@cocotb.test()
async def test_counter_clear(dut):
    tag = tag_build(dut)
    run = Scenario(tag, 6, skew=12, orbit=None, name="counter_clear").finalize()
    delay = HEADER_DELAY[tag]
    plan = FaultPlan(run)
    every = range(LINKS)

    # Every counter and sticky flag non-zero before the clear
    plan.corrupt(every, 2)
    plan.lose(every, 3, 6)
    plan.wrong_bc(every, 4)
    plan.corrupt([link for link in every if link % 2 == 0], 6)
    plan.lose([link for link in every if link % 3 == 0], 7, 2)
    plan.wrong_bc([link for link in every if link % 4 == 1], 8)
    plan.lose([link for link in every if link % 4 == 3], 8, 0)
    plan.corrupt([1], 9)
    run.extra_markers.update({run.marker_cycle(3) + 5, run.marker_cycle(5) + 1})

    # Clear in the header cycle of empty crossing 9, then read every counter
    clear_done = run.start(9) + delay
    counter_offsets = (list(GLOBAL_COUNTERS.values()) + list(STICKIES.values())
                       + [base + 4 * link for base in LINK_COUNTERS.values() for link in every])
    clear = ApbOp(True, CONTROL, COUNTER_CLEAR, label="clear in header cycle")
    first = reads(counter_offsets, "after clear: ")
    run.burst(clear_done - 2, [clear])
    run.timed += timed(first, clear_done + 1)
    first_end = clear_done + 1 + SPACING * len(first) + 6

    # More traffic with faults, then read again
    later = -(-(first_end + WINDOW_EARLY + 2 - run.origin - 2) // CROSSING)
    plan.corrupt([link for link in every if link % 3 == 1], later)
    plan.lose([link for link in every if link % 2 == 1], later + 1, 0)
    plan.wrong_bc([link for link in every if link % 5 == 0], later + 2)
    plan.corrupt([0], later + 3)
    run.extra_markers.add(run.marker_cycle(later + 1) + 3)
    second_cycle = run.start(later + 4) + delay + 4
    second = reads(counter_offsets, "after traffic: ")
    run.timed += timed(second, second_cycle)
    second_end = second_cycle + SPACING * len(second) + 6

    # Stop, drain, clear with no crossing running, then count whole crossings
    resync_cycle = second_end + 4
    run.resync(resync_cycle)
    idle = resync_cycle + DRAIN + 20
    idle_clear = ApbOp(True, CONTROL, COUNTER_CLEAR, label="clear while idle")
    idle_reads = reads(list(GLOBAL_COUNTERS.values()) + [CRC_COUNT, ALIGN_COUNT + 4 * 9,
                                                         INCOMPLETE_COUNT + 4 * 17], "idle: ")
    run.timed += timed([idle_clear] + idle_reads, idle)
    idle_end = idle + SPACING * (len(idle_reads) + 1) + 6
    relock = run.lock(-(-(idle_end + 10 - run.origin - 2) // CROSSING))

    def check(board):
        errors = []
        resyncs = [cycle for cycle, addr, value, strobe in board.recorder.writes
                   if (addr & 0xFFC) == CONTROL and value & RESYNC and strobe & 1]
        crossings = run.expected_crossings(resyncs, board.recorder.cycles)
        if getattr(clear, "done", None) != clear_done:
            errors.append(f"stimulus: clear completed in cycle {getattr(clear, 'done', None)}, "
                          f"planned for the header cycle {clear_done} of crossing 9")
        if 9 not in plan.empty:
            errors.append("stimulus: crossing 9 is not empty")
        before = counters_at(board, clear_done)
        zero = [name_of(offset) for offset in counter_offsets if offset not in STICKIES.values()
                and not before[offset] and (tag or offset != MAC_OP_COUNT)]
        if zero:
            errors.append(f"stimulus: model counters {zero} are zero before the clear")
        board.notes.append(f"clear in cycle {clear_done}, idle clear in cycle {getattr(idle_clear, 'done', None)}, "
                           f"relock at crossing {relock}")
        end_model = counters_at(board, board.recorder.cycles)
        differ = [name_of(offset) for offset, value in end_model.items() if value != board.result.registers[offset]]
        if differ:
            errors.append(f"testbench: counter replay differs from the model at the end for {differ}")

        def compare(ops, since, spec, label, model_mac):
            for op in ops:
                seen = completion(board, op)
                if seen is None:
                    errors.append(f"{op.label}: never completed")
                    continue
                value, slverr = seen
                cycle = op.done - 1
                model = counters_at(board, cycle)[op.addr]
                if slverr:
                    errors.append(f"{op.label}: PSLVERR on read")
                if (op.addr != MAC_OP_COUNT or model_mac) and value != model:
                    errors.append(f"{op.label}: read {value:#x} in cycle {op.done}, model {model:#x}")
                want = spec(op.addr, since, cycle, value)
                if want is not None and value != want:
                    errors.append(f"{op.label}: read {value:#x} in cycle {op.done}, {label} gives {want:#x}")

        def spec_after(counts, orbit_errors):
            def spec(offset, since, cycle, value):
                if offset in STICKIES.values():
                    return ALL_LINKS
                if offset == CROSSING_COUNT:
                    return len(headers_between(run, crossings, since, cycle))
                if offset == EMPTY_COUNT:
                    return len([n for n in headers_between(run, crossings, since, cycle) if n in plan.empty])
                if offset == ORBIT_ERROR_COUNT:
                    return orbit_errors
                if offset == MAC_OP_COUNT:
                    if not tag:
                        return 0
                    # Only crossings with work between the clear and the read can add operations
                    busy = [n for n, bc, start in crossings if start <= cycle and start + delay + 6 >= since]
                    if value > len(busy) * MAC_PER_CROSSING:
                        errors.append(f"MAC_OP_COUNT read {value} in cycle {cycle + 1}, at most "
                                      f"{len(busy) * MAC_PER_CROSSING} operations were issued since the "
                                      f"clear in cycle {since}")
                    return None
                return counts[offset]

            return spec

        compare(first, clear_done, spec_after(plan.counts(later, later - 1), 0), "the specification", False)
        compare(second, clear_done, spec_after(plan.counts(later, later + 3), 1), "the specification", False)
        for label, ops in (("after clear", first), ("after traffic", second)):
            shown = {name_of(op.addr): op.result for op in ops if op.addr < CRC_COUNT or op.addr % 0x80 < 8}
            board.notes.append(f"{label}: {shown}")

        # Idle clear and the count of whole crossings
        idle_done = getattr(idle_clear, "done", None)
        if idle_done is None:
            errors.append("clear while idle never completed")
        else:
            running = [n for n, bc, start in crossings if start <= idle_done < start + delay + 7]
            if running:
                errors.append(f"stimulus: crossings {running} still run at the idle clear in cycle {idle_done}")
            compare(idle_reads, idle_done, lambda offset, since, cycle, value: 0, "a clear with nothing running", True)
        count = len([n for n, bc, start in crossings if n >= relock])
        final = {}
        for cycle, addr, value, slverr in board.recorder.reads:
            final[addr & 0xFFC] = value
        want = {CROSSING_COUNT: count, MAC_OP_COUNT: MAC_PER_CROSSING * count if tag else 0, EMPTY_COUNT: 0,
                ORBIT_ERROR_COUNT: 0}
        board.notes.append(f"{count} crossings after the idle clear, final reads "
                           f"{ {name_of(offset): final.get(offset) for offset in want} }")
        if count < 4:
            errors.append(f"stimulus: only {count} crossings after the idle clear")
        for offset, value in want.items():
            if final.get(offset) != value:
                errors.append(f"{name_of(offset)} at the end read {final.get(offset)}, expected {value} "
                              f"for {count} crossings after the idle clear")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


# -----------------------------------------------------------------------------
# Address decode edges
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_address_decode(dut):
    tag = tag_build(dut)
    run = Scenario(tag, 36, skew=10, orbit=None, name="address_decode").finalize()
    rows = register_map(tag)
    every = range(LINKS)

    # Sticky flags and counters set, so an aliased clear would show
    for link in every:
        run.corrupt(link, 1)
        run.lose(link, 2, [0])
    run.extra_markers.add(run.marker_cycle(1) + 4)

    unmapped = []
    for offset in UNMAPPED + UNMAPPED_BYTE:
        unmapped.append(ApbOp(True, offset, 0xFFFFFFFF, label=f"write {offset:#05x}"))
        unmapped.append(ApbOp(False, offset, label=f"read {offset:#05x}"))
    values = {CONTROL: 0, ALIGN_DELAY: 0x2A, LINK_MASK: 0x00024011, SEED_THRESHOLD: 0x11F, VETO_FRACTION: 0xA5,
              TAG_SHIFT: 0x00060807, CRC_STICKY: 0, ALIGN_STICKY: 0, INCOMPLETE_STICKY: 0}
    for index in range(BIASES):
        values[TAG_BIAS + 4 * index] = (0x1357 * (index + 3)) & 0xFFFF
    for word in range(WEIGHT_WORDS):
        values[TAG_WEIGHT + 4 * word] = (0x01030507 * (word + 1) + 0x10204080) & 0xFFFFFFFF
    writable = [ApbOp(True, offset, value, label=f"write {name_of(offset)}") for offset, value in values.items()]
    read_only = [offset for offset, row in rows.items() if row[1] == "RO"]
    read_only = [offset for offset in read_only if offset < CRC_COUNT] + [
        base + 4 * link for base in LINK_COUNTERS.values() for link in (0, LINKS - 1)]
    protected = [ApbOp(True, offset, 0xFFFFFFFF, label=f"write {name_of(offset)}") for offset in read_only]
    # Writable registers go first, so a stray write to an unmapped address is not overwritten before the read-back
    ops = writable + unmapped + protected
    run.timed += timed(ops, run.start(3))
    end = run.start(3) + SPACING * len(ops) + 10
    if run.start(run.crossings - 1) < end:
        raise AssertionError(f"stimulus: accesses run to cycle {end}, past the last crossing")

    def check(board):
        errors = []
        for op in ops:
            seen = completion(board, op)
            if seen is None:
                errors.append(f"{op.label}: never completed")
                continue
            value, slverr = seen
            row = rows.get(op.addr)
            if row is None:
                want = 1
            elif op.write:
                want = int(row[1] == "RO" and (tag or not row[3]))
            else:
                want = 0
            if slverr != want:
                errors.append(f"{op.label}: PSLVERR {slverr}, expected {want}")
            if row is None and not op.write and value:
                board.notes.append(f"{op.label}: read data {value:#x} with PSLVERR")

        # Every mapped register at the final read-back
        final = {}
        for cycle, addr, value, slverr in board.recorder.reads:
            if cycle > end:
                final[addr] = (value, slverr)
        for offset, (name, access, reset, tag_only) in rows.items():
            if offset not in final:
                errors.append(f"{name}: not read back")
                continue
            value, slverr = final[offset]
            if slverr:
                errors.append(f"{name}: PSLVERR on read")
            if tag_only and not tag and value:
                errors.append(f"{name}: reads {value:#x} in the cluster build, expected zero")
            if access == "RW" and offset != CONTROL:
                want = values[offset] & field_mask(offset) if (tag or not tag_only) else 0
                if value != want:
                    errors.append(f"{name}: reads {value:#x} after the write of {values[offset]:#x}, "
                                  f"expected {want:#x}")
            if offset in STICKIES.values() and value != ALL_LINKS:
                errors.append(f"{name}: reads {value:#x} at the end, every link had an error")
            if offset in (ID, VERSION, BUILD) and value != reset:
                errors.append(f"{name}: reads {value:#x} after a write, expected {reset:#x}")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


def field_mask(offset):
    masks = {ALIGN_DELAY: 0x3F, LINK_MASK: ALL_LINKS, SEED_THRESHOLD: 0x1FF, VETO_FRACTION: 0xFF,
             TAG_SHIFT: 0x001F1F1F}
    if TAG_BIAS <= offset < TAG_BIAS + 4 * BIASES:
        return 0xFFFF
    if TAG_WEIGHT <= offset < TAG_WEIGHT + 4 * WEIGHT_WORDS:
        return 0xFFFFFFFF
    return masks[offset]


# -----------------------------------------------------------------------------
# Scoring before the first apply
# -----------------------------------------------------------------------------
def network_ops(rng):
    """A parameter set with mostly positive weights, so scores sit off 0 and 255."""
    weights = np.concatenate([rng.integers(-20, 48, 72), rng.integers(-12, 40, 144), rng.integers(8, 64, 4)])
    biases = np.concatenate([rng.integers(-200, 300, 8), rng.integers(-100, 200, 1)])
    ops = []
    for word in range(WEIGHT_WORDS):
        value = sum((int(weights[4 * word + lane]) & 0xFF) << (8 * lane) for lane in range(4))
        ops.append(ApbOp(True, TAG_WEIGHT + 4 * word, value, label=f"weight word {word}"))
    for index in range(BIASES):
        ops.append(ApbOp(True, TAG_BIAS + 4 * index, int(biases[index]) & 0xFFFF, label=f"bias {index}"))
    ops.append(ApbOp(True, TAG_SHIFT, 10 | (7 << 8) | (6 << 16), label="shift"))
    return ops


def network_params(ops):
    weights = np.zeros(WEIGHTS, np.int64)
    biases = np.zeros(BIASES, np.int64)
    shifts = (0, 0, 0)
    for op in ops:
        if not op.write:
            continue
        if TAG_WEIGHT <= op.addr < TAG_WEIGHT + WEIGHTS:
            word = (op.addr - TAG_WEIGHT) // 4
            for lane in range(4):
                if (op.strobe >> lane) & 1:
                    weights[4 * word + lane] = (op.data >> (8 * lane)) & 0xFF
        elif TAG_BIAS <= op.addr < TAG_BIAS + 4 * BIASES:
            biases[(op.addr - TAG_BIAS) // 4] = op.data & 0xFFFF
        elif op.addr == TAG_SHIFT:
            shifts = (op.data & 0x1F, (op.data >> 8) & 0x1F, (op.data >> 16) & 0x1F)
    return weights, biases, shifts


def expected_scores(run, n, link_mask, params):
    cfg = run.config_of(n)
    ecal, hcal = run.raw_map(n, link_mask)
    result = cluster(ecal[None], hcal[None], np.array([cfg["threshold"]]), np.array([cfg["fraction"]]))
    patch = patches(result["ecal"], result["hcal"], result["eta"][:, :TAG_JETS], result["phi"][:, :TAG_JETS])
    scores = np.asarray(network_score(patch, *params)).reshape(1, TAG_JETS)
    return [int(value) for value in np.where(result["valid"][:, :TAG_JETS], scores, 0)[0]]


def jet_map(n):
    base = quiet()
    for eta, phi, energy, spread in ((3, 2, 460, 0.45), (7, 8, 380, 0.35), (10, 13, 300, 0.5),
                                     (12, 4, 240, 0.3), (5, 15, 150, 0.4)):
        base = with_shower(base, eta, (phi + 3 * n) % 18, energy, spread=spread)
    return base


@cocotb.test()
async def test_scores_before_first_apply(dut):
    tag = tag_build(dut)
    orbit = 16
    run = Scenario(tag, 22, seed=7, skew=8, orbit=orbit, name="scores_before_first_apply")
    rng = np.random.default_rng(11)

    # Hold set ahead of the locking marker, parameters written behind it
    hold = ApbOp(True, CONTROL, APPLY_HOLD, label="hold")
    first_set = network_ops(rng)
    run.setup = [hold] + first_set + [ApbOp(True, SEED_THRESHOLD, 24, label="threshold")]
    run.finalize()
    for n in range(run.crossings):
        run.set_map(n, *jet_map(n))

    # More shadow writes in crossing 0, still held, then the release
    status = ApbOp(False, STATUS, label="status after held lock")
    second_set = [op for op in network_ops(rng) if op.addr < TAG_WEIGHT + 40]
    run.timed += timed([status] + second_set, run.start(0) + 2)
    release = ApbOp(True, CONTROL, 0, label="release")
    run.timed += timed([release], run.start(orbit // 2))
    run.change_config(orbit, threshold=24)
    params = network_params(first_set + second_set)
    if run.start(0) + 2 + SPACING * (len(second_set) + 1) > run.start(orbit // 2):
        raise AssertionError("stimulus: shadow writes run into the release")

    def check(board):
        errors = []
        if status.result is None:
            errors.append("STATUS read after the held lock never completed")
        else:
            if not status.result & STATUS_LOCKED or status.result & (STATUS_EPOCH | STATUS_HOLD):
                errors.append(f"STATUS after the held lock reads {status.result:#x}, expected LOCKED set, "
                              f"EPOCH and WEIGHT_HOLD clear")
        for op in [status] + second_set:
            errors += one_wait_state(board, op)
        scored = 0
        for n in range(run.crossings):
            frame = None
            want_cycle = run.start(n) + HEADER_DELAY[tag]
            for candidate in board.frames:
                if candidate[0] == want_cycle:
                    frame = candidate
            if frame is None:
                errors.append(f"crossing {n}: no frame")
                continue
            header = header_fields(frame[1][0])
            seen = [jet_fields(beat)["score"] for beat in frame[1][1:1 + TAG_JETS]]
            applied = n >= orbit
            if header["epoch"] != int(applied):
                errors.append(f"crossing {n}: EPOCH {header['epoch']}, expected {int(applied)}")
            if header["jet_count"] < TAG_JETS or header["empty"]:
                errors.append(f"stimulus: crossing {n} has {header['jet_count']} jets, EMPTY {header['empty']}")
            want = [0] * TAG_JETS
            if applied and tag:
                want = expected_scores(run, n, header["link_mask"], params)
                scored += sum(1 for value in want if 0 < value < 255)
            if seen != want:
                errors.append(f"crossing {n}: scores {seen}, expected {want} from the "
                              f"{'written' if applied else 'reset'} parameters")
        if tag and scored < 4:
            errors.append(f"stimulus: only {scored} scores of the written set are off 0 and 255")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


# -----------------------------------------------------------------------------
# Reset values
# -----------------------------------------------------------------------------
def reset_checks(board, ops, rows, label):
    errors = []
    for op in ops:
        seen = completion(board, op)
        if seen is None:
            errors.append(f"{label} {op.label}: never completed")
            continue
        value, slverr = seen
        name, access, reset, tag_only = rows[op.addr]
        if slverr:
            errors.append(f"{label} {name}: PSLVERR on read")
        if value != reset:
            errors.append(f"{label} {name}: read {value:#x}, reset value {reset:#x}")
    return errors


@cocotb.test()
async def test_reset_values(dut):
    tag = tag_build(dut)
    rows = register_map(tag)
    offsets = sorted(rows)
    power_up = timed(reads(offsets), RESET_CYCLES + 5)
    origin = CROSSING * (-(-(RESET_CYCLES + 5 + SPACING * len(offsets) + 40) // CROSSING) + 1)
    origin = max(origin, CROSSING * (-(-(RESET_CYCLES + 2 + HUNT_LIMIT + WINDOW_EARLY + 30) // CROSSING) + 1))
    run = Scenario(tag, 3, skew=10, orbit=None, origin=origin, name="reset_values")
    run.setup = list(power_up)
    run.finalize()

    # Non-reset values everywhere before a second reset
    values = {CONTROL: APPLY_HOLD, ALIGN_DELAY: 9, LINK_MASK: 0x20004, SEED_THRESHOLD: 40, VETO_FRACTION: 7,
              TAG_SHIFT: 0x00030405}
    for index in range(BIASES):
        values[TAG_BIAS + 4 * index] = 0x8001 + index
    for word in range(WEIGHT_WORDS):
        values[TAG_WEIGHT + 4 * word] = 0x80FF7F01 ^ word
    writes = [ApbOp(True, offset, value, label=f"write {name_of(offset)}") for offset, value in values.items()]
    run.timed += timed(writes, run.start(1))
    every = range(LINKS)
    for link in every:
        run.corrupt(link, 2)
        run.lose(link, 4, [0])
    run.extra_markers.add(run.marker_cycle(3) + 2)
    before = reads([SEED_THRESHOLD, CRC_STICKY, CRC_COUNT, CROSSING_COUNT, ORBIT_ERROR_COUNT], "before reset: ")
    before_cycle = max(run.start(1) + SPACING * len(writes), run.start(6)) + 4
    run.timed += timed(before, before_cycle)

    # Second reset between two frames, then every register again
    before_end = before_cycle + SPACING * len(before) + 6
    cut = -(-(before_end - run.start(0) - HEADER_DELAY[tag] - 8) // CROSSING)
    reset_first = run.start(cut) + HEADER_DELAY[tag] + 8
    reset_last = reset_first + 6
    run.reset(reset_first, reset_last)
    after = timed(reads(offsets), reset_last + 4)
    run.timed += after
    reads_end = reset_last + 4 + SPACING * len(after) + 10
    relock = max(reads_end, reset_last + 2 + HUNT_LIMIT + WINDOW_EARLY + 10)
    run.lock(-(-(relock - run.origin) // CROSSING) + 1)

    def check(board):
        errors = reset_checks(board, power_up, rows, "after power-up reset:")
        errors += reset_checks(board, after, rows, "after second reset:")
        want_before = {SEED_THRESHOLD: 40, CRC_STICKY: ALL_LINKS, CRC_COUNT: 1}
        for op in before:
            if op.addr in want_before and op.result != want_before[op.addr]:
                errors.append(f"stimulus: {op.label} read {op.result}, expected {want_before[op.addr]:#x}")
            elif op.addr in (CROSSING_COUNT, ORBIT_ERROR_COUNT) and not op.result:
                errors.append(f"stimulus: {op.label} read zero")
        for op in writes:
            seen = completion(board, op)
            if seen is None or seen[1]:
                errors.append(f"{op.label}: completion {seen}, expected no PSLVERR")
        last_read = max((getattr(op, "done", None) or 0) for op in after)
        if last_read >= run.marker_cycle(run.segments[-1]["first"]):
            errors.append(f"stimulus: reads after reset ran to cycle {last_read}, past the relock marker")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


# -----------------------------------------------------------------------------
# Wait states of every register kind
# -----------------------------------------------------------------------------
def exact_response(board, op, slverr):
    """One wait state and the given PSLVERR."""
    errors = one_wait_state(board, op)
    seen = completion(board, op)
    if seen is not None and seen[1] != slverr:
        errors.append(f"{op.label}: PSLVERR {seen[1]}, expected {slverr}")
    return errors


@cocotb.test()
async def test_wait_states_every_kind(dut):
    tag = tag_build(dut)
    run = Scenario(tag, 16, skew=10, orbit=None, name="wait_states_every_kind").finalize()

    # Reads and writes of each kind, with the PSLVERR the map gives
    unmapped = [0x00C, 0x03C, 0x148, 0x4DC, 0xFFC]
    cases = [(ApbOp(False, offset), 0) for offset in
             (ID, VERSION + 2, BUILD, CONTROL, ALIGN_DELAY, STATUS, LINK_MASK, SEED_THRESHOLD, VETO_FRACTION,
              TAG_SHIFT, CRC_STICKY, INCOMPLETE_STICKY, CROSSING_COUNT, ORBIT_ERROR_COUNT, MAC_OP_COUNT,
              CRC_COUNT + 4 * 17, ALIGN_COUNT, INCOMPLETE_COUNT + 4 * 9, TAG_BIAS + 4 * 8,
              TAG_WEIGHT + 4 * (WEIGHT_WORDS - 1))]
    cases += [(ApbOp(True, offset, value), 0) for offset, value in
              ((CONTROL, 0), (ALIGN_DELAY, 0), (LINK_MASK, 0), (SEED_THRESHOLD + 1, 16), (VETO_FRACTION, 64),
               (TAG_SHIFT, 0), (CRC_STICKY, ALL_LINKS), (ALIGN_STICKY, 0), (TAG_BIAS, 0), (TAG_WEIGHT + 4 * 7, 0))]
    cases += [(ApbOp(True, offset, 0xFFFFFFFF), int(tag or offset != MAC_OP_COUNT)) for offset in
              (ID, BUILD, STATUS, CROSSING_COUNT, MAC_OP_COUNT, ALIGN_COUNT + 4 * 5)]
    cases += [(ApbOp(False, offset), 1) for offset in unmapped]
    cases += [(ApbOp(True, offset, 0xFFFFFFFF), 1) for offset in unmapped]
    for op, slverr in cases:
        kind = "write" if op.write else "read"
        op.label = f"{kind} {name_of(op.addr, tag)} at {op.addr:#05x}"
    ops = [op for op, _ in cases]
    run.timed += timed(ops, run.start(2))

    def check(board):
        errors = []
        for op, slverr in cases:
            errors += exact_response(board, op, slverr)
        identity = completion(board, ops[0])
        if identity is None or identity[0] != 0x504A5450:
            errors.append(f"ID read {identity}, expected 0x504a5450")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


# -----------------------------------------------------------------------------
# Byte strobes of every writable kind
# -----------------------------------------------------------------------------
def lanes(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


def settle_counters(run, cycle):
    """Resync, clear the counters with no crossing running, and lock again.

    The model counts MAC_OP_COUNT at the header, so a clear in traffic leaves
    the final read-back of that counter unmodelled until a clear while idle.
    """
    run.resync(cycle)
    clear = ApbOp(True, CONTROL, COUNTER_CLEAR, cycle=cycle + DRAIN + 20, label="clear while idle")
    run.timed.append(clear)
    return run.lock(-(-(cycle + DRAIN + 30 - run.origin) // CROSSING))


@cocotb.test()
async def test_byte_strobes_every_kind(dut):
    tag = tag_build(dut)
    run = Scenario(tag, 6, skew=10, orbit=None, name="byte_strobes_every_kind").finalize()

    # CRC errors on a link of each byte lane of the sticky flags
    sticky_links = (3, 9, 17)
    for link in sticky_links:
        run.corrupt(link, 2)

    # (offset, field bits, tag register, [(data, strobe)]), ending on the values the relock applies
    fields = [
        (ALIGN_DELAY, 0x3F, False, [(0x2A, 0xF), (0x15, 0x0), (0xFFFFFF15, 0xE), (0x15, 0x1), (0xFFFFFF00, 0x1)]),
        (LINK_MASK, ALL_LINKS, False, [(ALL_LINKS, 0xF), (0, 0x2), (0, 0x4), (0xFFFFFFFF, 0x4), (0, 0x1),
                                       (0, 0xF)]),
        (SEED_THRESHOLD, 0x1FF, False, [(16, 0xF), (0x1FF, 0x2), (0, 0x1), (0xFFFFFE10, 0xD), (16, 0x3)]),
        (VETO_FRACTION, 0xFF, False, [(64, 0xF), (0xFFFFFF00, 0xE), (0x12, 0x1), (0xFFFF0040, 0x1)]),
        (TAG_SHIFT, 0x001F1F1F, True, [(0x00060807, 0xF), (0x001F1F1F, 0x2), (0x00010000, 0x4), (0, 0x1),
                                       (0xFF000000, 0x8)]),
        (TAG_BIAS + 4 * 8, 0xFFFF, True, [(0x1234, 0xF), (0xABCD, 0x2), (0xFFFF00EF, 0x1), (0xFFFFFFFF, 0xC)]),
        (TAG_WEIGHT + 4 * (WEIGHT_WORDS - 1), 0xFFFFFFFF, True,
         [(0x11223344, 0xF), (0xAABBCCDD, 0x5), (0x99887766, 0xA), (0, 0x0)]),
    ]
    ops = []
    want = {}
    for offset, bits, tag_only, writes in fields:
        value = 0
        for data, strobe in writes:
            value = ((value & ~lanes(strobe)) | (data & lanes(strobe))) & bits
            write = ApbOp(True, offset, data, strobe=strobe,
                          label=f"{name_of(offset)} write {data:#x} strobe {strobe:#x}")
            read = ApbOp(False, offset, label=f"{name_of(offset)} after {data:#x} strobe {strobe:#x}")
            ops += [write, read]
            want[read] = value if (tag or not tag_only) else 0

    # CONTROL fields sit in lane 0, so a write without that lane does nothing
    counter = CRC_COUNT + 4 * sticky_links[0]
    control = [
        (ApbOp(True, CONTROL, APPLY_HOLD, strobe=0xE, label="APPLY_HOLD without lane 0"), CONTROL, 0),
        (ApbOp(True, CONTROL, APPLY_HOLD, strobe=0x1, label="APPLY_HOLD in lane 0"), CONTROL, APPLY_HOLD),
        (ApbOp(True, CONTROL, 0, strobe=0xE, label="hold off without lane 0"), CONTROL, APPLY_HOLD),
        (ApbOp(True, CONTROL, COUNTER_CLEAR | RESYNC, strobe=0xE, label="clear and resync without lane 0"),
         counter, 1),
        (ApbOp(True, CONTROL, COUNTER_CLEAR, strobe=0x0, label="clear without lanes"), counter, 1),
        (ApbOp(True, CONTROL, COUNTER_CLEAR, strobe=0x1, label="clear in lane 0"), counter, 0),
        (ApbOp(True, CONTROL, 0, strobe=0x1, label="hold off in lane 0"), CONTROL, 0),
    ]
    for write, offset, value in control:
        read = ApbOp(False, offset, label=f"{name_of(offset)} after {write.label}")
        ops += [write, read]
        want[read] = value

    # Write 1 to clear, lane by lane
    every = sum(1 << link for link in sticky_links)
    sticky = [(0x3FFFF, 0x2), (0x3FFFF, 0x0), (0xFFFFFFF7, 0x1), (0x3FFFF, 0x4), (0x3FFFF, 0x1)]
    value = every
    first = ApbOp(False, CRC_STICKY, label="CRC_STICKY before the clears")
    ops.append(first)
    want[first] = value
    for data, strobe in sticky:
        value &= ~(data & lanes(strobe))
        write = ApbOp(True, CRC_STICKY, data, strobe=strobe, label=f"CRC_STICKY clear {data:#x} strobe {strobe:#x}")
        read = ApbOp(False, CRC_STICKY, label=f"CRC_STICKY after {data:#x} strobe {strobe:#x}")
        ops += [write, read]
        want[read] = value

    run.timed += timed(ops, run.start(5))
    end = run.start(5) + SPACING * len(ops) + 4
    settle_counters(run, end)

    def check(board):
        errors = []
        for op in ops:
            seen = completion(board, op)
            if seen is None:
                errors.append(f"{op.label}: never completed")
            elif seen[1]:
                errors.append(f"{op.label}: PSLVERR")
            elif op in want and seen[0] != want[op]:
                errors.append(f"{op.label}: read {seen[0]:#x}, expected {want[op]:#x}")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


# -----------------------------------------------------------------------------
# Meetings of the counters and sticky flags not swept elsewhere
# -----------------------------------------------------------------------------
LOST_LINK = 4
CRC_LINK = 9
ALIGN_LINK = 13
MEETING_OFFSETS = [6, 2, 18, 1, 11, 0, 7, 15, 3, 12, 9, 5, 16, 8, 4, 10, 14, 13]


def count_between(times, low, high):
    return sum(1 for time in times if low < time < high)


@cocotb.test()
async def test_counter_meetings(dut):
    tag = tag_build(dut)
    run = Scenario(tag, 6, skew=MEETING_OFFSETS, orbit=None, name="counter_meetings").finalize()
    lost_last = 26
    delay = HEADER_DELAY[tag]

    def word13(link, n):
        return run.origin + CROSSING * n - int(run.offsets[link]) + 13

    # Incomplete frames, CRC errors and alignment errors, with their record cycles
    lost = {n: word13(LOST_LINK, n) + 2 for n in (3, 5, 7, 9, 11, 24, lost_last)}
    crc = {n: word13(CRC_LINK, n) + 2 for n in (18, 20)}
    align = {n: run.start(n) + 15 for n in (22, 24)}
    for n in lost:
        run.lose(LOST_LINK, n, [5])
    for n in crc:
        run.corrupt(CRC_LINK, n)
    for n in align:
        run.wrong_bc(ALIGN_LINK, n, (run.bc(n) + 2050) % 4096)

    # Off-phase markers, each an orbit error recorded two cycles later
    markers = [run.marker_cycle(13) + 5, run.marker_cycle(15) + 5, run.marker_cycle(21) + 6,
               run.marker_cycle(27) + 9]
    run.extra_markers.update(markers)
    orbit_records = [marker + 2 for marker in markers]
    bit = 1 << LOST_LINK
    cases = []

    def plan(write_done, ops, checks):
        """A write completing in the given cycle, then reads held to their cycles."""
        write = ops[0]
        write.cycle = write_done - 2
        run.timed.append(write)
        for read in ops[1:]:
            run.timed.append(read)
        cases.append((write, write_done, ops[1:], checks))

    # Write 1 to clear against an incomplete frame: set wins in its cycle, the clear wins a cycle later
    plan(lost[3], [ApbOp(True, INCOMPLETE_STICKY, bit, label="clear in the record cycle"),
                   ApbOp(False, INCOMPLETE_STICKY, cycle=lost[3] + 4, label="sticky after the meeting")],
         [bit])
    plan(lost[5] + 1, [ApbOp(True, INCOMPLETE_STICKY, bit, label="clear a cycle after the record"),
                       ApbOp(False, INCOMPLETE_STICKY, cycle=lost[5] + 4, label="sticky after the later clear")],
         [0])

    # A sticky read in its set cycle returns the flag as it was
    sticky_reads = [ApbOp(False, INCOMPLETE_STICKY, cycle=lost[7] - 1, label="sticky read in the set cycle"),
                    ApbOp(False, INCOMPLETE_STICKY, cycle=lost[7] + 2, label="sticky read after the set")]
    run.timed += sticky_reads

    # COUNTER_CLEAR acts a cycle after its write: in the record cycle it wins, a cycle earlier it does not
    plan(lost[9] - 1, [ApbOp(True, CONTROL, COUNTER_CLEAR, label="clear meeting an incomplete frame"),
                       ApbOp(False, INCOMPLETE_COUNT + 4 * LOST_LINK, cycle=lost[9] + 2,
                             label="INCOMPLETE_COUNT after the meeting")], [0])
    plan(lost[11] - 2, [ApbOp(True, CONTROL, COUNTER_CLEAR, label="clear before an incomplete frame"),
                        ApbOp(False, INCOMPLETE_COUNT + 4 * LOST_LINK, cycle=lost[11] + 2,
                              label="INCOMPLETE_COUNT after the earlier clear")], [1])
    plan(orbit_records[0] - 1, [ApbOp(True, CONTROL, COUNTER_CLEAR, label="clear meeting an orbit error"),
                                ApbOp(False, ORBIT_ERROR_COUNT, cycle=orbit_records[0] + 2,
                                      label="ORBIT_ERROR_COUNT after the meeting")], [0])
    plan(orbit_records[1] - 2, [ApbOp(True, CONTROL, COUNTER_CLEAR, label="clear before an orbit error"),
                                ApbOp(False, ORBIT_ERROR_COUNT, cycle=orbit_records[1] + 2,
                                      label="ORBIT_ERROR_COUNT after the earlier clear")], [1])
    clears = [cycle + 1 for write, cycle, reads, checks in cases if write.addr == CONTROL]

    # Reads whose first access cycle is the cycle of an increment
    headers = [run.start(n) + delay for n in range(lost_last + 1)]
    increments = [
        (CROSSING_COUNT, headers[19], headers),
        (CRC_COUNT + 4 * CRC_LINK, crc[20], list(crc.values())),
        (ORBIT_ERROR_COUNT, orbit_records[2], orbit_records),
        (ALIGN_COUNT + 4 * ALIGN_LINK, align[24], list(align.values())),
        (INCOMPLETE_COUNT + 4 * LOST_LINK, lost[lost_last], list(lost.values())),
    ]
    counter_reads = []
    for offset, cycle, times in increments:
        pair = [ApbOp(False, offset, cycle=cycle - 1, label=f"{name_of(offset)} read in its increment cycle"),
                ApbOp(False, offset, cycle=cycle + 2, label=f"{name_of(offset)} read after the increment")]
        run.timed += pair
        counter_reads.append((offset, times, pair))
    planned = sorted(op.cycle for op in run.timed)
    if any(later - earlier < SPACING for earlier, later in zip(planned, planned[1:])):
        raise AssertionError(f"stimulus: planned accesses overlap at cycles {planned}")
    settle_counters(run, run.start(lost_last + 1) + 3)

    def check(board):
        errors = []
        for write, done, reads, values in cases:
            if completed(write) != done:
                errors.append(f"stimulus: {write.label} completed in cycle {completed(write)}, planned {done}")
            for read, value in zip(reads, values):
                errors += one_wait_state(board, read)
                if read.result != value:
                    errors.append(f"{read.label}: read {read.result}, expected {value}")
        for read, value in zip(sticky_reads, (0, bit)):
            errors += one_wait_state(board, read)
            if read.result != value:
                errors.append(f"{read.label}: read {read.result}, expected {value}")
        for offset, times, pair in counter_reads:
            for read in pair:
                errors += one_wait_state(board, read)
                first = read.cycle + 1
                floor = max([clear for clear in clears if clear < first], default=-1)
                want = count_between(times, floor, first)
                model = counters_at(board, first)[offset]
                if read.result != want:
                    errors.append(f"{read.label}: read {read.result} in cycle {completed(read)}, "
                                  f"the specification gives {want}")
                if model != want:
                    errors.append(f"model: {read.label} gives {model}, the specification {want}")
            if pair[1].result != pair[0].result + 1:
                errors.append(f"stimulus: {name_of(offset)} reads {pair[0].result} and {pair[1].result} "
                              f"around its increment")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


# -----------------------------------------------------------------------------
# Accesses around reset
# -----------------------------------------------------------------------------
RESET_LENGTH = 6


@cocotb.test()
async def test_access_around_reset(dut):
    tag = tag_build(dut)
    run = Scenario(tag, 8, skew=10, orbit=None, name="access_around_reset").finalize()

    # (label, access, setup cycle after the first reset cycle)
    cases = [("read set up in reset", ApbOp(False, SEED_THRESHOLD), 2),
             ("read in the first cycle after reset", ApbOp(False, SEED_THRESHOLD), RESET_LENGTH),
             ("write in the first cycle after reset", ApbOp(True, VETO_FRACTION, 0x2B), RESET_LENGTH),
             ("read in the second cycle after reset", ApbOp(False, SEED_THRESHOLD), RESET_LENGTH + 1)]
    resets = []
    readback = None
    crossing = 4
    for label, op, offset in cases:
        first = run.start(crossing) + HEADER_DELAY[tag] + 8
        last = first + RESET_LENGTH
        resets.append((first, last))
        run.burst(first - 20, [ApbOp(True, SEED_THRESHOLD, 50, label="threshold before reset")])
        run.reset(first, last)
        op.label = label
        op.cycle = first + offset
        run.timed.append(op)
        if op.write:
            readback = ApbOp(False, VETO_FRACTION, cycle=last + 12, label="fraction after the first write")
            run.timed.append(readback)
        relock = run.lock(-(-(last + 2 + HUNT_LIMIT + WINDOW_EARLY + 10 - run.origin) // CROSSING) + 1)
        run.change_config(relock, fraction=0x2B if op.write else 64)
        crossing = relock + 2

    def check(board):
        errors = []
        for (label, op, offset), (first, last) in zip(cases, resets):
            seen = completion(board, op)
            if seen is None:
                errors.append(f"{label}: never completed")
                continue
            done = completed(op)
            if offset <= RESET_LENGTH and done <= max(op.cycle + 2, last + 2):
                errors.append(f"{label}: set up in cycle {op.cycle}, apb_pready high in cycle {done}, without "
                              f"extra wait states after the reset released two edges after cycle {last}")
            if offset > RESET_LENGTH:
                errors += one_wait_state(board, op)
            if seen[1]:
                errors.append(f"{label}: PSLVERR")
            if not op.write and seen[0] != 16:
                errors.append(f"{label}: read {seen[0]}, the reset value is 16")
            ready = [cycle for cycle in range(first + 1, last + 2) if board.recorder.pready[cycle]]
            if ready:
                errors.append(f"apb_pready high in reset at cycles {ready}")
        if readback is None or readback.result != 0x2B:
            errors.append(f"VETO_FRACTION after the write in the first cycle reads {readback and readback.result}")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


# -----------------------------------------------------------------------------
# Weight hold window
# -----------------------------------------------------------------------------
HOLD_ORBIT = 8
HOLD_POLL_FIRST = 1
HOLD_POLL_LAST = 52
HOLD_LIMIT = 48


@cocotb.test()
async def test_hold_window_edges(dut):
    tag = tag_build(dut)
    applies = [HOLD_ORBIT * index for index in range(1, 10)]
    run = Scenario(tag, applies[-1] + 6, skew=10, orbit=HOLD_ORBIT, name="hold_window_edges").finalize()

    # STATUS in every cycle of the window, over three applies at shifted phases
    polls = []
    for phase, n in enumerate(applies[:3]):
        start = run.start(n)
        for first in range(HOLD_POLL_FIRST + phase, HOLD_POLL_LAST + 1, SPACING):
            op = ApbOp(False, STATUS, cycle=start + first - 1, label=f"STATUS at s(0) + {first}")
            polls.append((first, op))
            run.timed.append(op)

    # Other accesses inside the window are never held
    start = run.start(applies[3])
    free = [ApbOp(False, STATUS, label="STATUS in the window"),
            ApbOp(True, SEED_THRESHOLD, 16, label="threshold write in the window"),
            ApbOp(False, TAG_WEIGHT + 8, label="weight read in the window"),
            ApbOp(True, TAG_BIAS + 4, 0x0123, label="bias write in the window"),
            ApbOp(True, CONTROL, 0, label="CONTROL write in the window"),
            ApbOp(False, CRC_COUNT, label="counter read in the window")]
    run.timed += timed(free, start + 1)

    # Weight writes whose first access cycle is at the given offset from s(0)
    weights = [(applies[3], 20), (applies[4], 0), (applies[5], 44), (applies[6], 46), (applies[7], 47),
               (applies[8], 48)]
    held = []
    for index, (n, first) in enumerate(weights):
        op = ApbOp(True, TAG_WEIGHT + 4 * (index + 3), 0x05F0_7F81 + index, cycle=run.start(n) + first - 1,
                   label=f"weight write at s(0) + {first} of crossing {n}")
        held.append((n, first, op))
        run.timed.append(op)

    def check(board):
        errors = []
        bits = {}
        for first, op in polls:
            errors += exact_response(board, op, 0)
            if op.result is not None:
                bits[first] = (op.result >> 3) & 1
        closed = sorted(first for first, bit in bits.items() if not bit)
        close = closed[0] if closed else None
        board.notes.append(f"STATUS.WEIGHT_HOLD from s(0) + {HOLD_POLL_FIRST} on: "
                           + "".join(str(bits.get(first, "-")) for first in range(HOLD_POLL_FIRST,
                                                                                   HOLD_POLL_LAST + 1)))
        if tag:
            if close is None or close > HOLD_LIMIT:
                errors.append(f"WEIGHT_HOLD still set {HOLD_LIMIT} cycles after s(0)")
                return errors
            if any(bits[first] != int(first < close) for first in bits):
                errors.append(f"WEIGHT_HOLD is not set from s(0) to one window close, closed first at s(0) + {close}")
        elif closed != sorted(bits):
            errors.append("WEIGHT_HOLD set in the cluster build")
        for op in free:
            errors += exact_response(board, op, 0)
        status = free[0].result
        if status is not None and (status >> 3) & 1 != tag:
            errors.append(f"STATUS in the window reads {status:#x}")
        for n, first, op in held:
            done = completed(op)
            want = run.start(n) + max(first, close) + 1 if tag else op.cycle + 2
            if done != want:
                errors.append(f"{op.label}: apb_pready high in cycle {done}, expected {want} "
                              f"(s(0) + {want - run.start(n)})")
            seen = completion(board, op)
            if seen is not None and seen[1]:
                errors.append(f"{op.label}: PSLVERR")
        return errors

    run.checks.append(check)
    await run_registers(dut, run)


# -----------------------------------------------------------------------------
# Shadow writes at the apply edge, and RESYNC meeting a marker
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_shadow_write_apply_edges(dut):
    tag = tag_build(dut)
    run = Scenario(tag, 52, skew=10, orbit=16, name="shadow_write_apply_edges").finalize()

    # LINK_MASK done in s(16) - 1 is applied at 16, done in s(32) waits for the apply at 48
    early = ApbOp(True, LINK_MASK, 1 << 5, label="mask done in s(0) - 1")
    late = ApbOp(True, LINK_MASK, 1 << 7, label="mask done in s(0)")
    run.burst(run.start(16) - 3, [early])
    run.burst(run.start(32) - 2, [late])
    run.change_config(16, mask=1 << 5)
    run.change_config(48, mask=1 << 7)

    def check(board):
        errors = []
        for op, done in ((early, run.start(16) - 1), (late, run.start(32))):
            if completed(op) != done:
                errors.append(f"stimulus: {op.label} completed in cycle {completed(op)}, planned {done}")
        return errors

    run.checks.append(check)
    run.checks.append(expect_headers({15: {"link_mask": 0}, 16: {"link_mask": 1 << 5, "epoch": 0},
                                      32: {"link_mask": 1 << 5, "epoch": 1}, 47: {"link_mask": 1 << 5},
                                      48: {"link_mask": 1 << 7, "epoch": 0}}))
    await run_registers(dut, run)


@cocotb.test()
async def test_resync_meets_marker(dut):
    tag = tag_build(dut)
    run = Scenario(tag, 6, skew=10, orbit=None, name="resync_meets_marker").finalize()

    # An off-phase marker is an orbit error, and one in the cycle of the resync write is dropped
    done = run.start(4) + 5
    run.resync(done - 2)
    run.extra_markers.update({done - 21, done})
    count = ApbOp(False, ORBIT_ERROR_COUNT, cycle=done + 3, label="ORBIT_ERROR_COUNT after the resync")
    run.timed.append(count)
    run.lock(-(-(done + DRAIN + 10 - run.origin) // CROSSING))

    def check(board):
        errors = []
        resync = [op for op in run.timed if op.label == "resync"][0]
        if completed(resync) != done:
            errors.append(f"stimulus: resync completed in cycle {completed(resync)}, planned {done}")
        if count.result != 1:
            errors.append(f"ORBIT_ERROR_COUNT reads {count.result} after the resync, one marker is an error and "
                          f"the marker in the resync cycle is dropped")
        return errors

    run.checks.append(check)
    run.checks.append(expect_final_orbit_errors(1))
    await run_registers(dut, run)


def expect_final_orbit_errors(value):
    def check(board):
        reads = [read for cycle, addr, read, slverr in board.recorder.reads if (addr & 0xFFC) == ORBIT_ERROR_COUNT]
        if not reads or reads[-1] != value:
            return [f"ORBIT_ERROR_COUNT read back {reads[-1:] or None}, expected {value}"]
        return []

    return check



# -----------------------------------------------------------------------------
# Reads whose PWDATA changes within the transfer
# -----------------------------------------------------------------------------
FIRST_ACCESS = 20


@cocotb.test()
async def test_read_pwdata_changes(dut):
    tag = tag_build(dut)
    timebase, bus = await start_pins(dut)
    watchdog = cocotb.start_soon(cycle_watchdog(dut, 2000))
    await timebase.at_sample(FIRST_ACCESS)
    last_weight = TAG_WEIGHT + 4 * (WEIGHT_WORDS - 1)
    written = {ALIGN_DELAY: 0x2A, SEED_THRESHOLD: 0x11F, CONTROL: APPLY_HOLD, last_weight: 0x80FF7F01}
    expected = {ID: 0x504A5450, ALIGN_DELAY: 0x2A, SEED_THRESHOLD: 0x11F, CONTROL: APPLY_HOLD, CRC_STICKY: 0,
                CROSSING_COUNT: 0, CRC_COUNT + 4 * (LINKS - 1): 0, last_weight: 0x80FF7F01 if tag else 0}
    errors = await read_with_changing_pwdata(bus, written, {offset: (value, 1) for offset, value in expected.items()},
                                             UNMAPPED[5], name_of)
    watchdog.cancel()
    if errors:
        raise AssertionError(f"{len(errors)} mismatches\n" + "\n".join(errors))
