# =============================================================================
# test_trees.py : tree walk, score and decision bits
# =============================================================================
import numpy as np

from pjt_bdt_model import decisions, engine_sums, tree_sums, walk


def one_tree(feature, threshold, leaf):
    return (np.array([feature], dtype=np.int64), np.array([threshold], dtype=np.int64),
            np.array([leaf], dtype=np.int64))


def test_walk_takes_left_at_equality():
    # Every node compares feature 0 with 10; leaf l holds l
    tree = one_tree([0] * 15, [10] * 15, list(range(16)))
    vectors = np.zeros((3, 32), dtype=np.int64)
    vectors[:, 0] = [10, 11, 9]
    assert list(walk(vectors, *tree)[:, 0]) == [0, 15, 0]


def test_walk_follows_path():
    # Level L node j tests feature L; path bits 1, 0, 1, 1 reach leaf 11
    feature = [0, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 3, 3, 3, 3]
    threshold = [100] * 15
    tree = one_tree(feature, threshold, [-16 + l for l in range(16)])
    vector = np.zeros((1, 32), dtype=np.int64)
    vector[0, :4] = [101, 100, 200, 65535]
    assert walk(vector, *tree)[0, 0] == -16 + 11


def test_shallow_tree_with_full_thresholds():
    tree = one_tree([5, 0, 0, 0, 0, 0, 0] + [0] * 8, [7] + [0xFFFF] * 14,
                    [-3] * 8 + [4] * 8)
    vectors = np.zeros((2, 32), dtype=np.int64)
    vectors[:, 5] = [7, 8]
    vectors[:, 0] = 65535
    assert list(walk(vectors, *tree)[:, 0]) == [-3, 4]


def test_tree_count_and_engine_sums():
    leaves = np.arange(1, 57, dtype=np.int64)[None, :].repeat(2, axis=0)
    assert list(tree_sums(leaves, [0, 15])) == [0, sum(range(1, 16))]
    assert list(engine_sums(leaves, [56, 15], 1)) == [sum(range(15, 29)), 15]
    assert list(engine_sums(leaves, [56, 14], 1)) == [sum(range(15, 29)), 0]


def test_decision_bits_signed():
    thresholds = np.array([[0, 0xFFFFFF, 0x800000, 0x7FFFFF]] * 4, dtype=np.int64)
    scores = np.array([0, -1, -(1 << 23), (1 << 23) - 1])
    assert list(decisions(scores, thresholds)) == [0b0111, 0b0110, 0b0100, 0b1111]
