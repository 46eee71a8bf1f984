# =============================================================================
# plan.py : cycle plan of one run
# =============================================================================
import numpy as np

from .stimulus import (ALIGN_DELAY, ALIGN_DELAY_MAX, BC_MOD, BIAS, BIAS_BITS, CROSSING, DECISIONS, ENABLE,
                       ETA_OFFSET, ETA_OFFSET_MAX, FRAME_BEATS, HEADER_JUNK_MASK, HT_THRESHOLD,
                       INPUT_MASK, JET_JUNK_MASK, JETS, MASS_SHIFT, RESET_CYCLES, RESET_START, ROWS,
                       SKEW_MAX, SYNC_CYCLES, THRESHOLD, TREE, TREE_COUNT, Frame, estimate_features,
                       latency, random_jets, random_tree, read, register_offsets, tree_address, write)

# Accesses take a setup cycle and two access cycles, a tree table read two more
ACCESS_CYCLES = 3
TABLE_READ_EXTRA = 2


def access_cycles(ops):
    """Cycles that a run of back-to-back accesses takes."""
    return sum(ACCESS_CYCLES + (TABLE_READ_EXTRA if not op.write and op.addr >= TREE else 0) for op in ops)


# Cycles after the last beat of a run before the read-back
TAIL = 80


class Scenario:
    """Pins and register accesses of one run, planned to the cycle.

    Crossing b of the upstream processors starts at s(b) = lock + 1 + delay
    + 14 b in the block, and input p sends its header of crossing b in cycle
    s(b) - 2 - extra - offset[p], so the input with offset 0 is the latest
    and extra is the alignment delay beyond the minimum.
    """

    def __init__(self, num_inputs, num_engines, name, seed=1, crossings=24, skew=0, arrival=30,
                 orbit=36, extra=0, lead=2, junk=False, sort_jets=None, jet_count=None):
        self.num_inputs = num_inputs
        self.num_engines = num_engines
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.crossings = crossings
        self.orbit = orbit
        self.extra = extra
        self.lead = lead
        self.junk = junk
        self.delay = arrival + 1 + extra
        assert 0 <= self.delay <= ALIGN_DELAY_MAX and orbit % 4 == 0 and orbit >= 8

        # Input skew, one input at the latest position
        if np.isscalar(skew):
            self.offsets = [0] * num_inputs
            if skew:
                self.offsets = [int(value) for value in self.rng.integers(0, skew + 1, num_inputs)]
                self.offsets[int(self.rng.integers(0, num_inputs))] = 0
        else:
            self.offsets = [int(value) for value in skew]
        assert max(self.offsets) + extra <= SKEW_MAX

        self.config = {
            "mask": 0,
            "eta_offset": [0] * num_inputs,
            "ht_threshold": 0,
            "mass_shift": 0,
            "bias": 0,
            "thresholds": [0] * DECISIONS,
            "enable": 1,
        }
        self.trees = []
        self.tree_count = None
        self.table_junk = False

        # Upstream frames, by (input, crossing); None is a missing frame
        self.frames = {}
        for b in range(-lead, crossings):
            for p in range(num_inputs):
                sort = sort_jets if sort_jets is not None else self.rng.random() < 0.8
                frame = Frame(b % orbit % BC_MOD, random_jets(self.rng, jet_count, sort))
                if junk and self.rng.random() < 0.3:
                    frame.header_junk = int(self.rng.integers(0, 1 << 63)) & HEADER_JUNK_MASK
                    frame.jet_junk = [int(self.rng.integers(0, 1 << 63)) & JET_JUNK_MASK for _ in range(JETS)]
                self.frames[(p, b)] = frame

        self.extra_markers = []
        self.resets = []
        self.setup = []
        self.timed = []
        self.final = []
        self.checks = []
        self.notes = []
        self.lock_cycle = None
        self.end_cycle = None

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------
    @property
    def max_trees(self):
        return ROWS * self.num_engines

    def random_config(self):
        rng = self.rng
        config = self.config
        config["eta_offset"] = [int(rng.integers(0, ETA_OFFSET_MAX + 1)) for _ in range(self.num_inputs)]
        config["ht_threshold"] = int(rng.choice([0, 0, int(rng.integers(1, 400)), int(rng.integers(0, 8192))]))
        config["mass_shift"] = int(rng.choice([0, int(rng.integers(1, 12)), int(rng.integers(12, 32))]))
        config["bias"] = int(rng.integers(-3000, 3001))
        config["thresholds"] = sorted(int(value) for value in rng.integers(-6000, 6001, DECISIONS))
        return config

    def mask_inputs(self, mask):
        """Mask inputs, keeping an unmasked input at offset 0 for the minimum delay."""
        self.config["mask"] = mask
        unmasked = [p for p in range(self.num_inputs) if not (mask >> p) & 1]
        if unmasked and min(self.offsets[p] for p in unmasked):
            self.offsets[min(unmasked, key=lambda p: self.offsets[p])] = 0

    def samples(self):
        """Estimated feature vectors of every planned crossing."""
        rows = []
        for b in range(self.crossings):
            frames = [self.frames.get((p, b)) for p in range(self.num_inputs)]
            rows.append(estimate_features(frames, self.config))
        return np.array(rows, np.int64)

    def random_trees(self, count=None):
        count = self.max_trees if count is None else count
        samples = self.samples()
        self.trees = [random_tree(self.rng, samples) for _ in range(count)]
        self.tree_count = count
        roots = [np.mean(samples[:, tree.nodes[0][0]] > tree.nodes[0][1]) for tree in self.trees]
        if roots:
            self.notes.append(f"root nodes send {100 * np.mean(roots):.0f} % of the planned crossings right, "
                              f"{sum(0 < share < 1 for share in roots)} of {len(roots)} split them")

        # Decision thresholds spread over the estimated scores
        scores = [self.config["bias"] + sum(tree.leaf(row) for tree in self.trees) for row in samples]
        if scores:
            self.config["thresholds"] = [int(np.quantile(scores, share)) for share in (0.2, 0.4, 0.6, 0.8)]
        return self.trees

    def table_writes(self, trees=None, first=0, cycle=None):
        trees = self.trees if trees is None else trees
        junk = self.rng if self.table_junk else None
        ops = []
        for index, tree in enumerate(trees):
            for word, data in tree.words(junk):
                ops.append(write(tree_address(first + index, word), data, cycle=None, label=f"tree {first + index}"))
        if ops:
            ops[0].cycle = cycle
        return ops

    def config_writes(self, config=None, enable=True):
        config = self.config if config is None else config
        ops = [write(INPUT_MASK, config["mask"], label="mask")]
        ops += [write(ETA_OFFSET + 4 * p, value, label=f"eta offset {p}")
                for p, value in enumerate(config["eta_offset"])]
        ops.append(write(HT_THRESHOLD, config["ht_threshold"], label="ht threshold"))
        ops.append(write(MASS_SHIFT, config["mass_shift"], label="mass shift"))
        ops.append(write(BIAS, config["bias"] & ((1 << BIAS_BITS) - 1), label="bias"))
        ops += [write(THRESHOLD + 4 * k, value & 0xFFFFFF, label=f"threshold {k}")
                for k, value in enumerate(config["thresholds"])]
        if enable:
            ops.append(write(ENABLE, config["enable"], label="enable"))
        return ops

    def program(self):
        """Alignment delay, tree table and TREE_COUNT, shadows, then the enable."""
        count = len(self.trees) if self.tree_count is None else self.tree_count
        ops = [write(ALIGN_DELAY, self.delay, label="align delay")]
        ops += self.table_writes()
        ops.append(write(TREE_COUNT, count, label="tree count"))
        ops += self.config_writes()
        return ops

    # -------------------------------------------------------------------------
    # Timing
    # -------------------------------------------------------------------------
    @property
    def release_cycle(self):
        return RESET_START + RESET_CYCLES

    @property
    def setup_cycle(self):
        return self.release_cycle + SYNC_CYCLES + 2

    def finalize(self, setup=None):
        """Fix the set-up accesses and place the lock marker after them."""
        self.setup = self.program() if setup is None else setup
        busy = self.setup_cycle + access_cycles(self.setup) + 20
        first_header = self.delay - 1 - CROSSING * self.lead - self.extra - max(self.offsets)
        earliest = self.release_cycle + SYNC_CYCLES + 4
        self.lock_cycle = max(busy, earliest - first_header)
        return self

    def start(self, b):
        """Start cycle s(b) of upstream crossing b."""
        return self.lock_cycle + 1 + self.delay + CROSSING * b

    def marker_cycle(self, b):
        return self.start(b) - 1 - self.delay

    def header_cycle(self, p, b):
        frame = self.frames.get((p, b))
        shift = frame.shift if frame is not None else 0
        return self.start(b) - 2 - self.extra - self.offsets[p] + shift

    def bc(self, b):
        return b % self.orbit % BC_MOD

    def latency(self):
        return latency(self.num_inputs, self.num_engines) + self.extra

    def markers(self):
        cycles = [self.marker_cycle(b) for b in range(0, self.crossings, self.orbit)]
        return sorted(set(cycles + list(self.extra_markers)))

    def reset(self, first, length):
        """rst_n low in cycles first to first + length - 1."""
        self.resets.append((first, length))

    def at(self, cycle, *ops):
        """Accesses issued back to back from the given setup cycle."""
        ops = list(ops)
        ops[0].cycle = cycle
        for op in ops[1:]:
            op.cycle = None
        self.timed.append((cycle, ops))
        self.timed.sort(key=lambda group: group[0])

    # -------------------------------------------------------------------------
    # Faults
    # -------------------------------------------------------------------------
    def frame(self, p, b):
        return self.frames.get((p, b))

    def drop(self, p, b):
        self.frames[(p, b)] = None

    def silence(self, p, first, last):
        for b in range(first, last):
            self.frames[(p, b)] = None

    def run_length(self, p, b, length):
        """A run of 1 to 6 beats, or of 8 or more with junk beats after the frame."""
        frame = self.frames[(p, b)]
        frame.length = length
        frame.extra_beats = [int(self.rng.integers(0, 1 << 63)) for _ in range(max(0, length - FRAME_BEATS))]

    def merge_next(self, p, b):
        """Frame b + 1 follows frame b with no gap, a run of 14 beats."""
        following = self.frames[(p, b + 1)]
        frame = self.frames[(p, b)]
        frame.extra_beats = following.beats()
        frame.length = 2 * FRAME_BEATS
        self.frames[(p, b + 1)] = None

    def break_prefix(self, p, b):
        """Clear the VALID bit of a jet beat ahead of a valid one."""
        frame = self.frames[(p, b)]
        if not frame.jets:
            frame.jets = random_jets(self.rng, 1)
        hole = int(self.rng.integers(0, min(len(frame.jets), JETS - 1)))
        frame.holes = (hole,)
        if len(frame.jets) == JETS:
            frame.jets = frame.jets[:JETS - 1]

    def wrong_count(self, p, b, delta=None):
        frame = self.frames[(p, b)]
        delta = int(self.rng.integers(1, 8)) if delta is None else delta
        frame.jet_count = (len(frame.jets) + delta) % 8

    def wrong_bc(self, p, b, value):
        self.frames[(p, b)].bc = value & 0xFFF

    def upstream_empty(self, p, b):
        frame = self.frames[(p, b)]
        frame.empty = 1
        frame.jets = []

    def shift(self, p, b, cycles):
        self.frames[(p, b)].shift = cycles

    # -------------------------------------------------------------------------
    # Pins
    # -------------------------------------------------------------------------
    def last_frame_cycle(self):
        ends = [self.header_cycle(p, b) + frame.length for (p, b), frame in self.frames.items() if frame]
        return max(ends) if ends else self.lock_cycle

    def render(self):
        """Per-cycle pins: rst_n, in_valid, in_data and orbit_marker."""
        timed_end = max([cycle + access_cycles(ops) for cycle, ops in self.timed], default=0)
        self.end_cycle = max(self.last_frame_cycle(), timed_end, self.start(self.crossings - 1)) + \
            self.latency() + TAIL
        count = self.end_cycle
        valid = np.zeros((count, self.num_inputs), np.uint8)
        data = np.zeros((count, self.num_inputs), np.uint64)
        owner = {}
        for (p, b), frame in sorted(self.frames.items(), key=lambda item: (item[0][1], item[0][0])):
            if frame is None:
                continue
            first = self.header_cycle(p, b)
            beats = frame.beats()
            if first < self.release_cycle + SYNC_CYCLES + 1:
                raise ValueError(f"{self.name}: frame {b} of input {p} starts in cycle {first}, inside reset")
            for index in range(-1, len(beats) + 1):
                cycle = first + index
                if (p, cycle) in owner and owner[(p, cycle)] != b:
                    raise ValueError(f"{self.name}: frames {owner[(p, cycle)]} and {b} of input {p} "
                                     f"meet in cycle {cycle}")
            for index, beat in enumerate(beats):
                valid[first + index, p] = 1
                data[first + index, p] = np.uint64(beat)
                owner[(p, first + index)] = b
        marker = np.zeros(count, np.uint8)
        for cycle in self.markers():
            if 0 <= cycle < count:
                marker[cycle] = 1
        rst_n = np.ones(count, np.uint8)
        rst_n[RESET_START:RESET_START + RESET_CYCLES] = 0
        for first, length in self.resets:
            rst_n[first:first + length] = 0
        self.pins = {"rst_n": rst_n, "in_valid": valid, "in_data": data, "orbit_marker": marker}
        self.final = [read(offset, label="read-back") for offset in register_offsets(self.num_inputs)]
        return self.pins
