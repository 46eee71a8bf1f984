# =============================================================================
# trees.py : tree table, walk, score and decision bits
# =============================================================================
import numpy as np

LEVELS = 4
NODES = 15
LEAVES = 16
ROWS = 14
TREE_WORDS = 32
LEAF_WORD = 16
THRESHOLD_MASK = 0xFFFF
FEATURE_INDEX_MASK = 0x1F
NODE_MASK = (FEATURE_INDEX_MASK << 16) | THRESHOLD_MASK
LEAF_MASK = 0xFFFF
SCORE_BITS = 24
DECISIONS = 4


def signed(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


def node_word(feature, threshold):
    return (int(feature) & FEATURE_INDEX_MASK) << 16 | (int(threshold) & THRESHOLD_MASK)


def node_index(level, j):
    return (1 << level) - 1 + j


class Ensemble:
    """Nodes and leaves of the 14 x E trees, tree t at row t mod 14 of engine t div 14."""

    def __init__(self, engines):
        self.engines = engines
        trees = ROWS * engines
        self.feature = np.zeros((trees, NODES), dtype=np.int64)
        self.threshold = np.zeros((trees, NODES), dtype=np.int64)
        self.leaf = np.zeros((trees, LEAVES), dtype=np.int64)
        self.written = np.zeros((trees, TREE_WORDS), dtype=bool)

    @property
    def trees(self):
        return self.feature.shape[0]

    def copy(self):
        other = Ensemble(self.engines)
        for name in ("feature", "threshold", "leaf", "written"):
            setattr(other, name, getattr(self, name).copy())
        return other

    def write_word(self, tree, word, data):
        if word < NODES:
            self.feature[tree, word] = (data >> 16) & FEATURE_INDEX_MASK
            self.threshold[tree, word] = data & THRESHOLD_MASK
        else:
            self.leaf[tree, word - LEAF_WORD] = signed(data & LEAF_MASK, 16)
        self.written[tree, word] = True

    def read_word(self, tree, word):
        """Word as the register port returns it, None if never written."""
        if not self.written[tree, word]:
            return None
        if word < NODES:
            return int(self.feature[tree, word]) << 16 | int(self.threshold[tree, word])
        return int(self.leaf[tree, word - LEAF_WORD]) & LEAF_MASK

    def set_tree(self, tree, feature, threshold, leaf):
        self.feature[tree] = np.asarray(feature, dtype=np.int64) & FEATURE_INDEX_MASK
        self.threshold[tree] = np.asarray(threshold, dtype=np.int64) & THRESHOLD_MASK
        self.leaf[tree] = signed(leaf, 16)
        self.written[tree, :NODES] = True
        self.written[tree, LEAF_WORD:] = True


def walk(features, feature_index, threshold, leaf):
    """Leaf values reached by every tree on every vector, shape (N, T).

    features is (N, 32); feature_index and threshold are (T, 15); leaf is
    (T, 16). Bit 1 is taken when the feature is above the threshold.
    """
    features = np.asarray(features, dtype=np.int64)
    count = features.shape[0]
    trees = feature_index.shape[0]
    tree = np.arange(trees)[None, :]
    path = np.zeros((count, trees), dtype=np.int64)
    for level in range(LEVELS):
        node = (1 << level) - 1 + path
        selected = feature_index[tree, node]
        value = np.take_along_axis(features, selected, axis=1)
        path = 2 * path + (value > threshold[tree, node])
    return leaf[tree, path]


def tree_sums(leaves, tree_count):
    """Sum of the leaves of trees below tree_count, per vector."""
    leaves = np.asarray(leaves, dtype=np.int64)
    used = np.arange(leaves.shape[1])[None, :] < np.asarray(tree_count, dtype=np.int64).reshape(-1, 1)
    return np.where(used, leaves, 0).sum(axis=1)


def engine_sums(leaves, tree_count, engine):
    """Sum of the 14 rows of one engine, rows at or past tree_count adding zero."""
    rows = slice(ROWS * engine, ROWS * (engine + 1))
    leaves = np.asarray(leaves, dtype=np.int64)
    used = np.arange(ROWS * engine, ROWS * (engine + 1))[None, :] < np.asarray(tree_count).reshape(-1, 1)
    return np.where(used, leaves[:, rows], 0).sum(axis=1)


def decisions(score, thresholds):
    """Decision bits 0 to 3 as an integer per score, score >= THRESHOLD[k] signed."""
    score = np.asarray(score, dtype=np.int64)[:, None]
    thresholds = signed(thresholds, SCORE_BITS)
    bits = (score >= thresholds).astype(np.int64)
    return (bits << np.arange(DECISIONS)[None, :]).sum(axis=1)
