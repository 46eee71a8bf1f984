# =============================================================================
# network.py : integer tagger network and requantization
# =============================================================================
import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

CONV_WEIGHTS = 72
DENSE_WEIGHTS = 144
WEIGHTS = 220
BIASES = 9


def requantize(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    return np.clip(value, 0, 255)


def signed(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


def unpack_weights(weights):
    """Flat register order to Wc[o][ky][kx][c], Wd[j][i] and Wo[j]."""
    weights = signed(np.asarray(weights).reshape(WEIGHTS), 8)
    conv = weights[:CONV_WEIGHTS].reshape(4, 3, 3, 2)
    dense = weights[CONV_WEIGHTS:CONV_WEIGHTS + DENSE_WEIGHTS].reshape(4, 36)
    output = weights[CONV_WEIGHTS + DENSE_WEIGHTS:]
    return conv, dense, output


def conv_accumulators(patch, weights):
    """Convolution sums without bias, (..., 4, 3, 3) from patches (..., 2, 5, 5)."""
    conv, _, _ = unpack_weights(weights)
    patch = np.asarray(patch, dtype=np.int64)
    windows = sliding_window_view(patch, (3, 3), axis=(-2, -1))
    return np.einsum("...cyxab,oabc->...oyx", windows, conv)


def dense_accumulators(activation, weights):
    """Dense sums without bias, (..., 4) from a1 (..., 4, 3, 3)."""
    _, dense, _ = unpack_weights(weights)
    flat = np.asarray(activation, dtype=np.int64)
    flat = flat.reshape(flat.shape[:-3] + (36,))
    return flat @ dense.T


def output_accumulator(activation, weights):
    _, _, output = unpack_weights(weights)
    return np.asarray(activation, dtype=np.int64) @ output


def network_layers(patch, weights, biases, shifts):
    """Every layer of the network, for cross-checks and debugging."""
    biases = signed(np.asarray(biases).reshape(BIASES), 16)
    shift_conv, shift_dense, shift_output = (int(s) for s in shifts)
    conv = conv_accumulators(patch, weights)
    a1 = requantize(conv + biases[0:4, None, None], shift_conv)
    dense = dense_accumulators(a1, weights)
    a2 = requantize(dense + biases[4:8], shift_dense)
    output = output_accumulator(a2, weights)
    score = requantize(output + biases[8], shift_output)
    return {"conv": conv, "a1": a1, "dense": dense, "a2": a2, "output": output, "score": score}


def network_score(patch, weights, biases, shifts):
    """Score of one patch (2, 5, 5) or a batch (..., 2, 5, 5).

    weights: 220 signed bytes in register order, biases: 9 signed 16-bit
    values (Bc, Bd, Bo), shifts: (conv, dense, output).
    """
    score = network_layers(patch, weights, biases, shifts)["score"]
    return int(score) if np.ndim(score) == 0 else score


score = network_score
