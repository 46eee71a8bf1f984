# =============================================================================
# stimulus.py : input frames, trees and register plan of a run
# =============================================================================
import math

import numpy as np

# -----------------------------------------------------------------------------
# Frame and timing constants
# -----------------------------------------------------------------------------
CROSSING = 14
FRAME_BEATS = 7
JETS = 6
RINGS = 14
SECTORS = 18
ET_MAX = 8191
BC_MOD = 4096
WINDOW_EARLY = 50
WINDOW_LATE = 2
SKEW_MAX = 48
ALIGN_DELAY_MAX = 255
ETA_OFFSET_MAX = 114
RESET_START = 0
RESET_CYCLES = 4
SYNC_CYCLES = 2

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ID = 0x0000
VERSION = 0x0004
SIZE = 0x0008
CONTROL = 0x0010
ALIGN_DELAY = 0x0014
STATUS = 0x0018
TREE_COUNT = 0x001C
INPUT_MASK = 0x0020
HT_THRESHOLD = 0x0024
MASS_SHIFT = 0x0028
ENABLE = 0x002C
BIAS = 0x0030
THRESHOLD = 0x0040
ETA_OFFSET = 0x0060
FRAMING_STICKY = 0x0080
ALIGN_STICKY = 0x0084
UPSTREAM_STICKY = 0x0088
CROSSING_COUNT = 0x00A0
EMPTY_COUNT = 0x00A4
ORBIT_ERROR_COUNT = 0x00A8
DECISION_COUNT = 0x00B0
FRAMING_COUNT = 0x0100
ALIGN_COUNT = 0x0120
UPSTREAM_COUNT = 0x0140
TREE = 0x4000

BLOCK_ID = 0x504A4254
BLOCK_VERSION = 0x00010002

RESYNC = 0x1
COUNTER_CLEAR = 0x2
APPLY_HOLD = 0x4

DECISIONS = 4
ROWS = 14
NODES = 15
LEAVES = 16
LEAF_WORD = 16
FEATURES = 32
BIAS_BITS = 22
SCORE_BITS = 24


def tree_address(tree, word=0):
    return TREE + 0x800 * (tree // ROWS) + 0x80 * (tree % ROWS) + 4 * word


def register_offsets(num_inputs):
    """Every mapped register below the tree table."""
    offsets = [ID, VERSION, SIZE, CONTROL, ALIGN_DELAY, STATUS, TREE_COUNT, INPUT_MASK, HT_THRESHOLD,
               MASS_SHIFT, ENABLE, BIAS]
    offsets += [THRESHOLD + 4 * k for k in range(DECISIONS)]
    offsets += [ETA_OFFSET + 4 * p for p in range(num_inputs)]
    offsets += [FRAMING_STICKY, ALIGN_STICKY, UPSTREAM_STICKY, CROSSING_COUNT, EMPTY_COUNT,
                ORBIT_ERROR_COUNT]
    offsets += [DECISION_COUNT + 4 * k for k in range(DECISIONS)]
    offsets += [base + 4 * p for base in (FRAMING_COUNT, ALIGN_COUNT, UPSTREAM_COUNT)
                for p in range(num_inputs)]
    return offsets


def latency(num_inputs, num_engines):
    """Pin latency at the minimum alignment delay, from the specified table."""
    if num_engines == 1:
        figure = 39
    elif num_engines <= 3:
        figure = 40
    elif num_engines <= 7:
        figure = 41
    else:
        figure = 42
    return figure + (2 if num_inputs > 4 else 0)


# -----------------------------------------------------------------------------
# Beats
# -----------------------------------------------------------------------------
class Jet:
    __slots__ = ("eta", "phi", "et", "veto", "score")

    def __init__(self, eta, phi, et, veto=0, score=0):
        self.eta = eta
        self.phi = phi
        self.et = et
        self.veto = veto
        self.score = score

    def word(self):
        return (1 | (self.eta << 1) | (self.phi << 5) | (self.et << 10) | (self.veto << 23)
                | (self.score << 24))

    def __repr__(self):
        return f"Jet(eta={self.eta}, phi={self.phi}, et={self.et}, veto={self.veto}, score={self.score})"


def header_word(bc, jet_count, empty=0, junk=0):
    return (bc & 0xFFF) | (empty << 12) | ((jet_count & 0x7) << 52) | junk


# Header bits [51:13] and [63:55] and jet bits [63:32] are ignored by the block
HEADER_JUNK_MASK = ((1 << 52) - 1) & ~((1 << 13) - 1) | (((1 << 64) - 1) & ~((1 << 55) - 1))
JET_JUNK_MASK = ((1 << 64) - 1) & ~((1 << 32) - 1)


class Frame:
    """One frame of one input, with the faults applied to it."""

    def __init__(self, bc, jets):
        self.bc = bc
        self.jets = list(jets)
        self.empty = 0
        self.jet_count = None
        self.holes = ()
        self.length = FRAME_BEATS
        self.shift = 0
        self.header_junk = 0
        self.jet_junk = [0] * JETS
        self.extra_beats = []

    def beats(self):
        words = [0] * JETS
        slot = 0
        for jet in self.jets:
            while slot in self.holes:
                slot += 1
            words[slot] = jet.word()
            slot += 1
        words = [word | junk for word, junk in zip(words, self.jet_junk)]
        count = len(self.jets) if self.jet_count is None else self.jet_count
        beats = [header_word(self.bc, count, self.empty, self.header_junk)] + words + self.extra_beats
        return beats[:self.length]


# -----------------------------------------------------------------------------
# Random jets
# -----------------------------------------------------------------------------
def random_et(rng):
    pick = rng.random()
    if pick < 0.7:
        return int(min(ET_MAX, rng.exponential(180.0)))
    if pick < 0.95:
        return int(rng.integers(0, ET_MAX + 1))
    return int(rng.choice([0, 1, ET_MAX - 1, ET_MAX]))


def random_jets(rng, count=None, sort=True):
    """Up to six jets at distinct legal positions."""
    if count is None:
        count = int(rng.integers(0, JETS + 1))
    cells = rng.choice(RINGS * SECTORS, size=count, replace=False)
    jets = [Jet(int(cell) // SECTORS, int(cell) % SECTORS, random_et(rng), int(rng.integers(0, 2)),
                int(rng.integers(0, 256))) for cell in cells]
    if sort:
        jets.sort(key=lambda jet: (-jet.et, jet.eta, jet.phi))
    return jets


# -----------------------------------------------------------------------------
# Feature estimate, used to place tree thresholds
# -----------------------------------------------------------------------------
COS = [2016, 1773, 1316, 700, 0, -700, -1316, -1773, -2016, -2016, -1773, -1316, -700, 0, 700, 1316,
       1773, 2016]
SIN = [355, 1023, 1568, 1924, 2047, 1924, 1568, 1023, 355, -355, -1024, -1568, -1924, -2047, -1924,
       -1568, -1024, -355]
MASS_TABLE = [[min(65535, math.floor(128 * (math.cosh(0.35 * d) - math.cos(math.radians(20 * q))) + 0.5))
               for q in range(10)] for d in range(32)]
PAIRS = ((0, 1), (0, 2), (1, 2))
SATURATE = 65535


def estimate_features(frames, config):
    """Feature vector of one crossing from the jets sent, for stimulus only."""
    jets = []
    for p, frame in enumerate(frames):
        if frame is None or (config["mask"] >> p) & 1 or frame.empty:
            continue
        for jet in frame.jets:
            jets.append((jet.et, jet.eta + config["eta_offset"][p], jet.phi, p, jet.veto, jet.score))
    jets.sort(key=lambda jet: (-jet[0], jet[1], jet[2], jet[3]))
    top = jets[:4] + [None] * (4 - min(4, len(jets)))
    features = [0] * FEATURES
    for k, jet in enumerate(top):
        if jet:
            features[k], features[4 + k], features[8 + k] = jet[0], jet[1], jet[2]
            features[12 + k], features[16 + k] = jet[5], jet[4]
    counted = [jet for jet in jets if jet[0] >= config["ht_threshold"]]
    features[20] = min(SATURATE, sum(jet[0] for jet in counted))
    x = sum(jet[0] * COS[jet[2]] for jet in counted)
    y = sum(jet[0] * SIN[jet[2]] for jet in counted)
    xs, ys = abs((x + 1024) >> 11), abs((y + 1024) >> 11)
    features[21] = min(SATURATE, max(xs, ys) + ((3 * min(xs, ys)) >> 3))
    features[22] = len(counted)
    features[23] = sum(jet[4] for jet in counted)
    for k, (a, b) in enumerate(PAIRS):
        if top[a] and top[b]:
            deta = abs(top[a][1] - top[b][1])
            dphi = abs(top[a][2] - top[b][2])
            dphi = min(dphi, SECTORS - dphi)
            features[24 + k] = deta
            features[27 + k] = dphi
            if k < 2:
                shift = config["mass_shift"]
                product = top[a][0] * top[b][0] * MASS_TABLE[min(deta, 31)][dphi]
                rounding = (1 << (shift - 1)) if shift else 0
                features[30 + k] = min(SATURATE, (product + rounding) >> shift)
    return features


# -----------------------------------------------------------------------------
# Trees
# -----------------------------------------------------------------------------
class Tree:
    """Nodes as (feature, threshold) by word index 0 to 14, and 16 leaves."""

    def __init__(self, nodes, leaves):
        self.nodes = list(nodes)
        self.leaves = list(leaves)

    def leaf(self, features):
        node = 0
        for level in range(4):
            feature, threshold = self.nodes[(1 << level) - 1 + node]
            node = 2 * node + int(features[feature] > threshold)
        return self.leaves[node]

    def words(self, rng=None):
        """(word index, data) of every mapped word, with junk in unused bits if rng is given."""
        out = []
        for index, (feature, threshold) in enumerate(self.nodes):
            junk = int(rng.integers(0, 1 << 11)) << 21 if rng is not None else 0
            out.append((index, (threshold & 0xFFFF) | (feature << 16) | junk))
        for index, value in enumerate(self.leaves):
            junk = int(rng.integers(0, 1 << 16)) << 16 if rng is not None else 0
            out.append((LEAF_WORD + index, (value & 0xFFFF) | junk))
        return out


def random_leaf(rng):
    if rng.random() < 0.04:
        return int(rng.choice([-32768, -32767, 32767]))
    return int(rng.integers(-1500, 1501))


def random_tree(rng, samples):
    """Thresholds from the sampled spread of each chosen feature, so both branches are taken."""
    depth = 4 if rng.random() < 0.85 else int(rng.integers(1, 4))
    nodes = []
    for level in range(4):
        for _ in range(1 << level):
            feature = int(rng.integers(0, FEATURES))
            if level >= depth:
                nodes.append((feature, 0xFFFF))
                continue
            values = np.sort(samples[:, feature]) if len(samples) else np.zeros(1)
            low, high = int(values[0]), int(values[-1])
            if low == high:
                threshold = int(rng.integers(max(0, low - 1), low + 1))
            else:
                threshold = int(np.quantile(values, rng.uniform(0.15, 0.85)))
                threshold = min(max(threshold, low), high - 1)
            nodes.append((feature, threshold))
    leaves = [random_leaf(rng) for _ in range(LEAVES)]
    if depth < 4:
        # Below its depth the walk goes left, so only leaves 0, 8, ... of the cut are reached
        step = LEAVES >> depth
        leaves = [leaves[(index // step) * step] for index in range(LEAVES)]
    return Tree(nodes, leaves)


def probe_tree(feature, threshold, weight):
    """Adds weight when the feature is above the threshold, else zero."""
    nodes = [(feature, threshold)] + [(0, 0xFFFF)] * (NODES - 1)
    return Tree(nodes, [0] * 8 + [weight] * 8)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# -----------------------------------------------------------------------------
# Register accesses
# -----------------------------------------------------------------------------
class ApbOp:
    """One planned access. A cycle of None issues it as soon as the bus is free."""

    def __init__(self, write, addr, data=0, strb=0xF, cycle=None, label=""):
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.cycle = cycle
        self.label = label
        self.result = None
        self.access = None

    def __repr__(self):
        kind = "write" if self.write else "read"
        return f"{kind} {self.addr:#06x} {self.data:#x} ({self.label})"


def write(addr, data, strb=0xF, cycle=None, label=""):
    return ApbOp(True, addr, data, strb, cycle, label)


def read(addr, cycle=None, label=""):
    return ApbOp(False, addr, cycle=cycle, label=label)
