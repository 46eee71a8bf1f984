# =============================================================================
# receivers.py : cycle models of the cluster and track receivers
# =============================================================================
from dataclasses import dataclass, field
from typing import NamedTuple

from .frames import CLUSTER_FRAME_BEATS, JETS, TRACKS, TYPE_HEADER, TYPE_SHIFT, TYPE_TRACK, TYPE_TRAILER, crc16_beats
from .timing import SLOTS

BC_MASK = 0xFFF
EMPTY_BIT = 12
JET_COUNT_SHIFT = 52
JET_COUNT_MASK = 0x7
JET_ENTRY_MASK = (1 << 32) - 1
TRACK_ENTRY_MASK = (1 << 46) - 1
TRACK_VALID = 1
CRC_MASK = 0xFFFF

# Cycles from a beat at the pins to the cycle in which its write is made
WRITE_DELAY = 1
TRACK_GOOD_DELAY = 2
ERROR_RECORD = 2

FRAMING = "framing"
CRC = "crc"

HUNTING = "hunting"
IDLE = "idle"
FRAME = "frame"


class ReceiverError(NamedTuple):
    kind: str
    shown: int
    recorded: int


@dataclass
class Slot:
    """One buffer slot as a read sees it (3.4)."""

    tag: int = 0
    tag_valid: bool = False
    good: bool = False
    empty: bool = False
    open: bool = False
    entries: list = field(default_factory=list)


# -----------------------------------------------------------------------------
# Buffer of four slots
# -----------------------------------------------------------------------------
class Buffer:
    """Slots with their writes queued by the cycle in which they are made.

    The slots hold what a read in the current cycle sees. commit(cycle)
    makes the writes of that cycle together with the read-side clears and
    the drain flush requested for it, so they are seen from cycle + 1.
    """

    def __init__(self, entries):
        self.slots = [Slot(entries=[0] * entries) for _ in range(SLOTS)]
        self.reset()

    def reset(self):
        for slot in self.slots:
            slot.tag_valid = False
            slot.good = False
            slot.open = False
        self.pending = {}
        self.clears = set()
        self.flushing = False

    def write(self, cycle, action, index, value=None):
        self.pending.setdefault(cycle, []).append((action, index, value))

    def commit(self, cycle):
        if not (self.pending or self.clears or self.flushing):
            return
        due = []
        for made in sorted(made for made in self.pending if made <= cycle):
            due += self.pending.pop(made)
        clears, self.clears = self.clears, set()
        flushing, self.flushing = self.flushing, False

        # The drain flush loses every write made in its cycle
        if flushing:
            for slot in self.slots:
                slot.tag_valid = False
                slot.good = False
                slot.open = False
            return

        headers = {index for action, index, _ in due if action == "header"}
        for action, index, value in due:
            slot = self.slots[index]
            if action == "header":
                slot.tag, slot.empty, clear_entry = value
                slot.tag_valid = True
                slot.good = False
                slot.open = value[2] is clear_track_valid
                slot.entries = [clear_entry(entry) for entry in slot.entries]
            elif action == "entry":
                position, word = value
                slot.entries[position] = word
            elif action == "good" and index not in clears and index not in headers:
                slot.good = True
            if action in ("good", "close") and index not in headers:
                slot.open = False

        # A header write keeps its tag valid against the read-side clear
        for index in clears:
            slot = self.slots[index]
            slot.good = False
            if index not in headers:
                slot.tag_valid = False


# -----------------------------------------------------------------------------
# Cluster receiver
# -----------------------------------------------------------------------------
def clear_jet(entry):
    return 0


def valid_prefix(valid_bits):
    count = sum(valid_bits)
    return list(valid_bits) == [1] * count + [0] * (len(valid_bits) - count)


class ClusterReceiver:
    """Framing of one calorimeter input and its buffer writes (3.1, 3.4).

    step() takes the (valid, data) pair at the pins in a cycle and returns
    the errors shown in it. clear() and flush() request the read-side clear
    and the drain flush made in the cycle about to be stepped.
    """

    def __init__(self):
        self.buffer = Buffer(JETS)
        self.reset()

    def reset(self):
        self.buffer.reset()
        self.waiting = True
        self.run = 0
        self.slot = 0
        self.jet_count = 0
        self.valid_bits = []

    @property
    def slots(self):
        return self.buffer.slots

    def clear(self, slot):
        self.buffer.clears.add(slot)

    def flush(self):
        self.buffer.flushing = True

    def step(self, cycle, valid, data):
        errors = self.frame(cycle, bool(valid), int(data))
        self.buffer.commit(cycle)
        return errors

    def frame(self, cycle, valid, data):
        if self.waiting:
            self.waiting = valid
            return []
        made = cycle + WRITE_DELAY

        # Beats of a run
        if valid:
            self.run += 1
            if self.run == 1:
                bc = data & BC_MASK
                self.slot = bc % SLOTS
                self.jet_count = (data >> JET_COUNT_SHIFT) & JET_COUNT_MASK
                self.valid_bits = []
                empty = bool((data >> EMPTY_BIT) & 1)
                self.buffer.write(made, "header", self.slot, (bc, empty, clear_jet))
            elif self.run <= CLUSTER_FRAME_BEATS:
                self.valid_bits.append(data & 1)
                self.buffer.write(made, "entry", self.slot, (self.run - 2, data & JET_ENTRY_MASK))
            elif self.run == CLUSTER_FRAME_BEATS + 1:
                return [ReceiverError(FRAMING, cycle, cycle + ERROR_RECORD)]
            return []

        # Valid low ends the run
        run, self.run = self.run, 0
        if run == 0 or run > CLUSTER_FRAME_BEATS:
            return []
        if run < CLUSTER_FRAME_BEATS:
            return [ReceiverError(FRAMING, cycle, cycle + ERROR_RECORD)]
        if not valid_prefix(self.valid_bits) or sum(self.valid_bits) != self.jet_count:
            return [ReceiverError(FRAMING, cycle, cycle + ERROR_RECORD)]
        self.buffer.write(made, "good", self.slot)
        return []


# -----------------------------------------------------------------------------
# Track receiver
# -----------------------------------------------------------------------------
def beat_type(data):
    return (data >> TYPE_SHIFT) & 0x3


def clear_track_valid(entry):
    return entry & ~TRACK_VALID


class TrackReceiver:
    """Hunting, framing and CRC of one track link and its buffer writes (3.2 to 3.4).

    state is hunting, idle or frame, and position is the frame position
    expected next while in a frame.
    """

    def __init__(self):
        self.buffer = Buffer(TRACKS)
        self.reset()

    def reset(self):
        self.buffer.reset()
        self.state = HUNTING
        self.position = 0
        self.slot = 0
        self.beats = []

    @property
    def slots(self):
        return self.buffer.slots

    def clear(self, slot):
        self.buffer.clears.add(slot)

    def flush(self):
        self.buffer.flushing = True

    def step(self, cycle, valid, data):
        errors = self.frame(cycle, bool(valid), int(data))
        self.buffer.commit(cycle)
        return errors

    def error(self, cycle, state, kind=FRAMING):
        self.state = state
        return [ReceiverError(kind, cycle, cycle + ERROR_RECORD)]

    def frame(self, cycle, valid, data):
        kind = beat_type(data)
        made = cycle + WRITE_DELAY

        if self.state == HUNTING:
            if not valid or kind == TYPE_TRAILER:
                self.state = IDLE
            return []

        if self.state == IDLE:
            if not valid:
                return []
            if kind != TYPE_HEADER:
                return self.error(cycle, HUNTING)
            bc = data & BC_MASK
            self.slot = bc % SLOTS
            self.beats = [data]
            self.state = FRAME
            self.position = 1
            self.buffer.write(made, "header", self.slot, (bc, False, clear_track_valid))
            return []

        # In a frame; an error ends it, closed in the cycle it is recorded
        closed = cycle + TRACK_GOOD_DELAY
        if not valid:
            self.buffer.write(closed, "close", self.slot)
            return self.error(cycle, IDLE)
        if self.position <= TRACKS:
            if kind != TYPE_TRACK:
                self.buffer.write(closed, "close", self.slot)
                return self.error(cycle, HUNTING)
            self.buffer.write(made, "entry", self.slot, (self.position - 1, data & TRACK_ENTRY_MASK))
            self.beats.append(data)
            self.position += 1
            return []
        if kind != TYPE_TRAILER:
            self.buffer.write(closed, "close", self.slot)
            return self.error(cycle, HUNTING)
        self.state = IDLE
        if crc16_beats(self.beats) != data & CRC_MASK:
            self.buffer.write(closed, "close", self.slot)
            return [ReceiverError(CRC, cycle, cycle + ERROR_RECORD)]
        self.buffer.write(cycle + TRACK_GOOD_DELAY, "good", self.slot)
        return []
