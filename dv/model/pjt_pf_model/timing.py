# =============================================================================
# timing.py : latency, arrival windows, verdict and crossing timer
# =============================================================================
from dataclasses import dataclass, field
from typing import NamedTuple

CROSSING_CLOCKS = 14
CLUSTERS_PER_INPUT = 6
GROUP_SIZE = 4
BC_MODULO = 4096
SLOTS = 4
ORBIT_MIN_BC = 8
DRAIN_CYCLES = 80
ORBIT_RECORD = 2

TRACK_HEADER_WINDOW = (-44, -3)
CALO_HEADER_WINDOW = (-44, 4)

# Cycles after s(b)
TRACK_FIRST_CHECK = 1
TRACK_READ = 1
CALO_FIRST_CHECK = 6
JET_READ = 7
SECOND_CHECK = 13
LAST_BEAT_AT_LATEST = 10
ERROR_RECORD = 14
HEADER_AFTER_GROUPS = 39


def groups(num_calo):
    """G = ceil(6P / 4) cluster groups (1)."""
    return -(-CLUSTERS_PER_INPUT * num_calo // GROUP_SIZE)


def latency(num_calo):
    """L = 42 + G, from the last input beat to the last output beat (9)."""
    return 42 + groups(num_calo)


def first_crossing_start(marker_cycle, align_delay):
    """s(0) = m + 1 + D (4.1)."""
    return marker_cycle + 1 + align_delay


def header_cycle(s, num_calo):
    """Cycle of the header beat, s + 39 + G (9)."""
    return s + HEADER_AFTER_GROUPS + groups(num_calo)


def beat_cycles(s, num_calo):
    """Cycles of the 14 output beats of the crossing started in s (7.1, 9)."""
    first = header_cycle(s, num_calo)
    return list(range(first, first + CROSSING_CLOCKS))


def in_window(offset, window):
    return offset is not None and window[0] <= offset <= window[1]


# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
class Verdict(NamedTuple):
    good: tuple
    calo_bad_mask: int
    track_bad_mask: int
    empty: bool


def verdict(calo_whole, calo_offset, track_whole, track_offset, calo_mask=0, track_mask=0, calo_upstream_empty=None):
    """Good inputs, bad-input masks and EMPTY of one crossing (4.3, 4.4, 5.1).

    calo_whole[p] and track_whole[t] tell whether the frame of the crossing
    was received without a framing or CRC error, and the offsets give its
    header cycle relative to s(b), None when no frame was sent. A cluster
    frame whose header has EMPTY set is bad even when whole. good is the
    pair (calorimeter list, track list).
    """
    if calo_upstream_empty is None:
        calo_upstream_empty = [False] * len(calo_whole)
    calo_good = [
        bool(whole) and in_window(offset, CALO_HEADER_WINDOW) and not upstream
        for whole, offset, upstream in zip(calo_whole, calo_offset, calo_upstream_empty)
    ]
    track_good = [
        bool(whole) and in_window(offset, TRACK_HEADER_WINDOW) for whole, offset in zip(track_whole, track_offset)
    ]
    calo_bad = sum(1 << p for p, good in enumerate(calo_good) if not good)
    track_bad = sum(1 << t for t, good in enumerate(track_good) if not good)
    empty = bool(calo_bad & ~calo_mask) or bool(track_bad & ~track_mask)
    return Verdict((calo_good, track_good), calo_bad, track_bad, empty)


def read_flags(good, mask):
    """Inputs read into the arithmetic of a crossing whose frame is kept (4.3).

    A bad unmasked input empties the frame, so its contents never matter,
    and a masked input is never read.
    """
    return [bool(ok) and not (mask >> index) & 1 for index, ok in enumerate(good)]


# -----------------------------------------------------------------------------
# Crossing timer
# -----------------------------------------------------------------------------
@dataclass
class Crossing:
    start: int
    bc: int
    orbit_start: bool
    epoch: int


@dataclass
class TimerResult:
    crossings: list = field(default_factory=list)
    orbit_errors: list = field(default_factory=list)
    applies: list = field(default_factory=list)
    locks: list = field(default_factory=list)

    @property
    def orbit_error_count(self):
        return len(self.orbit_errors)

    def starts(self):
        return [(x.start, x.bc, x.orbit_start, x.epoch) for x in self.crossings]


def value_at(changes, cycle, default=0):
    """Value in a cycle of a register whose new values apply from given cycles."""
    value = default
    for when, new in sorted(changes):
        if when <= cycle:
            value = new
    return value


class TimerState:
    """Step-wise lock, marker acceptance and drain of 4.1, 4.2 and 4.5.

    Each cycle is taken as start(), then resync() when a resync write
    completes in it, then marker() when its marker is seen.
    """

    def __init__(self):
        self.locked = False
        self.lock_marker = None
        self.lock_target = None
        self.pending_target = None
        self.next_start = None
        self.next_bc = 0
        self.delay = 0
        self.drain_start = -1
        self.drain_end = -2

    def draining(self, cycle):
        return self.drain_start <= cycle <= self.drain_end

    def marker_pending(self):
        """A locking or accepted marker waits for its crossing (8.2)."""
        return self.lock_marker is not None or self.lock_target is not None or self.pending_target is not None

    def start(self, cycle, align_delay):
        """(bc, orbit_start, locks) of a crossing starting in this cycle, or None.

        align_delay is the register value seen in this cycle, sampled in the
        cycle after a locking marker.
        """
        if self.lock_marker is not None and cycle == self.lock_marker + 1:
            self.delay = align_delay
            self.lock_target = cycle + self.delay

        if self.lock_target == cycle:
            self.locked = True
            self.lock_marker = self.lock_target = None
            bc, orbit_start, locks = 0, True, True
        elif self.locked and self.next_start == cycle:
            locks = False
            if self.pending_target == cycle:
                self.pending_target = None
                bc, orbit_start = 0, True
            else:
                bc, orbit_start = self.next_bc, False
        else:
            return None
        self.next_start = cycle + CROSSING_CLOCKS
        self.next_bc = (bc + 1) % BC_MODULO
        return bc, orbit_start, locks

    def resync(self, cycle):
        """Drop every pending start and drain from the next cycle (4.5)."""
        self.locked = False
        self.lock_marker = self.lock_target = self.pending_target = self.next_start = None
        self.drain_start, self.drain_end = cycle + 1, cycle + DRAIN_CYCLES

    def marker(self, cycle):
        """Take a marker; True when it is an orbit error."""
        if self.draining(cycle):
            return False
        if not self.locked:
            if self.lock_marker is None and self.lock_target is None:
                self.lock_marker = cycle
                return False
            return True
        target = cycle + 1 + self.delay
        offset = target - self.next_start
        bc = (self.next_bc + offset // CROSSING_CLOCKS) % BC_MODULO
        if offset >= 0 and offset % CROSSING_CLOCKS == 0 and bc % SLOTS == 0 and bc >= ORBIT_MIN_BC:
            if self.pending_target is None:
                self.pending_target = target
                return False
        return True


class CrossingTimer:
    """Lock, marker acceptance, apply, resync and drain of 4.1 to 4.5 and 8.3.

    Markers are given by cycle. A resync is given by the cycle t in which
    its write completes. align_delay and apply_hold are lists of
    (cycle, value), each value held from its cycle on, so a write that
    completes in cycle w takes effect from w + 1.
    """

    def __init__(self, markers=(), resyncs=(), align_delay=(), apply_hold=(), epoch=0):
        self.markers = set(markers)
        self.resyncs = set(resyncs)
        self.align_delay = list(align_delay)
        self.apply_hold = list(apply_hold)
        self.epoch = epoch

    def run(self, cycles):
        result = TimerResult()
        state = TimerState()
        for cycle in range(cycles):
            start = state.start(cycle, value_at(self.align_delay, cycle))
            if start is not None:
                bc, orbit_start, locks = start
                if locks:
                    result.locks.append(cycle)
                if orbit_start and not value_at(self.apply_hold, cycle):
                    self.epoch ^= 1
                    result.applies.append(cycle)
                result.crossings.append(Crossing(cycle, bc, orbit_start, self.epoch))

            # Resync drops every pending start and the marker of its own cycle
            if cycle in self.resyncs:
                state.resync(cycle)
                continue

            if cycle in self.markers and state.marker(cycle):
                result.orbit_errors.append(cycle + ORBIT_RECORD)
        return result
