# =============================================================================
# block.py : cycle model of the correlator at its pins
# =============================================================================
from dataclasses import dataclass, field
from typing import NamedTuple

from .event import expected_frame, process_crossing
from .frames import JETS, OUTPUT_FRAME_BEATS, TRACKS, Jet, Track
from .frames import decode_jet_beat, decode_track_word, encode_output_frame
from .receivers import CRC, ClusterReceiver, TrackReceiver
from .registers import ADDR_MASK, CONTROL, CONTROL_COUNTER_CLEAR, CONTROL_RESYNC, RegisterModel, control_pulses
from .registers import STATUS_DRAINING, STATUS_EPOCH, STATUS_LOCKED, STATUS_MARKER_PENDING
from .timing import (
    CALO_FIRST_CHECK,
    DRAIN_CYCLES,
    ERROR_RECORD,
    JET_READ,
    ORBIT_RECORD,
    SECOND_CHECK,
    SLOTS,
    TRACK_FIRST_CHECK,
    TRACK_READ,
)
from .timing import TimerState, header_cycle

ALIGN_DELAY_ADDR = 0x014
STATUS_ADDR = 0x018
FRAMING_STICKY = 0x080
CRC_STICKY = 0x084
ALIGN_STICKY = 0x088
UPSTREAM_STICKY = 0x08C
TRACK_BIT = 8

COUNTER_CLEAR_DELAY = 1
RESET_SYNC_CYCLES = 2

# Frame counters by kind, each at its own address
FRAME_COUNTERS = {
    "crossing": 0x0A0,
    "empty": 0x0A4,
    "orbit": 0x0A8,
    "no_vertex": 0x0AC,
    "overflow": 0x0B0,
    "pileup": 0x0B4,
}

# Per-input counters as (counter base, sticky register, sticky bit base)
INPUT_COUNTERS = {
    "calo_framing": (0x100, FRAMING_STICKY, 0),
    "calo_align": (0x110, ALIGN_STICKY, 0),
    "upstream": (0x120, UPSTREAM_STICKY, 0),
    "track_framing": (0x140, FRAMING_STICKY, TRACK_BIT),
    "crc": (0x150, CRC_STICKY, TRACK_BIT),
    "track_align": (0x160, ALIGN_STICKY, TRACK_BIT),
}


# -----------------------------------------------------------------------------
# Stimulus and results
# -----------------------------------------------------------------------------
class Access(NamedTuple):
    """An APB access given by the cycle in which apb_pready is high."""

    cycle: int
    write: bool
    addr: int
    data: int = 0
    strobe: int = 0xF


@dataclass
class CycleInputs:
    calo_valid: list
    calo_data: list
    track_valid: list
    track_data: list
    orbit_marker: bool = False
    rst_n: bool = True
    access: Access = None


@dataclass
class CycleOutputs:
    out_valid: bool = False
    out_data: int = 0
    prdata: int = None
    pslverr: bool = None
    in_reset: bool = False


class Stimulus:
    """Per-cycle pin values of one run, with helpers to place frames."""

    def __init__(self, num_calo, num_track, cycles):
        self.num_calo = num_calo
        self.num_track = num_track
        self.cycles = cycles
        self.calo_valid = [[0] * num_calo for _ in range(cycles)]
        self.calo_data = [[0] * num_calo for _ in range(cycles)]
        self.track_valid = [[0] * num_track for _ in range(cycles)]
        self.track_data = [[0] * num_track for _ in range(cycles)]
        self.orbit_marker = [False] * cycles
        self.rst_n = [True] * cycles
        self.accesses = []

    def calo(self, p, cycle, beats):
        """Beats on consecutive cycles of calorimeter input p, valid high."""
        for offset, beat in enumerate(beats):
            if 0 <= cycle + offset < self.cycles:
                self.calo_valid[cycle + offset][p] = 1
                self.calo_data[cycle + offset][p] = int(beat)

    def track(self, t, cycle, beats):
        """Beats on consecutive cycles of track link t, valid high."""
        for offset, beat in enumerate(beats):
            if 0 <= cycle + offset < self.cycles:
                self.track_valid[cycle + offset][t] = 1
                self.track_data[cycle + offset][t] = int(beat)

    def calo_low(self, p, cycle, data=0):
        self.calo_valid[cycle][p] = 0
        self.calo_data[cycle][p] = data

    def track_low(self, t, cycle, data=0):
        self.track_valid[cycle][t] = 0
        self.track_data[cycle][t] = data

    def marker(self, cycle):
        self.orbit_marker[cycle] = True

    def reset(self, first, last):
        """rst_n low from cycle first to cycle last."""
        for cycle in range(first, last + 1):
            self.rst_n[cycle] = False

    def write(self, cycle, addr, data, strobe=0xF):
        self.accesses.append(Access(cycle, True, addr, data, strobe))
        return len(self.accesses) - 1

    def read(self, cycle, addr):
        self.accesses.append(Access(cycle, False, addr))
        return len(self.accesses) - 1

    def inputs(self, cycle, access=None):
        return CycleInputs(
            self.calo_valid[cycle],
            self.calo_data[cycle],
            self.track_valid[cycle],
            self.track_data[cycle],
            self.orbit_marker[cycle],
            self.rst_n[cycle],
            access,
        )


@dataclass
class BlockResult:
    """Pins and registers of a run.

    apb holds (prdata, pslverr) per access in the order given, prdata None
    for a write. registers holds, per watched address, the value a read
    whose first access cycle is n returns, indexed by n. final is every
    mapped word as read in the cycle after the run.
    """

    out_valid: list
    out_data: list
    apb: list
    registers: dict
    final: dict
    crossings: list
    events: list

    def frames(self):
        """(header cycle, 14 beats) of every whole frame, a frame cut by reset left out."""
        frames = []
        cycle = 0
        while cycle < len(self.out_valid):
            window = self.out_valid[cycle : cycle + OUTPUT_FRAME_BEATS]
            if len(window) == OUTPUT_FRAME_BEATS and all(window):
                frames.append((cycle, self.out_data[cycle : cycle + OUTPUT_FRAME_BEATS]))
                cycle += OUTPUT_FRAME_BEATS
            else:
                cycle += 1
        return frames


@dataclass
class Crossing:
    """One started crossing as the read side and the verdict see it."""

    start: int
    bc: int
    orbit_start: bool
    epoch: int
    bank: object
    track_first: list = field(default_factory=list)
    calo_first: list = field(default_factory=list)
    tracks: list = field(default_factory=list)
    jets: list = field(default_factory=list)
    calo_bad_mask: int = 0
    track_bad_mask: int = 0
    empty: bool = False
    result: object = None
    frame: object = None
    header: int = None


# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------
class Block:
    """Receivers, timer, read side, verdict, registers and output frames.

    step() takes the pins of one cycle and returns its outputs. An APB
    access is given in the cycle it completes, and a read returns what the
    register held in the first access cycle, the cycle before.
    """

    def __init__(self, num_calo, num_track):
        self.num_calo = num_calo
        self.num_track = num_track
        self.registers = RegisterModel(num_calo, num_track)
        self.cycle = 0
        self.rst_history = [True] * RESET_SYNC_CYCLES
        self.crossings = []
        self.events = []
        self.calo = [ClusterReceiver() for _ in range(num_calo)]
        self.track = [TrackReceiver() for _ in range(num_track)]
        self.counter_addresses = list(FRAME_COUNTERS.values())
        for kind, (base, _, _) in INPUT_COUNTERS.items():
            inputs = num_track if kind.startswith("track") or kind == "crc" else num_calo
            self.counter_addresses += [base + 4 * index for index in range(inputs)]
        self.reset()

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------
    def reset(self):
        self.registers.reset()
        self.timer = TimerState()
        for receiver in self.calo + self.track:
            receiver.reset()
        self.reading = []
        self.increments = {}
        self.counter_clears = set()
        self.flush_cycles = set()
        self.beats = {}
        self.view = dict(self.registers.values)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def status(self, cycle):
        return (
            STATUS_LOCKED * self.timer.locked
            | STATUS_DRAINING * self.timer.draining(cycle)
            | STATUS_MARKER_PENDING * self.timer.marker_pending()
            | STATUS_EPOCH * self.registers.epoch
        )

    def read_view(self, view, addr):
        row = self.registers.map.get(addr & ADDR_MASK)
        if row is None:
            return 0, True
        return view[row.addr] & row.mask, False

    def record(self, cycle, kind, index=None, amount=1):
        self.increments.setdefault(cycle, []).append((kind, index, amount))

    def counter_address(self, kind, index):
        if kind in FRAME_COUNTERS:
            return FRAME_COUNTERS[kind], None, 0
        base, sticky, bit = INPUT_COUNTERS[kind]
        return base + 4 * index, sticky, 1 << (bit + index)

    def count(self, cycle):
        """Counter increments and sticky sets of a cycle, after its W1C writes (8.4)."""
        values = self.registers.values
        clearing = cycle in self.counter_clears
        self.counter_clears.discard(cycle)
        if clearing:
            for addr in self.counter_addresses:
                values[addr] = 0
        for kind, index, amount in self.increments.pop(cycle, []):
            self.events.append((cycle, kind, index, amount))
            addr, sticky, bit = self.counter_address(kind, index)
            if sticky is not None:
                values[sticky] |= bit
            if not clearing:
                limit = self.registers.map[addr].mask
                values[addr] = min(values[addr] + amount, limit)

    def access(self, cycle, access):
        """(prdata, pslverr, resync) of an access completing in this cycle."""
        if not access.write:
            return *self.read_view(self.view, access.addr), False
        error = self.registers.write(access.addr, access.data, access.strobe)
        row = self.registers.map.get(access.addr & ADDR_MASK)
        pulses = 0
        if not error and row.access == CONTROL:
            pulses = control_pulses(access.data, access.strobe)
            if pulses & CONTROL_RESYNC:
                self.resync(cycle)
            if pulses & CONTROL_COUNTER_CLEAR:
                self.counter_clears.add(cycle + COUNTER_CLEAR_DELAY)
        return None, error, bool(pulses & CONTROL_RESYNC)

    def resync(self, cycle):
        """Stop starting crossings and flush the buffers after the drain (4.5)."""
        self.timer.resync(cycle)
        self.flush_cycles = {flush for flush in self.flush_cycles if flush <= cycle}
        self.flush_cycles.add(cycle + DRAIN_CYCLES + 1)

    # -------------------------------------------------------------------------
    # Read side
    # -------------------------------------------------------------------------
    def start_crossing(self, cycle, bc, orbit_start):
        if orbit_start:
            self.registers.apply()
        epoch = self.registers.epoch
        crossing = Crossing(cycle, bc, orbit_start, epoch, self.registers.bank(epoch))
        crossing.tracks = [[None] * TRACKS for _ in range(self.num_track)]
        crossing.jets = [[None] * JETS for _ in range(self.num_calo)]
        self.crossings.append(crossing)
        self.reading.append(crossing)

    def tag_matches(self, receiver, bc):
        slot = receiver.slots[bc % SLOTS]
        return slot.tag_valid and slot.tag == bc

    def read_side(self, cycle):
        for crossing in list(self.reading):
            clock = cycle - crossing.start
            slot = crossing.bc % SLOTS
            bank = crossing.bank

            # First checks
            if clock == TRACK_FIRST_CHECK:
                crossing.track_first = [self.tag_matches(receiver, crossing.bc) for receiver in self.track]
            if clock == CALO_FIRST_CHECK:
                crossing.calo_first = [self.tag_matches(receiver, crossing.bc) for receiver in self.calo]

            # Entry reads, absent for a masked input or a failed first check
            k = clock - TRACK_READ
            if 0 <= k < TRACKS:
                for t, receiver in enumerate(self.track):
                    if crossing.track_first[t] and not (bank.track_mask >> t) & 1:
                        crossing.tracks[t][k] = decode_track_word(receiver.slots[slot].entries[k])
            j = clock - JET_READ
            if 0 <= j < JETS:
                for p, receiver in enumerate(self.calo):
                    if crossing.calo_first[p] and not (bank.calo_mask >> p) & 1:
                        crossing.jets[p][j] = decode_jet_beat(receiver.slots[slot].entries[j])

            if clock == SECOND_CHECK:
                self.verdict(cycle, crossing)
                self.reading.remove(crossing)

    def verdict(self, cycle, crossing):
        """Second check, bad-input masks, EMPTY and error records (4.3, 5.1, 5.2)."""
        slot_index = crossing.bc % SLOTS
        record = cycle + ERROR_RECORD - SECOND_CHECK
        for p, receiver in enumerate(self.calo):
            slot = receiver.slots[slot_index]
            aligned = crossing.calo_first[p] and self.tag_matches(receiver, crossing.bc)
            if not aligned:
                self.record(record, "calo_align", p)
            elif slot.good and slot.empty:
                self.record(record, "upstream", p)
            if not (aligned and slot.good and not slot.empty):
                crossing.calo_bad_mask |= 1 << p
            receiver.clear(slot_index)
        for t, receiver in enumerate(self.track):
            slot = receiver.slots[slot_index]
            # A frame still open at the check is late
            aligned = crossing.track_first[t] and self.tag_matches(receiver, crossing.bc) and not slot.open
            if not aligned:
                self.record(record, "track_align", t)
            if not (aligned and slot.good):
                crossing.track_bad_mask |= 1 << t
            receiver.clear(slot_index)

        bank = crossing.bank
        crossing.empty = bool(crossing.calo_bad_mask & ~bank.calo_mask or crossing.track_bad_mask & ~bank.track_mask)
        self.finish(crossing)

    def finish(self, crossing):
        """Arithmetic, output beats and frame counts of a crossing (6, 7, 8.2)."""
        if not crossing.empty:
            jets = [[Jet() if jet is None else jet for jet in row] for row in crossing.jets]
            tracks = [[Track() if track is None else track for track in row] for row in crossing.tracks]
            crossing.result = process_crossing(
                crossing.bank,
                self.num_calo,
                self.num_track,
                jets,
                tracks,
                crossing.calo_first,
                crossing.track_first,
            )
        crossing.frame = expected_frame(
            crossing.bc,
            crossing.orbit_start,
            crossing.epoch,
            crossing.empty,
            crossing.calo_bad_mask,
            crossing.track_bad_mask,
            crossing.result,
        )
        crossing.header = header_cycle(crossing.start, self.num_calo)
        for offset, beat in enumerate(encode_output_frame(crossing.frame)):
            if crossing.header + offset in self.beats:
                raise RuntimeError(f"two frames drive cycle {crossing.header + offset}")
            self.beats[crossing.header + offset] = beat

        self.record(crossing.header, "crossing")
        if crossing.empty:
            self.record(crossing.header, "empty")
            return
        result = crossing.result
        if not result.vertex_valid:
            self.record(crossing.header, "no_vertex")
        if result.overflow:
            self.record(crossing.header, "overflow")
        if result.pileup_count:
            self.record(crossing.header, "pileup", amount=result.pileup_count)

    # -------------------------------------------------------------------------
    # Cycle
    # -------------------------------------------------------------------------
    def in_reset(self, rst_n):
        in_reset = not rst_n or not all(self.rst_history)
        self.rst_history = self.rst_history[1:] + [bool(rst_n)]
        return in_reset

    def step(self, inputs):
        cycle = self.cycle
        self.cycle += 1
        outputs = CycleOutputs()

        if self.in_reset(inputs.rst_n):
            if inputs.access is not None:
                raise ValueError(f"an access cannot complete in cycle {cycle}, the block is in reset")
            self.reset()
            outputs.in_reset = True
            return outputs

        # Crossing start and apply, before the writes of this cycle
        start = self.timer.start(cycle, self.registers.values[ALIGN_DELAY_ADDR])
        if start is not None:
            self.start_crossing(cycle, start[0], start[1])
        self.registers.values[STATUS_ADDR] = self.status(cycle)
        view = dict(self.registers.values)

        self.read_side(cycle)

        # Receivers, with the drain flush of this cycle
        if cycle in self.flush_cycles:
            self.flush_cycles.discard(cycle)
            for receiver in self.calo + self.track:
                receiver.flush()
        for p, receiver in enumerate(self.calo):
            for error in receiver.step(cycle, inputs.calo_valid[p], inputs.calo_data[p]):
                self.record(error.recorded, "calo_framing", p)
        for t, receiver in enumerate(self.track):
            for error in receiver.step(cycle, inputs.track_valid[t], inputs.track_data[t]):
                self.record(error.recorded, "crc" if error.kind == CRC else "track_framing", t)

        # Register port, then the marker
        resync = False
        if inputs.access is not None:
            outputs.prdata, outputs.pslverr, resync = self.access(cycle, inputs.access)
        if inputs.orbit_marker and not resync and self.timer.marker(cycle):
            self.record(cycle + ORBIT_RECORD, "orbit")

        self.count(cycle)
        self.view = view

        if cycle in self.beats:
            outputs.out_valid = True
            outputs.out_data = self.beats.pop(cycle)
        return outputs

    # -------------------------------------------------------------------------
    # Batch run
    # -------------------------------------------------------------------------
    def run(self, stimulus, watch=()):
        if (stimulus.num_calo, stimulus.num_track) != (self.num_calo, self.num_track):
            raise ValueError("stimulus and model sizes differ")
        by_cycle = {}
        for index, access in enumerate(stimulus.accesses):
            if access.cycle in by_cycle:
                raise ValueError(f"two accesses complete in cycle {access.cycle}")
            by_cycle[access.cycle] = index
        responses = [None] * len(stimulus.accesses)
        registers = {addr: [] for addr in watch}
        out_valid = []
        out_data = []

        for cycle in range(stimulus.cycles):
            index = by_cycle.get(cycle)
            access = stimulus.accesses[index] if index is not None else None
            outputs = self.step(stimulus.inputs(cycle, access))
            out_valid.append(outputs.out_valid)
            out_data.append(outputs.out_data)
            if index is not None:
                responses[index] = (outputs.prdata, outputs.pslverr)
            for addr in watch:
                registers[addr].append(self.read_view(self.view, addr)[0])

        self.registers.values[STATUS_ADDR] = self.status(self.cycle)
        final = {addr: self.read_view(self.registers.values, addr)[0] for addr in self.registers.map}
        return BlockResult(out_valid, out_data, responses, registers, final, list(self.crossings), list(self.events))
