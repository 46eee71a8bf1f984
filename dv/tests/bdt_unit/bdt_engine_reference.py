# =============================================================================
# bdt_engine_reference.py : tree walk and engine sums in plain Python
# =============================================================================
"""Walk of the depth-4 trees of one engine over one feature vector."""

LEVELS = 4
NODES = 15
LEAVES = 16
ROWS = 14
FEATURES = 32
ENGINE_SUM_BITS = 20


class Tree:
    """Feature index and threshold per node (level order), and 16 signed leaves."""

    def __init__(self, feature, threshold, leaf):
        self.feature = [int(x) for x in feature]
        self.threshold = [int(x) for x in threshold]
        self.leaf = [int(x) for x in leaf]

    def node(self, level, j):
        index = (1 << level) - 1 + j
        return self.feature[index], self.threshold[index]

    def evaluate(self, vector):
        j = 0
        for level in range(LEVELS):
            feature, threshold = self.node(level, j)
            j = 2 * j + (1 if vector[feature] > threshold else 0)
        return self.leaf[j]


def engine_sum(trees, engine, tree_count, vector):
    """Sum over the 14 rows of an engine; row r adds zero when 14 e + r >= tree_count."""
    total = 0
    for row in range(ROWS):
        if ROWS * engine + row < tree_count:
            total += trees[row].evaluate(vector)
    return total


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value
