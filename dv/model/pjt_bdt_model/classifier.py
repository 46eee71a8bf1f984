# =============================================================================
# classifier.py : cycle model of inputs, timer, registers and decision beats
# =============================================================================
import bisect
from dataclasses import dataclass, field

import numpy as np

from . import registers as regs
from .features import JETS, feature_vectors, unpack_jets
from .registers import Registers, decode, reset_bank, strobe_mask
from .trees import LEAF_WORD, NODES, Ensemble, decisions, engine_sums, tree_sums, walk

CROSSING_CLOCKS = 14
SLOTS = 4
BC_MODULO = 4096
ORBIT_MIN_BC = 8
DRAIN_CYCLES = 80
FRAME_BEATS = 7
CHECK_CLOCK = 7
LAST_BEAT_CYCLE = 4
SCORE_MASK = 0xFFFFFF

# Events reach counters and sticky flags two cycles after a framing error
# or a marker, and one cycle after the verdict
FRAMING_RECORD = 2
ORBIT_RECORD = 2
VERDICT_RECORD = 1
COUNTER_CLEAR_DELAY = 1


def latency(inputs, engines):
    """Cycles from the last beat of the latest unmasked input to the decision beat."""
    if engines == 1:
        column = 0
    elif engines <= 3:
        column = 1
    elif engines <= 7:
        column = 2
    else:
        column = 3
    return (39 if inputs <= 4 else 41) + column


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
@dataclass
class ApbAccess:
    setup_cycle: int
    write: bool
    addr: int
    wdata: int = 0
    strb: int = 0xF


@dataclass
class Record:
    num_inputs: int
    in_valid: np.ndarray
    in_data: np.ndarray
    orbit_marker: np.ndarray
    rst_n: np.ndarray
    apb: list


@dataclass
class Crossing:
    """One started crossing as the read side and the score see it."""

    start: int
    bc: int
    orbit_start: bool
    epoch: int
    bank: regs.Bank
    table_key: int = None
    first_ok: int = 0
    jets: list = field(default_factory=list, repr=False)
    verdict: bool = False
    bad_mask: int = 0
    align_mask: int = 0
    upstream_mask: int = 0
    empty: bool = False
    beat_cycle: int = 0
    emitted: bool = False
    features: np.ndarray = field(default=None, repr=False)
    engine_sums: list = field(default_factory=list)
    score: int = 0
    decision: int = 0
    table_complete: bool = True
    data: int = 0

    @property
    def disabled(self):
        return not self.bank.enable


@dataclass
class Result:
    """Beats and APB responses, with the model's view for tests.

    beats is (cycle, data) per decision beat inside the record. apb is
    (ready_cycle, prdata, pslverr) per access; ready_cycle is None for an
    access that does not complete inside the record, and prdata is None for
    a read of a tree table word never written since the start. crossings
    lists every started crossing; registers maps each mapped word address
    (tree table excluded) to what a read in the cycle after the record
    returns; applies is (cycle, epoch) per apply; events is (cycle, kind,
    index) per counter increment, including those lost to a clear.
    """

    beats: list
    apb: list
    crossings: list = field(default_factory=list)
    registers: dict = field(default_factory=dict)
    applies: list = field(default_factory=list)
    events: list = field(default_factory=list)
    ensemble: Ensemble = None


# -----------------------------------------------------------------------------
# Reset map
# -----------------------------------------------------------------------------
def reset_cycles(rst_n):
    """Cycles the block spends in reset.

    The synchronized reset is released two edges after rst_n rises, so a
    cycle is in reset when rst_n is low in it or in either of the two cycles
    before. Every cycle before the first low rst_n counts as reset, because
    the state is unknown until then.
    """
    low = ~np.asarray(rst_n, dtype=bool)
    in_reset = low.copy()
    in_reset[1:] |= low[:-1]
    in_reset[2:] |= low[:-2]
    first = np.flatnonzero(low)
    in_reset[: first[0] if first.size else low.size] = True
    return in_reset


class Slot:
    __slots__ = ("tag", "tag_valid", "good", "empty", "jets")

    def __init__(self):
        self.tag = 0
        self.tag_valid = False
        self.good = False
        self.empty = False
        self.jets = [0] * JETS


class Receiver:
    __slots__ = ("waiting", "run", "slot", "jet_count", "valid_bits")

    def __init__(self):
        self.waiting = True
        self.run = 0
        self.slot = 0
        self.jet_count = 0
        self.valid_bits = []


# -----------------------------------------------------------------------------
# Classifier
# -----------------------------------------------------------------------------
class Classifier:
    def __init__(self, num_inputs=4, num_engines=4):
        if not 2 <= num_inputs <= 8 or not 1 <= num_engines <= 8:
            raise ValueError(f"unsupported size ({num_inputs}, {num_engines})")
        self.inputs = num_inputs
        self.engines = num_engines
        self.latency = latency(num_inputs, num_engines)
        self.registers = Registers(num_inputs, num_engines)

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------
    def reset(self):
        self.registers.reset()
        bank = reset_bank(self.inputs)
        self.banks = [bank, bank]
        self.epoch = 0
        self.buffers = [[Slot() for _ in range(SLOTS)] for _ in range(self.inputs)]
        self.receivers = [Receiver() for _ in range(self.inputs)]
        self.pending_writes = []
        self.reading = []

        # Timer
        self.locked = False
        self.lock_marker = None
        self.lock_target = None
        self.pending_target = None
        self.next_start = None
        self.next_bc = 0
        self.delay = 0
        self.drain_start = -1
        self.drain_end = -2

        # Access in flight is taken again after reset
        self.take_cycle = None

    # -------------------------------------------------------------------------
    # Status and table rule
    # -------------------------------------------------------------------------
    def table_idle(self):
        return not (self.registers.shadow.enable or self.banks[0].enable or self.banks[1].enable)

    def draining(self, cycle):
        return self.drain_start <= cycle <= self.drain_end

    def status(self, cycle):
        locked = self.locked or self.lock_target == cycle
        pending = (self.lock_target is not None and self.lock_target > cycle) or (
            self.pending_target is not None and self.pending_target > cycle
        )
        # A crossing 0 that starts in this cycle counts, with its apply
        orbit_start = self.lock_target == cycle or (
            self.locked and self.next_start == cycle and self.pending_target == cycle
        )
        epoch, enable = self.epoch, self.banks[self.epoch].enable
        if orbit_start and not self.registers.apply_hold:
            epoch, enable = epoch ^ 1, self.registers.shadow.enable
        return (
            int(locked)
            | int(self.draining(cycle)) << 1
            | int(pending) << 2
            | int(self.table_idle()) << 3
            | int(enable) << 4
            | epoch << 5
        )

    # -------------------------------------------------------------------------
    # Crossing timer
    # -------------------------------------------------------------------------
    def sample_delay(self, cycle):
        if self.lock_marker is not None and self.lock_target is None:
            self.delay = self.registers.align_delay
            self.lock_target = cycle + self.delay

    def timer(self, cycle, marker):
        start = None
        if self.lock_target == cycle:
            self.locked = True
            self.lock_marker = None
            self.lock_target = None
            start = (0, True)
        elif self.locked and self.next_start == cycle:
            if self.pending_target == cycle:
                self.pending_target = None
                start = (0, True)
            else:
                start = (self.next_bc, False)
        if start is not None:
            self.start_crossing(cycle, *start)

        if not marker or self.draining(cycle):
            return
        if not self.locked:
            if self.lock_marker is None and self.lock_target is None:
                self.lock_marker = cycle
            else:
                self.event(cycle + ORBIT_RECORD, "orbit")
            return
        target = cycle + 1 + self.delay
        offset = target - self.next_start
        bc = (self.next_bc + offset // CROSSING_CLOCKS) % BC_MODULO
        if (
            offset >= 0
            and offset % CROSSING_CLOCKS == 0
            and bc % SLOTS == 0
            and bc >= ORBIT_MIN_BC
            and self.pending_target is None
        ):
            self.pending_target = target
        else:
            self.event(cycle + ORBIT_RECORD, "orbit")

    def start_crossing(self, cycle, bc, orbit_start):
        if orbit_start and not self.registers.apply_hold:
            self.epoch ^= 1
            self.banks[self.epoch] = self.registers.shadow
            self.applies.append((cycle, self.epoch))
        bank = self.banks[self.epoch]
        crossing = Crossing(cycle, bc, orbit_start, self.epoch, bank)
        crossing.jets = [[0] * JETS for _ in range(self.inputs)]
        crossing.beat_cycle = cycle + LAST_BEAT_CYCLE + self.latency
        if bank.enable:
            key = self.table_version
            if key not in self.snapshots:
                self.snapshots[key] = (self.ensemble.copy(), self.registers.tree_count)
            crossing.table_key = key
        self.crossings.append(crossing)
        self.reading.append(crossing)
        self.next_start = cycle + CROSSING_CLOCKS
        self.next_bc = (bc + 1) % BC_MODULO

    def resync(self, cycle):
        self.locked = False
        self.lock_marker = None
        self.lock_target = None
        self.pending_target = None
        self.next_start = None
        self.drain_start = cycle + 1
        self.drain_end = cycle + DRAIN_CYCLES

    # -------------------------------------------------------------------------
    # Read side
    # -------------------------------------------------------------------------
    def read_side(self, cycle):
        """Checks and jet reads of the crossings in their first eight cycles.

        Returns the slot whose tag valid bits and good flags the check clears.
        """
        cleared = None
        for crossing in list(self.reading):
            clock = cycle - crossing.start
            slot = crossing.bc % SLOTS
            if clock == 0:
                crossing.first_ok = self.tag_match(slot, crossing.bc)
            elif clock <= JETS:
                use = crossing.first_ok & ~crossing.bank.input_mask
                for p in range(self.inputs):
                    if use >> p & 1:
                        crossing.jets[p][clock - 1] = self.buffers[p][slot].jets[clock - 1]
            elif clock == CHECK_CLOCK:
                self.verdict(cycle, crossing, slot)
                self.reading.remove(crossing)
                cleared = slot
        return cleared

    def tag_match(self, slot, bc):
        mask = 0
        for p in range(self.inputs):
            entry = self.buffers[p][slot]
            if entry.tag_valid and entry.tag == bc:
                mask |= 1 << p
        return mask

    def verdict(self, cycle, crossing, slot):
        aligned = crossing.first_ok & self.tag_match(slot, crossing.bc)
        for p in range(self.inputs):
            entry = self.buffers[p][slot]
            if not aligned >> p & 1:
                crossing.align_mask |= 1 << p
                self.event(cycle + VERDICT_RECORD, "align", p)
            elif entry.good and entry.empty:
                crossing.upstream_mask |= 1 << p
                self.event(cycle + VERDICT_RECORD, "upstream", p)
            if not (aligned >> p & 1 and entry.good and not entry.empty):
                crossing.bad_mask |= 1 << p
        crossing.empty = bool(crossing.bad_mask & ~crossing.bank.input_mask)
        crossing.verdict = True

    # -------------------------------------------------------------------------
    # Elastic buffers
    # -------------------------------------------------------------------------
    def write_buffers(self, cycle, cleared):
        writes = self.pending_writes
        self.pending_writes = []
        if cycle == self.drain_end + 1:
            for slots in self.buffers:
                for entry in slots:
                    entry.tag_valid = False
                    entry.good = False
            return
        if cleared is not None:
            for p in range(self.inputs):
                self.buffers[p][cleared].tag_valid = False
                self.buffers[p][cleared].good = False
        for kind, p, slot, value in writes:
            entry = self.buffers[p][slot]
            if kind == "header":
                bc, empty = value
                entry.tag = bc
                entry.tag_valid = True
                entry.good = False
                entry.empty = empty
                entry.jets = [0] * JETS
            elif kind == "jet":
                beat, word = value
                entry.jets[beat] = word
            elif slot != cleared:
                entry.good = True

    def receive(self, cycle, valid, data):
        for p in range(self.inputs):
            receiver = self.receivers[p]
            beat_valid = valid[p]
            if receiver.waiting:
                receiver.waiting = bool(beat_valid)
                continue
            if beat_valid:
                receiver.run += 1
                word = data[p]
                if receiver.run == 1:
                    bc = word & 0xFFF
                    receiver.slot = bc % SLOTS
                    receiver.jet_count = (word >> 52) & 0x7
                    receiver.valid_bits = []
                    self.pending_writes.append(("header", p, receiver.slot, (bc, bool(word >> 12 & 1))))
                elif receiver.run <= FRAME_BEATS:
                    receiver.valid_bits.append(word & 1)
                    self.pending_writes.append(("jet", p, receiver.slot, (receiver.run - 2, word & 0xFFFFFFFF)))
                elif receiver.run == FRAME_BEATS + 1:
                    self.framing_error(cycle, p)
                continue
            run = receiver.run
            receiver.run = 0
            if 1 <= run < FRAME_BEATS:
                self.framing_error(cycle, p)
            elif run == FRAME_BEATS:
                bits = receiver.valid_bits
                count = sum(bits)
                prefix = bits == [1] * count + [0] * (JETS - count)
                if prefix and count == receiver.jet_count:
                    self.pending_writes.append(("good", p, receiver.slot, None))
                else:
                    self.framing_error(cycle, p)

    def framing_error(self, cycle, p):
        self.event(cycle + FRAMING_RECORD, "framing", p)

    def event(self, cycle, kind, index=None):
        self.events.append((cycle, kind, index))

    # -------------------------------------------------------------------------
    # Register port
    # -------------------------------------------------------------------------
    def take_access(self, cycle, access):
        """First access cycle: decode, refusal and read value."""
        target = decode(access.addr, self.inputs, self.engines)
        table = target.kind in ("tree", "tree_count")
        error = target.kind is None
        value = 0
        if access.write:
            if not error:
                error = (
                    not target.writable
                    or (table and not self.table_idle())
                    or self.registers.refused(target, access.wdata, access.strb)
                )
        elif not error:
            if target.kind == "tree":
                if self.table_idle():
                    value = self.ensemble.read_word(target.tree, target.word)
                else:
                    error = True
            elif target.kind in ("counter", "sticky"):
                value = ("deferred", target.kind, access.addr & 0xFFFC, cycle)
            elif target.kind == "status":
                value = self.status(cycle)
            else:
                value = self.registers.read(target)
        waits = 3 if not access.write and target.kind == "tree" else 1
        self.take_cycle = cycle
        self.ready_cycle = cycle + waits
        self.access_target = target
        self.access_error = error
        self.access_value = value

    def port(self, cycle, accesses):
        """Advance the access in flight; returns a write that completes in this cycle."""
        if self.access_index >= len(accesses):
            return None
        access = accesses[self.access_index]
        if self.take_cycle is None:
            if cycle >= access.setup_cycle + 1:
                self.take_access(cycle, access)
            return None
        if cycle != self.ready_cycle:
            return None
        self.responses.append((cycle, None if access.write else self.access_value, int(self.access_error)))
        self.access_index += 1
        self.take_cycle = None
        if access.write and not self.access_error:
            return access, self.access_target
        return None

    def commit(self, cycle, access, target):
        kind = target.kind
        if kind == "control":
            pulse = access.wdata & strobe_mask(access.strb)
            if pulse & regs.CONTROL_RESYNC:
                self.resync(cycle)
            if pulse & regs.CONTROL_COUNTER_CLEAR:
                self.counter_clears.append(cycle + COUNTER_CLEAR_DELAY)
            self.registers.write(target, access.wdata, access.strb)
        elif kind == "sticky":
            bits = access.wdata & strobe_mask(access.strb) & self.registers.mask_bits
            if bits:
                self.sticky_clears.append((cycle, regs.sticky_kind(access.addr), bits))
        elif kind == "tree":
            self.ensemble.write_word(target.tree, target.word, access.wdata)
            self.table_version += 1
        else:
            self.registers.write(target, access.wdata, access.strb)
            if kind == "tree_count":
                self.table_version += 1

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    def run(self, record):
        if record.num_inputs != self.inputs:
            raise ValueError(f"record has {record.num_inputs} inputs, model {self.inputs}")
        rst_n = np.asarray(record.rst_n)
        cycles = rst_n.shape[0]
        in_reset = reset_cycles(rst_n)
        valid = np.asarray(record.in_valid).astype(bool).reshape(cycles, self.inputs).tolist()
        data = [[int(word) for word in row] for row in np.asarray(record.in_data).reshape(cycles, self.inputs)]
        marker = np.asarray(record.orbit_marker).astype(bool).tolist()
        accesses = list(record.apb)

        self.crossings = []
        self.applies = []
        self.events = []
        self.counter_clears = []
        self.sticky_clears = []
        self.responses = []
        self.snapshots = {}
        self.table_version = 0
        self.access_index = 0
        self.ensemble = Ensemble(self.engines)
        self.reset()

        for cycle in range(cycles):
            if in_reset[cycle]:
                if cycle == 0 or not in_reset[cycle - 1]:
                    self.reset()
                continue
            self.sample_delay(cycle)
            completed = self.port(cycle, accesses)
            resync = False
            if completed is not None:
                access, target = completed
                pulse = access.wdata & strobe_mask(access.strb)
                resync = target.kind == "control" and bool(pulse & regs.CONTROL_RESYNC)
            # A marker in the cycle of the resync write names a crossing after it
            self.timer(cycle, marker[cycle] and not resync)
            cleared = self.read_side(cycle)
            self.write_buffers(cycle, cleared)
            self.receive(cycle, valid[cycle], data[cycle])
            if completed is not None:
                self.commit(cycle, *completed)

        self.cycles = cycles
        self.in_reset = in_reset
        self.score_crossings()
        beats = self.emit(in_reset)
        self.prepare_reads(in_reset)
        responses = [self.resolve(response) for response in self.responses]
        responses += [(None, None, None)] * (len(accesses) - len(responses))
        return Result(
            beats=beats,
            apb=responses,
            crossings=self.crossings,
            registers=self.final_registers(),
            applies=self.applies,
            events=sorted(self.events, key=lambda event: event[0]),
            ensemble=self.ensemble,
        )

    # -------------------------------------------------------------------------
    # Features and score of every crossing
    # -------------------------------------------------------------------------
    def score_crossings(self):
        groups = {}
        for crossing in self.crossings:
            if crossing.verdict and not crossing.empty and crossing.bank.enable:
                groups.setdefault(crossing.table_key, []).append(crossing)
        for key, members in groups.items():
            ensemble, tree_count = self.snapshots[key]
            words = np.array([x.jets for x in members], dtype=np.int64)
            jets = unpack_jets(words)
            offsets = np.array([x.bank.eta_offset for x in members], dtype=np.int64)
            threshold = np.array([x.bank.ht_threshold for x in members], dtype=np.int64)
            shift = np.array([x.bank.mass_shift for x in members], dtype=np.int64)
            features = feature_vectors(jets, offsets, threshold, shift)
            leaves = walk(features, ensemble.feature, ensemble.threshold, ensemble.leaf)
            bias = np.array([x.bank.signed_bias() for x in members], dtype=np.int64)
            scores = tree_sums(leaves, tree_count) + bias
            bits = decisions(scores, np.array([x.bank.threshold for x in members], dtype=np.int64))
            sums = [engine_sums(leaves, tree_count, engine) for engine in range(self.engines)]
            complete = bool(ensemble.written[:tree_count, :NODES].all() and ensemble.written[:tree_count, LEAF_WORD:].all())
            for index, crossing in enumerate(members):
                crossing.features = features[index]
                crossing.score = int(scores[index])
                crossing.decision = int(bits[index])
                crossing.engine_sums = [int(s[index]) for s in sums]
                crossing.table_complete = complete

    def emit(self, in_reset):
        reset_before = np.concatenate([[0], np.cumsum(in_reset)])
        beats = []
        for crossing in self.crossings:
            last = crossing.beat_cycle
            if not crossing.verdict or last >= self.cycles:
                continue
            if reset_before[last + 1] != reset_before[crossing.start]:
                continue
            crossing.emitted = True
            crossing.data = self.beat_data(crossing)
            beats.append((last, crossing.data))
            self.event(last, "crossing")
            if crossing.empty:
                self.event(last, "empty")
            for bit in range(regs.DECISIONS):
                if crossing.data >> (32 + bit) & 1:
                    self.event(last, "decision", bit)
        return beats

    def beat_data(self, crossing):
        scored = not (crossing.empty or crossing.disabled)
        decision = crossing.decision if scored else 0
        score = crossing.score & SCORE_MASK if scored else 0
        return (
            crossing.bc
            | int(crossing.empty) << 12
            | int(crossing.disabled) << 13
            | int(crossing.orbit_start) << 14
            | crossing.epoch << 15
            | crossing.bad_mask << 16
            | crossing.bank.input_mask << 24
            | decision << 32
            | score << 36
        )

    # -------------------------------------------------------------------------
    # Counters and sticky flags from the event log
    # -------------------------------------------------------------------------
    def prepare_reads(self, in_reset):
        reset_index = np.where(in_reset, np.arange(in_reset.size), -1)
        self.last_reset = np.maximum.accumulate(reset_index).tolist() if in_reset.size else []
        self.event_cycles = {}
        for cycle, kind, index in self.events:
            if cycle < self.cycles and in_reset[cycle]:
                continue
            self.event_cycles.setdefault((kind, index), []).append(cycle)
        for cycles in self.event_cycles.values():
            cycles.sort()
        self.clear_cycles = sorted(self.counter_clears)

    def reset_before(self, cycle):
        """Last reset cycle before the given cycle, or -1."""
        if cycle <= 0:
            return -1
        index = min(cycle - 1, len(self.last_reset) - 1)
        return self.last_reset[index]

    def counter_value(self, addr, cycle):
        kind, index = regs.counter_key(addr, self.inputs)
        boundary = self.reset_before(cycle)
        position = bisect.bisect_left(self.clear_cycles, cycle)
        if position:
            boundary = max(boundary, self.clear_cycles[position - 1])
        cycles = self.event_cycles.get((kind, index), [])
        count = bisect.bisect_left(cycles, cycle) - bisect.bisect_right(cycles, boundary)
        return min(max(count, 0), regs.COUNT_LIMIT[kind])

    def sticky_value(self, addr, cycle):
        kind = regs.sticky_kind(addr)
        reset = self.reset_before(cycle)
        bits = 0
        for p in range(self.inputs):
            cleared = reset + 1
            for clear_cycle, clear_kind, mask in self.sticky_clears:
                if clear_kind == kind and mask >> p & 1 and reset < clear_cycle < cycle:
                    cleared = max(cleared, clear_cycle)
            sets = self.event_cycles.get((kind, p), [])
            if bisect.bisect_left(sets, cycle) > bisect.bisect_left(sets, cleared):
                bits |= 1 << p
        return bits

    def resolve(self, response):
        cycle, value, error = response
        if isinstance(value, tuple) and value and value[0] == "deferred":
            _, kind, addr, read_cycle = value
            if kind == "counter":
                value = self.counter_value(addr, read_cycle)
            else:
                value = self.sticky_value(addr, read_cycle)
        return cycle, value, error

    def final_registers(self):
        cycle = self.cycles
        values = {}
        for addr in range(0, regs.ADDR_TREE, 4):
            target = decode(addr, self.inputs, self.engines)
            if target.kind is None:
                continue
            if target.kind == "counter":
                values[addr] = self.counter_value(addr, cycle)
            elif target.kind == "sticky":
                values[addr] = self.sticky_value(addr, cycle)
            elif target.kind == "status":
                values[addr] = self.status(cycle)
            else:
                values[addr] = self.registers.read(target)
        return values
