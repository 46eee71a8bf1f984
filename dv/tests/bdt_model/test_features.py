# =============================================================================
# test_features.py : merge, jet sums and features on hand-worked crossings
# =============================================================================
import numpy as np

from pjt_bdt_model import MASS, feature_vectors, mht, pack_jet, pair_mass, phi_distance, unpack_jets


def features(inputs, offsets=None, threshold=0, shift=0):
    """inputs is a list per input of (eta, phi, et, veto, score) jets."""
    count = len(inputs)
    words = np.zeros((1, count, 6), dtype=np.int64)
    for p, jets in enumerate(inputs):
        for k, jet in enumerate(jets):
            words[0, p, k] = pack_jet(*jet)
    offsets = np.zeros((1, count), dtype=np.int64) if offsets is None else np.array([offsets])
    return feature_vectors(unpack_jets(words), offsets, [threshold], [shift])[0]


def test_single_jet():
    f = features([[(3, 4, 100, 1, 9)], []], offsets=[10, 0])
    assert f[0] == 100 and f[4] == 13 and f[8] == 4 and f[12] == 9 and f[16] == 1
    assert (f[1:4] == 0).all() and (f[5:8] == 0).all() and (f[13:16] == 0).all()
    assert f[20] == 100
    # X = 0, Y = 204,700 gives Y' = 100
    assert f[21] == 100
    assert f[22] == 1 and f[23] == 1
    assert (f[24:32] == 0).all()


def test_pair_and_wrap():
    f = features([[(2, 0, 200, 0, 0)], [(5, 17, 100, 0, 0)]], shift=5)
    assert list(f[0:2]) == [200, 100]
    assert f[20] == 300
    # X = 604,800, Y = 35,500: X' = 295, Y' = 17, MHT = 295 + (51 >> 3)
    assert f[21] == 301
    assert f[24] == 3 and f[27] == 1
    # 200 x 100 x M[3][1] = 1,700,000, rounded shift by 5
    assert f[30] == 53125
    assert f[25] == f[26] == f[28] == f[29] == f[31] == 0


def test_mass_saturates_without_shift():
    f = features([[(2, 0, 200, 0, 0)], [(5, 17, 100, 0, 0)]], shift=0)
    assert f[30] == 65535


def test_sums_saturate():
    inputs = [[(k, 4, 8191, 1, 255) for k in range(6)] for _ in range(8)]
    f = features(inputs)
    assert f[20] == 65535
    assert f[21] == 65535
    assert f[22] == 48 and f[23] == 48
    assert list(f[0:4]) == [8191] * 4
    # Equal ET: lower eta first, then lower input
    assert list(f[4:8]) == [0, 0, 0, 0]
    assert f[30] == 0 and f[31] == 0


def test_ht_threshold_counts_but_keeps_jets():
    f = features([[(1, 1, 99, 1, 0), (2, 2, 100, 0, 0)], []], threshold=100)
    assert f[20] == 100 and f[22] == 1 and f[23] == 0
    assert list(f[0:2]) == [100, 99]


def test_tie_order():
    # Same ET, eta and phi on two inputs: the lower input first
    f = features([[(3, 2, 50, 0, 1)], [(3, 2, 50, 0, 2)]])
    assert list(f[12:14]) == [1, 2]
    # Same ET: lower global eta first, then lower phi
    f = features([[(3, 2, 50, 0, 1), (3, 1, 50, 0, 3)], [(2, 9, 50, 0, 2)]])
    assert list(f[12:15]) == [2, 3, 1]
    # Offsets move input 1 above input 0 in eta
    f = features([[(3, 2, 50, 0, 1)], [(0, 2, 50, 0, 2)]], offsets=[0, 14])
    assert list(f[4:6]) == [3, 14] and list(f[12:14]) == [1, 2]


def test_order_within_frame_does_not_matter():
    jets = [(1, 1, 10, 0, 1), (2, 2, 30, 0, 2), (3, 3, 20, 0, 3), (4, 4, 50, 0, 4), (5, 5, 40, 0, 5)]
    a = features([jets, []])
    b = features([jets[::-1], []])
    assert np.array_equal(a, b)
    assert list(a[0:4]) == [50, 40, 30, 20]


def test_absent_pairs_are_zero():
    f = features([[(0, 0, 2, 0, 0), (13, 9, 1, 0, 0)], []])
    assert f[24] == 13 and f[27] == 9
    assert (f[[25, 26, 28, 29, 31]] == 0).all()
    assert f[30] == 2 * MASS[13, 9] == 12370


def test_mht_rounding():
    assert list(mht(np.array([1023, 1024, -1024, -1025]), np.zeros(4, dtype=np.int64))) == [0, 1, 0, 1]
    assert mht(np.array([80 * 2048]), np.array([-40 * 2048]))[0] == 80 + (120 >> 3)


def test_phi_distance_and_mass_rounding():
    assert list(phi_distance(np.array([0, 0, 3, 17]), np.array([17, 9, 12, 8]))) == [1, 9, 9, 9]
    assert pair_mass(np.array([3]), np.array([1]), np.array([1]), np.array([0]), np.array([1]))[0] == (24 + 1) >> 1
    assert pair_mass(np.array([3]), np.array([1]), np.array([40]), np.array([0]), np.array([31]))[0] == 0
