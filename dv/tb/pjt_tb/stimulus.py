# =============================================================================
# stimulus.py : deserializer, orbit marker and register plan of a run
# =============================================================================
import numpy as np
from pjt_model import encode_frame

from .maps import MapMaker, RINGS, SECTORS

CROSSING = 14
LINKS = SECTORS
WINDOW = 42
BC_MOD = 4096
RESET_CYCLES = 4
HEADER_DELAY = {0: 28, 1: 52}
LATENCY = {0: 23, 1: 47}
DRAIN = 80

# Register offsets
ID = 0x000
VERSION = 0x004
BUILD = 0x008
CONTROL = 0x010
ALIGN_DELAY = 0x014
STATUS = 0x018
LINK_MASK = 0x020
SEED_THRESHOLD = 0x024
VETO_FRACTION = 0x028
TAG_SHIFT = 0x02C
CRC_STICKY = 0x030
ALIGN_STICKY = 0x034
INCOMPLETE_STICKY = 0x038
CROSSING_COUNT = 0x040
EMPTY_COUNT = 0x044
ORBIT_ERROR_COUNT = 0x048
MAC_OP_COUNT = 0x04C
CRC_COUNT = 0x100
ALIGN_COUNT = 0x180
INCOMPLETE_COUNT = 0x200
TAG_BIAS = 0x300
TAG_WEIGHT = 0x400
WEIGHTS = 220
BIASES = 9

RESYNC = 0x1
COUNTER_CLEAR = 0x2
APPLY_HOLD = 0x4

REGISTER_OFFSETS = (
    [ID, VERSION, BUILD, CONTROL, ALIGN_DELAY, STATUS, LINK_MASK, SEED_THRESHOLD, VETO_FRACTION,
     TAG_SHIFT, CRC_STICKY, ALIGN_STICKY, INCOMPLETE_STICKY, CROSSING_COUNT, EMPTY_COUNT,
     ORBIT_ERROR_COUNT, MAC_OP_COUNT]
    + [base + 4 * link for base in (CRC_COUNT, ALIGN_COUNT, INCOMPLETE_COUNT) for link in range(LINKS)]
    + [TAG_BIAS + 4 * index for index in range(BIASES)]
    + [TAG_WEIGHT + 4 * index for index in range(WEIGHTS // 4)])


class Fault:
    LOST = "lost"
    CRC = "crc"
    BC = "bc"


class ApbOp:
    """One planned register access. A cycle of None issues it in order."""

    def __init__(self, write, addr, data=0, strobe=0xF, cycle=None, label=""):
        self.write = write
        self.addr = addr
        self.data = data
        self.strobe = strobe
        self.cycle = cycle
        self.label = label
        self.result = None
        self.exact = True


class Scenario:
    """Cycle-exact stimulus and the expected crossing schedule of one run.

    Frame n of link l has its word k at the pins in cycle
    origin + 14 n - offset[l] + k, and crossing n starts in
    s(n) = origin + 14 n + 2 + extra, so offset 0 is the latest link at the
    minimum alignment delay.
    """

    def __init__(self, tag_build, crossings, seed=1, skew=0, delay=0, extra=0, orbit=24,
                 origin=None, name="run"):
        self.tag_build = int(tag_build)
        self.name = name
        self.crossings = crossings
        self.rng = np.random.default_rng(seed)
        self.seed = seed
        self.delay = delay
        self.extra = extra
        if np.isscalar(skew):
            self.offsets = np.zeros(LINKS, np.int64)
            if skew:
                self.offsets = self.rng.integers(0, skew + 1, LINKS)
                self.offsets[self.rng.integers(0, LINKS)] = 0
        else:
            self.offsets = np.asarray(skew, np.int64)
        assert self.offsets.min() >= 0 and self.offsets.max() + extra <= WINDOW

        # Register set-up before the first lock
        self.cfg = {"mask": 0, "threshold": 16, "fraction": 64}
        self.setup = []
        self.timed = []
        if delay:
            self.setup.append(ApbOp(True, ALIGN_DELAY, delay, label="delay"))
        if self.tag_build:
            self.randomize_network()

        # Links and markers
        self.dead = set()
        self.lost = {}
        self.crc_bad = set()
        self.bc_override = {}
        self.slips = {}
        self.map_override = {}
        self.map_cache = {}
        self.frame_cache = {}
        self.extra_markers = set()
        self.dropped_markers = set()
        self.resets = []

        # Crossing schedule
        self.segments = []
        self.orbit_starts = []
        self.cfg_changes = []
        self.origin = origin
        self.orbit = orbit
        self.checks = []
        self.marker_cycles = set()

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------
    def configure(self, mask=None, threshold=None, fraction=None):
        if mask is not None:
            self.cfg["mask"] = mask
            self.setup.append(ApbOp(True, LINK_MASK, mask, label="mask"))
        if threshold is not None:
            self.cfg["threshold"] = threshold
            self.setup.append(ApbOp(True, SEED_THRESHOLD, threshold, label="threshold"))
        if fraction is not None:
            self.cfg["fraction"] = fraction
            self.setup.append(ApbOp(True, VETO_FRACTION, fraction, label="fraction"))

    def network_writes(self, cycle=None, shifts=(7, 8, 6)):
        weights = self.rng.integers(-128, 128, WEIGHTS)
        biases = self.rng.integers(-2000, 2000, BIASES)
        ops = []
        for word in range(WEIGHTS // 4):
            value = 0
            for lane in range(4):
                value |= (int(weights[4 * word + lane]) & 0xFF) << (8 * lane)
            ops.append(ApbOp(True, TAG_WEIGHT + 4 * word, value, cycle=cycle, label="weight"))
        for index in range(BIASES):
            ops.append(ApbOp(True, TAG_BIAS + 4 * index, int(biases[index]) & 0xFFFF, cycle=cycle,
                             label="bias"))
        shift = shifts[0] | (shifts[1] << 8) | (shifts[2] << 16)
        ops.append(ApbOp(True, TAG_SHIFT, shift, cycle=cycle, label="shift"))
        return ops

    def randomize_network(self):
        self.setup.extend(self.network_writes())

    def finish(self):
        """End the last segment with a resync and fix the markers."""
        last = self.segments[-1]
        end = last["first"] + self.crossings
        if self.orbit:
            for index, segment in enumerate(self.segments):
                stop = self.segments[index + 1]["first"] if index + 1 < len(self.segments) else end
                if segment["cut"]:
                    while stop > segment["first"] and self.start(stop) + 20 >= segment["cut"][1]:
                        stop -= 1
                self.orbits(segment["first"], stop, self.orbit)
        if last["cut"] is None:
            self.resync(self.start(end - 1) + 3)
        self.end_cycle = last["cut"][1]
        self.freeze(end)

    def finalize(self, lock=0):
        """Place the first lock after set-up and receiver hunting."""
        if self.origin is None:
            busy = RESET_CYCLES + 8 + 6 * len(self.setup) + self.delay + 20
            busy = max(busy, RESET_CYCLES + 2 + 15 * CROSSING + WINDOW + 30)
            self.origin = CROSSING * (busy // CROSSING + 2)
        if not self.segments:
            self.lock(lock)
        return self

    # -------------------------------------------------------------------------
    # Crossing timer plan
    # -------------------------------------------------------------------------
    def start(self, n):
        return self.origin + CROSSING * n + 2 + self.extra

    def marker_cycle(self, n):
        return self.start(n) - 1 - self.delay

    def lock(self, n):
        """Lock marker for crossing n or later, opening a new segment.

        The links keep counting bunches across a relock, so the new orbit
        starts where the old count is a multiple of 4 to keep every receiver's
        slot order.
        """
        if self.orbit_starts:
            n += (self.orbit_starts[-1] - n) % 4
        self.segments.append({"first": n, "cut": None})
        self.orbit_starts.append(n)
        self.orbit_starts.sort()
        return n

    def orbit_marker(self, n):
        """Accepted marker that makes crossing n bunch counter 0."""
        self.orbit_starts.append(n)
        self.orbit_starts.sort()

    def orbits(self, first, last, length):
        for n in range(first + length, last, length):
            if n not in self.orbit_starts:
                self.orbit_marker(n)

    def resync(self, cycle):
        """Resync write started in the given cycle, ending the segment."""
        self.timed.append(ApbOp(True, CONTROL, RESYNC, cycle=cycle, label="resync"))
        self.segments[-1]["cut"] = ("resync", cycle)

    def reset(self, first, last):
        """rst_n low in cycles first to last - 1."""
        self.resets.append((first, last))
        if self.segments:
            self.segments[-1]["cut"] = ("reset", first)

    def bc(self, n):
        starts = [start for start in self.orbit_starts if start <= n]
        base = starts[-1] if starts else self.orbit_starts[0]
        return (n - base) % BC_MOD

    def change_config(self, first_crossing, **changes):
        """Record the configuration crossings from first_crossing on use."""
        self.cfg_changes.append((first_crossing, dict(changes)))
        self.cfg_changes.sort(key=lambda item: item[0])

    def config_of(self, n):
        cfg = dict(self.cfg)
        for first, changes in self.cfg_changes:
            if n >= first:
                cfg.update(changes)
        return cfg

    # -------------------------------------------------------------------------
    # Faults
    # -------------------------------------------------------------------------
    def lose(self, link, n, words):
        self.lost.setdefault((link, n), set()).update(words)

    def corrupt(self, link, n):
        self.crc_bad.add((link, n))

    def wrong_bc(self, link, n, value):
        self.bc_override[(link, n)] = value

    def kill(self, link):
        self.dead.add(link)

    def slip(self, link, cycle, later=True):
        self.slips.setdefault(link, []).append((cycle, -1 if later else 1))

    # -------------------------------------------------------------------------
    # Maps and frames
    # -------------------------------------------------------------------------
    def set_map(self, n, ecal, hcal):
        self.map_override[n] = (np.asarray(ecal, np.int64), np.asarray(hcal, np.int64))
        self.frame_cache.pop(n, None)

    def map(self, n):
        if n in self.map_override:
            return self.map_override[n]
        if n not in self.map_cache:
            # Seeded per crossing, so an evicted map comes back the same
            self.map_cache[n] = MapMaker((self.seed, n % (1 << 32))).event()
            if len(self.map_cache) > 64:
                self.map_cache.pop(next(iter(self.map_cache)))
        return self.map_cache[n]

    def frame(self, n):
        if n not in self.frame_cache:
            ecal, hcal = self.map(n)
            words = []
            for link in range(LINKS):
                bc = self.bc_override.get((link, n), self.bc(n))
                words.append(encode_frame(bc, ecal[:, link], hcal[:, link],
                                          corrupt_crc=(link, n) in self.crc_bad))
            self.frame_cache[n] = words
            if len(self.frame_cache) > 64:
                self.frame_cache.pop(next(iter(self.frame_cache)))
        return self.frame_cache[n]

    def word_index(self, link, cycle):
        index = cycle - self.origin + int(self.offsets[link])
        for at, delta in self.slips.get(link, ()):
            if cycle >= at:
                index += delta
        return index

    # -------------------------------------------------------------------------
    # Pins of one cycle
    # -------------------------------------------------------------------------
    def rst_n(self, cycle):
        if cycle < RESET_CYCLES:
            return 0
        return 0 if any(first <= cycle < last for first, last in self.resets) else 1

    def freeze(self, end_crossing):
        """Fix the marker cycles once the run length is known."""
        self.end_crossing = end_crossing
        self.marker_cycles = set(self.extra_markers)
        for n in self.orbit_starts:
            if n < end_crossing and n not in self.dropped_markers:
                self.marker_cycles.add(self.marker_cycle(n))

    def marker(self, cycle):
        return int(cycle in self.marker_cycles)

    def burst(self, cycle, ops, spacing=4):
        """Timed accesses back to back from the given cycle on.

        Only the first is held to its cycle, the others follow as soon as
        the port is free, because a weight write may be held.
        """
        for index, op in enumerate(ops):
            op.cycle = cycle + spacing * index
            op.exact = index == 0
            self.timed.append(op)
        return cycle + spacing * len(ops)

    def links(self, cycle):
        valid = 0
        data = 0
        for link in range(LINKS):
            if link in self.dead:
                continue
            index = self.word_index(link, cycle)
            n, k = divmod(index, CROSSING)
            if k in self.lost.get((link, n), ()):
                continue
            valid |= 1 << link
            data |= self.frame(n)[link][k] << (32 * link)
        return valid, data

    # -------------------------------------------------------------------------
    # Expected crossings
    # -------------------------------------------------------------------------
    def expected_crossings(self, resync_cycles, end_cycle):
        """Crossings that must emit a frame, as (n, bc, start)."""
        expected = []
        resyncs = iter(resync_cycles)
        for index, segment in enumerate(self.segments):
            last = self.segments[index + 1]["first"] if index + 1 < len(self.segments) else None
            cut = segment["cut"]
            limit = None
            if cut and cut[0] == "resync":
                limit = next(resyncs, None)
            n = segment["first"]
            while last is None or n < last:
                start = self.start(n)
                done = start + HEADER_DELAY[self.tag_build] + 6
                if cut and cut[0] == "reset" and done >= cut[1]:
                    break
                if limit is not None and start > limit:
                    break
                if limit is None and done >= end_cycle:
                    break
                expected.append((n, self.bc(n), start))
                n += 1
        return expected

    def latest_word13(self, n, link_mask):
        live = [link for link in range(LINKS)
                if link not in self.dead and not (link_mask >> link) & 1]
        if not live:
            return None
        return self.origin + CROSSING * n - int(min(self.offsets[link] for link in live)) + 13

    def raw_map(self, n, link_mask):
        ecal, hcal = self.map(n)
        ecal = ecal.copy()
        hcal = hcal.copy()
        for link in range(LINKS):
            if (link_mask >> link) & 1:
                ecal[:, link] = 0
                hcal[:, link] = 0
        return ecal, hcal


__all__ = ["Scenario", "Fault", "ApbOp", "REGISTER_OFFSETS", "CROSSING", "HEADER_DELAY", "LATENCY",
           "RINGS", "SECTORS"]
