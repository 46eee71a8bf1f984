# =============================================================================
# test_top_registers.py : counter clear, address decode and reset values
# =============================================================================
import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, Timer

from common import counters_at, quiet, tag_build, with_shower
from pjt_model import cluster, network_score, patches
from pjt_tb import Scenario, run_scenario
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
        VERSION: ("VERSION", "RO", 0x00010000, False),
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
