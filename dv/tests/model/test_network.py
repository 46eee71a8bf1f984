# =============================================================================
# test_network.py : requantization and tagger network by hand
# =============================================================================
import numpy as np

from pjt_model import network_layers, network_score, requantize


def test_requantize_shift_zero():
    assert requantize([-5, 0, 17, 255, 256, 100000], 0).tolist() == [0, 0, 17, 255, 255, 255]


def test_requantize_rounding():
    assert requantize([4, 5, 6, -1, -2, -3], 1).tolist() == [2, 3, 3, 0, 0, 0]
    assert requantize([2, 5, 6, 9, 10], 2).tolist() == [1, 1, 2, 2, 3]
    assert requantize([510, 511], 1).tolist() == [255, 255]
    assert requantize([509], 1).tolist() == [255]
    assert requantize([(1 << 23) - 1, -(1 << 23)], 31).tolist() == [0, 0]
    assert requantize([1 << 30], 31).tolist() == [1]


def test_uniform_network():
    patch = np.ones((2, 5, 5), dtype=np.int64)
    weights = np.ones(220, dtype=np.int64)
    biases = [0, 0, 0, 0, 0, 0, 0, 0, -400]
    layers = network_layers(patch, weights, biases, (0, 2, 1))
    # conv 18, dense (648 + 2) >> 2 = 162, output 648 - 400 = 248, (248 + 1) >> 1 = 124
    assert layers["a1"].tolist() == [[[18] * 3] * 3] * 4
    assert layers["a2"].tolist() == [162] * 4
    assert network_score(patch, weights, biases, (0, 2, 1)) == 124


def test_weight_order():
    rng = np.random.default_rng(3)
    patch = rng.integers(0, 256, (2, 5, 5))
    for o, ky, kx, c in [(0, 0, 0, 0), (3, 2, 1, 1), (2, 1, 2, 0)]:
        weights = np.zeros(220, dtype=np.int64)
        weights[((o * 3 + ky) * 3 + kx) * 2 + c] = -3
        conv = network_layers(patch, weights, [0] * 9, (0, 0, 0))["conv"]
        expected = np.zeros((4, 3, 3), dtype=np.int64)
        expected[o] = -3 * patch[c, ky:ky + 3, kx:kx + 3]
        assert np.array_equal(conv, expected)

    activation_patch = np.zeros((2, 5, 5), dtype=np.int64)
    activation_patch[1, 3, 4] = 7
    weights = np.zeros(220, dtype=np.int64)
    weights[((2 * 3 + 1) * 3 + 2) * 2 + 1] = 1
    # only a1[2][2][2] is 7, flat index 2 x 9 + 2 x 3 + 2 = 26
    weights[72 + 3 * 36 + 26] = 5
    weights[216 + 3] = -2
    biases = [0, 0, 0, 0, 0, 0, 0, 0, 100]
    layers = network_layers(activation_patch, weights, biases, (0, 0, 0))
    assert layers["dense"].tolist() == [0, 0, 0, 35]
    assert layers["output"] == -70
    assert layers["score"] == 30


def test_bias_sign_and_batch():
    rng = np.random.default_rng(4)
    patches = rng.integers(0, 256, (6, 2, 5, 5))
    weights = rng.integers(-128, 128, 220)
    biases = np.array([0xFFFF, 1, 0x8000, 0x7FFF, 3, 4, 5, 6, 0xFFF0])
    shifts = (7, 6, 3)
    batch = network_score(patches, weights, biases, shifts)
    single = [network_score(p, weights, biases - np.where(biases >= 0x8000, 0x10000, 0), shifts) for p in patches]
    assert batch.tolist() == single
