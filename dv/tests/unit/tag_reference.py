# =============================================================================
# tag_reference.py : tagger patch and network reference in NumPy
# =============================================================================
"""Independent model of the tagger patch and network of the specification."""

import numpy as np

CONV_CHANNELS = 4
PATCH_CHANNELS = 2
KERNEL = 3
PATCH = 5
DENSE_OUTPUTS = 4
CONV_OUTPUTS = CONV_CHANNELS * KERNEL * KERNEL
CONV_WEIGHTS = CONV_CHANNELS * KERNEL * KERNEL * PATCH_CHANNELS
DENSE_WEIGHTS = DENSE_OUTPUTS * CONV_OUTPUTS
WEIGHTS = CONV_WEIGHTS + DENSE_WEIGHTS + DENSE_OUTPUTS
ACCUMULATOR_LIMIT = 1 << 23


def requantize(value, shift):
    """q(v, s) with ReLU, rounding and saturation, exact for any integer."""
    value = np.asarray(value, dtype=object)
    if shift == 0:
        shifted = value
    else:
        shifted = (value + (1 << (shift - 1))) >> shift
    return np.asarray(np.clip(shifted, 0, 255), dtype=np.int64)


def extract_patch(region_map, eta, phi):
    """P[c][r][p] from a (2, rings, sectors) map of the subtracted channels."""
    channels, rings, sectors = region_map.shape
    patch = np.zeros((channels, PATCH, PATCH), dtype=np.int64)
    for r in range(PATCH):
        ring = eta + r - PATCH // 2
        if ring < 0 or ring >= rings:
            continue
        for p in range(PATCH):
            sector = (phi + p - PATCH // 2) % sectors
            patch[:, r, p] = region_map[:, ring, sector]
    return patch


def split_weights(weights):
    """Wc[o][ky][kx][c], Wd[j][i] and Wo[j] from the 220 signed bytes."""
    weights = np.asarray(weights, dtype=np.int64)
    conv = weights[:CONV_WEIGHTS].reshape(CONV_CHANNELS, KERNEL, KERNEL, PATCH_CHANNELS)
    dense = weights[CONV_WEIGHTS:CONV_WEIGHTS + DENSE_WEIGHTS].reshape(DENSE_OUTPUTS, CONV_OUTPUTS)
    output = weights[CONV_WEIGHTS + DENSE_WEIGHTS:]
    return conv, dense, output


def network(patch, weights, biases, shifts):
    """Score of one patch.

    biases holds Bc[0..3], Bd[0..3] and Bo; shifts holds the convolution,
    dense and output shifts. Returns the score and the largest magnitude of
    any layer sum, so that callers can check the 24-bit bound.
    """
    conv_w, dense_w, output_w = split_weights(weights)
    biases = np.asarray(biases, dtype=np.int64)
    patch = np.asarray(patch, dtype=np.int64)
    shift_conv, shift_dense, shift_output = shifts

    conv_sum = np.zeros((CONV_CHANNELS, KERNEL, KERNEL), dtype=np.int64)
    for o in range(CONV_CHANNELS):
        for y in range(KERNEL):
            for x in range(KERNEL):
                window = patch[:, y:y + KERNEL, x:x + KERNEL]
                conv_sum[o, y, x] = biases[o] + np.sum(
                    conv_w[o].transpose(2, 0, 1) * window)
    conv_act = requantize(conv_sum, shift_conv)

    flat = conv_act.reshape(CONV_OUTPUTS)
    dense_sum = biases[4:8] + dense_w @ flat
    dense_act = requantize(dense_sum, shift_dense)

    output_sum = int(biases[8] + output_w @ dense_act)
    score = int(requantize(output_sum, shift_output))

    largest = max(int(np.max(np.abs(conv_sum))), int(np.max(np.abs(dense_sum))),
                  abs(output_sum))
    return score, largest


def score_jets(region_map, jets, weights, biases, shifts):
    """Scores of jets 0 to 3 given as (valid, eta, phi) tuples."""
    scores = []
    for valid, eta, phi in jets[:4]:
        if not valid:
            scores.append(0)
            continue
        score, largest = network(extract_patch(region_map, eta, phi), weights, biases, shifts)
        assert largest < ACCUMULATOR_LIMIT
        scores.append(score)
    return scores
