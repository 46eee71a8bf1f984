# =============================================================================
# test_onnx.py : tagger accumulators against the ONNX runtime
# =============================================================================
import numpy as np
import pytest

from pjt_model.onnx_check import cross_check

SHIFTS = [(0, 0, 0), (6, 7, 5), (9, 11, 4), (31, 1, 12)]


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_layers_bit_exact(seed):
    rng = np.random.default_rng(seed)
    patch = rng.integers(0, 256, (3000, 2, 5, 5))
    weights = rng.integers(-128, 128, 220)
    biases = rng.integers(-(1 << 15), 1 << 15, 9)
    result = cross_check(patch, weights, biases, SHIFTS[seed - 1])
    assert result["conv"] and result["dense"] and result["output"]


def test_extreme_weights_bit_exact():
    patch = np.full((4, 2, 5, 5), 255)
    weights = np.tile([-128, 127], 110)
    result = cross_check(patch, weights, [0] * 9, (0, 0, 0))
    assert result["conv"] and result["dense"] and result["output"]


def test_direct_u8s8_bit_exact():
    # Plain uint8 activations into the runtime, without nibble planes.
    rng = np.random.default_rng(5)
    patch = rng.integers(0, 256, (3000, 2, 5, 5))
    weights = rng.integers(-128, 128, 220)
    biases = rng.integers(-(1 << 15), 1 << 15, 9)
    result = cross_check(patch, weights, biases, (6, 7, 5), split=False)
    assert result["conv"]
    assert result["dense"] and result["output"]
