# =============================================================================
# block.py : cycle model of links, timer, registers and frames
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

from . import cluster as clustering
from .crc import HALF_TABLE, INIT
from .network import network_score
from .registers import (
    ADDR_ALIGN_COUNT,
    ADDR_ALIGN_STICKY,
    ADDR_CONTROL,
    ADDR_CRC_COUNT,
    ADDR_CRC_STICKY,
    ADDR_CROSSING_COUNT,
    ADDR_EMPTY_COUNT,
    ADDR_INCOMPLETE_COUNT,
    ADDR_INCOMPLETE_STICKY,
    ADDR_MAC_OP_COUNT,
    ADDR_ORBIT_ERROR_COUNT,
    ADDR_STATUS,
    Registers,
    strobe_mask,
)

SECTORS = 18
RINGS = 14
SLOTS = 4
JETS = 6
TAG_JETS = 4
BC_MODULO = 4096
DRAIN_CYCLES = 80
HEADER_DELAY = {False: 28, True: 52}
HOLD_WINDOW = 48
MAC_OPS = 3184
COUNT_LIMIT = {"crossing": 0xFFFFFFFF, "empty": 0xFFFFFFFF, "orbit": 0xFFFF, "mac": 0xFFFFFFFF}
LINK_COUNT_LIMIT = 0xFFFF

# Events are recorded in c + 2 (frame end here is c + 1), s(b) + 15 (verdict
# here is s(b) + 13) and m + 2 (marker here is m), and COUNTER_CLEAR acts a
# cycle after its write completes
FRAME_ERROR_RECORD = 1
ALIGN_ERROR_RECORD = 2
ORBIT_ERROR_RECORD = 2
COUNTER_CLEAR_DELAY = 1
STICKY_ADDR = {"crc": ADDR_CRC_STICKY, "align": ADDR_ALIGN_STICKY, "incomplete": ADDR_INCOMPLETE_STICKY}
LINK_COUNT_ADDR = {"crc": ADDR_CRC_COUNT, "align": ADDR_ALIGN_COUNT, "incomplete": ADDR_INCOMPLETE_COUNT}


# -----------------------------------------------------------------------------
# Stimulus and results
# -----------------------------------------------------------------------------
@dataclass
class Trace:
    rst_n: np.ndarray
    link_valid: np.ndarray
    link_data: np.ndarray
    marker: np.ndarray
    reg_writes: list = field(default_factory=list)


@dataclass
class Crossing:
    start: int
    bc: int
    orbit_start: bool
    epoch: int
    bank: object
    rows: list = field(default_factory=list, repr=False)
    first_ok: int = 0
    bad_mask: int = 0
    empty: bool = False
    complete: bool = False
    header_cycle: int = -1
    emitted: bool = False
    jets: list = field(default_factory=list)
    beats: list = field(default_factory=list, repr=False)

    @property
    def link_mask(self):
        return self.bank.link_mask

    @property
    def verdict(self):
        return {"bad_mask": self.bad_mask, "link_mask": self.bank.link_mask, "empty": self.empty}


@dataclass
class Result:
    frames: list
    registers: dict
    crossings: list
    applies: list


# -----------------------------------------------------------------------------
# Reset map
# -----------------------------------------------------------------------------
def reset_cycles(rst_n):
    """In reset when rst_n is low in any of cycles c - 2 to c. Earlier than the trace counts as low."""
    low = ~np.asarray(rst_n, dtype=bool)
    padded = np.concatenate([np.ones(2, dtype=bool), low])
    return padded[2:] | padded[1:-1] | padded[:-2]


# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------
class Block:
    def __init__(self, tag_build):
        self.tag_build = bool(tag_build)
        self.registers = Registers(tag_build)
        self.region = [[[0] * SECTORS for _ in range(RINGS)] for _ in range(SLOTS)]
        self.reset()
        self.crossings = []
        self.applies = []
        self.events = []
        self.sticky_sets = []
        self.sticky_clears = []
        self.counter_clears = []
        self.last_reset = -1

    def reset(self):
        self.registers.reset()
        reset_bank = self.registers.bank()
        self.banks = [reset_bank, reset_bank]
        self.epoch = 0

        # Receivers and buffer flags
        self.in_sync = [False] * SECTORS
        self.word = [0] * SECTORS
        self.crc = [INIT] * SECTORS
        self.lost = [False] * SECTORS
        self.frame = [0] * SECTORS
        self.mismatches = [0] * SECTORS
        self.candidate = [-1] * SECTORS
        self.candidate_bc = [0] * SECTORS
        self.skip = [False] * SECTORS
        self.tag = [[0] * SECTORS for _ in range(SLOTS)]
        self.tag_valid = [[0] * SECTORS for _ in range(SLOTS)]
        self.good = [[0] * SECTORS for _ in range(SLOTS)]

        # Timer
        self.locked = False
        self.lock_marker = None
        self.lock_target = None
        self.pending_target = None
        self.next_start = None
        self.next_bc = 0
        self.delay = 0
        self.drain_end = -1
        self.reading = None
        self.hold_end = -1

    # -------------------------------------------------------------------------
    # Timer
    # -------------------------------------------------------------------------
    def timer(self, cycle, marker):
        if self.lock_marker is not None and self.lock_target is None:
            self.lock_target = cycle + self.registers.align_delay
            self.delay = self.registers.align_delay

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

        if marker and cycle > self.drain_end:
            if not self.locked:
                if self.lock_marker is None:
                    self.lock_marker = cycle
                else:
                    self.events.append((cycle + ORBIT_ERROR_RECORD, "orbit", None))
            else:
                target = cycle + 1 + self.delay
                offset = target - self.next_start
                bc = (self.next_bc + offset // RINGS) % BC_MODULO
                if self.pending_target is None and offset % RINGS == 0 and bc % 4 == 0 and bc >= 8:
                    self.pending_target = target
                else:
                    self.events.append((cycle + ORBIT_ERROR_RECORD, "orbit", None))

    def start_crossing(self, cycle, bc, orbit_start):
        if orbit_start and not self.registers.apply_hold:
            self.epoch ^= 1
            self.banks[self.epoch] = self.registers.bank()
            self.applies.append((cycle, self.epoch))
            if self.tag_build:
                self.hold_end = cycle + HOLD_WINDOW - 1
        crossing = Crossing(cycle, bc, orbit_start, self.epoch, self.banks[self.epoch])
        self.crossings.append(crossing)
        self.reading = crossing
        self.next_start = cycle + RINGS
        self.next_bc = (bc + 1) % BC_MODULO

    def resync(self, cycle):
        self.locked = False
        self.lock_marker = None
        self.lock_target = None
        self.pending_target = None
        self.next_start = None
        self.drain_end = cycle + DRAIN_CYCLES

    # -------------------------------------------------------------------------
    # Elastic buffer read
    # -------------------------------------------------------------------------
    def read(self, cycle):
        crossing = self.reading
        ring = cycle - crossing.start
        slot = crossing.bc & 3
        bc = crossing.bc
        if ring == 0:
            tag = self.tag[slot]
            valid = self.tag_valid[slot]
            crossing.first_ok = sum(1 << l for l in range(SECTORS) if valid[l] and tag[l] == bc)
        crossing.rows.append(self.region[slot][ring][:])
        if ring == RINGS - 1:
            tag = self.tag[slot]
            valid = self.tag_valid[slot]
            good = self.good[slot]
            last_ok = sum(1 << l for l in range(SECTORS) if valid[l] and tag[l] == bc)
            aligned = crossing.first_ok & last_ok
            flagged = sum(1 << l for l in range(SECTORS) if good[l])
            all_links = (1 << SECTORS) - 1
            crossing.bad_mask = all_links & ~(aligned & flagged)
            misaligned = all_links & ~aligned
            for link in range(SECTORS):
                if (misaligned >> link) & 1:
                    self.events.append((cycle + ALIGN_ERROR_RECORD, "align", link))
            if misaligned:
                self.sticky_sets.append((cycle + ALIGN_ERROR_RECORD, "align", misaligned))
            crossing.empty = bool(crossing.bad_mask & ~crossing.bank.link_mask)
            crossing.complete = True
            self.reading = None

    # -------------------------------------------------------------------------
    # Receivers
    # -------------------------------------------------------------------------
    def receive(self, cycle, valid_word, data_word):
        table = HALF_TABLE
        region = self.region
        in_sync = self.in_sync
        word = self.word
        crcs = self.crc
        lost = self.lost
        frame = self.frame
        events = self.events
        for link in range(SECTORS):
            valid = valid_word[link]
            data = data_word[link]
            if in_sync[link]:
                index = word[link]
                if index == 0:
                    slot = (frame[link] + 1) & 3
                    frame[link] = slot
                    self.good[slot][link] = 0
                    if valid:
                        self.tag[slot][link] = (data >> 16) & 0xFFF
                        self.tag_valid[slot][link] = 1
                    else:
                        self.tag_valid[slot][link] = 0
                    crc = INIT
                    lost[link] = False
                else:
                    slot = frame[link]
                    crc = crcs[link]
                if valid:
                    region[slot][index][link] = data & 0xFFFF
                    if index < RINGS - 1:
                        crc = table[table[crc ^ (data >> 16)] ^ (data & 0xFFFF)]
                    else:
                        crc = table[crc ^ (data & 0xFFFF)]
                else:
                    lost[link] = True
                if index < RINGS - 1:
                    word[link] = index + 1
                    crcs[link] = crc
                    continue
                word[link] = 0
                if lost[link]:
                    events.append((cycle + FRAME_ERROR_RECORD, "incomplete", link))
                    self.sticky_sets.append((cycle + FRAME_ERROR_RECORD, "incomplete", 1 << link))
                elif crc == data >> 16:
                    self.good[slot][link] = 1
                    self.mismatches[link] = 0
                else:
                    events.append((cycle + FRAME_ERROR_RECORD, "crc", link))
                    self.sticky_sets.append((cycle + FRAME_ERROR_RECORD, "crc", 1 << link))
                    self.mismatches[link] += 1
                    if self.mismatches[link] >= 2:
                        in_sync[link] = False
                        self.candidate[link] = -1
                        self.skip[link] = False
                continue

            # Hunting
            if self.skip[link]:
                self.skip[link] = False
                continue
            if not valid:
                self.candidate[link] = -1
                continue
            index = self.candidate[link]
            if index < 0:
                index = 0
                crc = INIT
                self.candidate_bc[link] = (data >> 16) & 0xFFF
            else:
                crc = crcs[link]
            if index < RINGS - 1:
                crcs[link] = table[table[crc ^ (data >> 16)] ^ (data & 0xFFFF)]
                self.candidate[link] = index + 1
                continue
            crc = table[crc ^ (data & 0xFFFF)]
            self.candidate[link] = -1
            if crc == data >> 16:
                in_sync[link] = True
                word[link] = 0
                frame[link] = self.candidate_bc[link] & 3
                self.mismatches[link] = 0
            else:
                self.skip[link] = True

    # -------------------------------------------------------------------------
    # Register writes
    # -------------------------------------------------------------------------
    def register_write(self, cycle, addr, data, strobe):
        addr &= 0xFFC
        for kind, sticky_addr in STICKY_ADDR.items():
            if addr == sticky_addr:
                cleared = data & strobe_mask(strobe) & ((1 << SECTORS) - 1)
                if cleared:
                    self.sticky_clears.append((cycle, kind, cleared))
                return
        resync, clear = self.registers.write(addr, data, strobe)
        if clear:
            self.counter_clears.append(cycle + COUNTER_CLEAR_DELAY)
        if resync:
            self.resync(cycle)

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    def run(self, trace):
        rst_n = np.asarray(trace.rst_n, dtype=bool)
        cycles = rst_n.shape[0]
        in_reset = reset_cycles(rst_n)
        valid = np.asarray(trace.link_valid, dtype=bool).reshape(cycles, SECTORS).tolist()
        data = (np.asarray(trace.link_data).astype(np.int64) & 0xFFFFFFFF).reshape(cycles, SECTORS).tolist()
        marker = np.asarray(trace.marker, dtype=bool).tolist()
        writes = {}
        for cycle, addr, wdata, strobe in trace.reg_writes:
            writes.setdefault(int(cycle), []).append((int(addr), int(wdata), int(strobe)))
        in_reset_list = in_reset.tolist()

        for cycle in range(cycles):
            if in_reset_list[cycle]:
                if cycle == 0 or not in_reset_list[cycle - 1]:
                    self.reset()
                self.last_reset = cycle
                continue
            cycle_writes = writes.get(cycle, ())
            # A marker in the cycle of a resync write names a crossing after it, so it is dropped
            resync = any(
                addr & 0xFFC == ADDR_CONTROL and data & strobe & 1 for addr, data, strobe in cycle_writes
            )
            self.timer(cycle, marker[cycle] and not resync)
            if self.reading is not None:
                self.read(cycle)
            if cycle > 0 and not in_reset_list[cycle - 1]:
                self.receive(cycle, valid[cycle - 1], data[cycle - 1])
            for addr, wdata, strobe in cycle_writes:
                self.register_write(cycle, addr, wdata, strobe)

        self.cycles = cycles
        self.in_reset = in_reset
        self.finish_crossings()
        return Result(self.frames(), self.read_registers(), self.crossings, self.applies)

    # -------------------------------------------------------------------------
    # Clustering and tagger over all crossings
    # -------------------------------------------------------------------------
    def finish_crossings(self):
        reset_prefix = np.concatenate([[0], np.cumsum(self.in_reset)])
        delay = HEADER_DELAY[self.tag_build]
        done = [x for x in self.crossings if x.complete]
        if done:
            rows = np.array([x.rows for x in done], dtype=np.int64)
            masks = np.array([x.bank.link_mask for x in done], dtype=np.int64)
            unmasked = ((masks[:, None] >> np.arange(SECTORS)) & 1) == 0
            rows = rows * unmasked[:, None, :]
            ecal = rows & 0xFF
            hcal = (rows >> 8) & 0xFF
            threshold = np.array([x.bank.seed_threshold for x in done])
            fraction = np.array([x.bank.veto_fraction for x in done])
            result = clustering.cluster(ecal, hcal, threshold, fraction)
            scores = np.zeros((len(done), TAG_JETS), dtype=np.int64)
            if self.tag_build:
                scores = self.tag_scores(done, result)
            for index, crossing in enumerate(done):
                jets = []
                for slot in range(JETS):
                    if result["valid"][index, slot]:
                        jets.append(
                            {
                                "eta": int(result["eta"][index, slot]),
                                "phi": int(result["phi"][index, slot]),
                                "et": int(result["et"][index, slot]),
                                "veto": bool(result["veto"][index, slot]),
                                "score": int(scores[index, slot]) if slot < TAG_JETS else 0,
                            }
                        )
                crossing.jets = jets
                crossing.beats = self.beats(crossing)

        for crossing in self.crossings:
            header = crossing.start + delay
            crossing.header_cycle = header
            last = min(header + len(crossing.beats or [0] * 7) - 1, self.cycles - 1)
            survived = crossing.complete and reset_prefix[last + 1] == reset_prefix[crossing.start]
            crossing.emitted = bool(survived and header < self.cycles)
            if crossing.emitted:
                self.events.append((header, "crossing", None))
                if crossing.empty:
                    self.events.append((header, "empty", None))
                if self.tag_build:
                    self.events.append((header, "mac", MAC_OPS))

    def tag_scores(self, done, result):
        scores = np.zeros((len(done), TAG_JETS), dtype=np.int64)
        eta = result["eta"][:, :TAG_JETS]
        phi = result["phi"][:, :TAG_JETS]
        patch = clustering.patches(result["ecal"], result["hcal"], eta, phi)
        groups = {}
        for index, crossing in enumerate(done):
            groups.setdefault(id(crossing.bank), []).append(index)
        for members in groups.values():
            bank = done[members[0]].bank
            scores[members] = network_score(patch[members], bank.weights, bank.biases, bank.shifts)
        return np.where(result["valid"][:, :TAG_JETS], scores, 0)

    def beats(self, crossing):
        count = 0 if crossing.empty else len(crossing.jets)
        header = (
            crossing.bc
            | int(crossing.empty) << 12
            | int(crossing.orbit_start) << 13
            | int(self.tag_build) << 14
            | crossing.epoch << 15
            | crossing.bad_mask << 16
            | crossing.bank.link_mask << 34
            | count << 52
        )
        beats = [header]
        for slot in range(JETS):
            if crossing.empty or slot >= len(crossing.jets):
                beats.append(0)
                continue
            jet = crossing.jets[slot]
            beats.append(
                1
                | jet["eta"] << 1
                | jet["phi"] << 5
                | jet["et"] << 10
                | int(jet["veto"]) << 23
                | jet["score"] << 24
            )
        return beats

    def frames(self):
        return [(x.header_cycle, list(x.beats)) for x in self.crossings if x.emitted]

    # -------------------------------------------------------------------------
    # Register values at the end of the trace
    # -------------------------------------------------------------------------
    def read_registers(self):
        cycle = self.cycles
        values = self.registers.stored()
        clears = [c for c in self.counter_clears if c > self.last_reset]
        last_clear = max([self.last_reset] + clears)

        totals = {}
        for event_cycle, kind, detail in self.events:
            if event_cycle <= last_clear or event_cycle >= cycle:
                continue
            key = (kind, detail) if kind in LINK_COUNT_ADDR else kind
            amount = detail if kind == "mac" else 1
            totals[key] = totals.get(key, 0) + amount

        values[ADDR_CROSSING_COUNT] = min(totals.get("crossing", 0), COUNT_LIMIT["crossing"])
        values[ADDR_EMPTY_COUNT] = min(totals.get("empty", 0), COUNT_LIMIT["empty"])
        values[ADDR_ORBIT_ERROR_COUNT] = min(totals.get("orbit", 0), COUNT_LIMIT["orbit"])
        values[ADDR_MAC_OP_COUNT] = min(totals.get("mac", 0), COUNT_LIMIT["mac"]) if self.tag_build else 0
        for kind, base in LINK_COUNT_ADDR.items():
            for link in range(SECTORS):
                values[base + 4 * link] = min(totals.get((kind, link), 0), LINK_COUNT_LIMIT)

        for kind, addr in STICKY_ADDR.items():
            bits = 0
            for link in range(SECTORS):
                bit = 1 << link
                clears = [c for c, k, m in self.sticky_clears if k == kind and m & bit and c > self.last_reset]
                cleared = max(clears) if clears else self.last_reset + 1
                if any(c >= cleared and k == kind and m & bit for c, k, m in self.sticky_sets):
                    bits |= bit
            values[addr] = bits

        values[ADDR_STATUS] = self.status(cycle)
        values[ADDR_CONTROL] = self.registers.apply_hold << 2
        return values

    def status(self, cycle):
        if self.last_reset == cycle - 1:
            return 0
        locked = self.locked
        draining = cycle <= self.drain_end
        pending = False
        if self.lock_marker is not None:
            target = self.lock_target
            if target is None:
                target = cycle + self.registers.align_delay
            pending = target > cycle
        if self.pending_target is not None:
            pending = self.pending_target > cycle
        hold = self.tag_build and cycle <= self.hold_end
        return int(locked) | int(draining) << 1 | int(pending) << 2 | int(hold) << 3 | self.epoch << 4


def run_model(trace, tag_build=False):
    return Block(tag_build).run(trace)
