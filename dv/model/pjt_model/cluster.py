# =============================================================================
# cluster.py : pileup, window sums, seeds, veto and sort
# =============================================================================
import numpy as np

RINGS = 14
SECTORS = 18
JETS = 6


def reciprocal(n):
    if n == 0:
        return 0
    return (2 * 4096 + n) // (2 * n)


RECIPROCAL = np.array([reciprocal(n) for n in range(SECTORS + 1)], dtype=np.int64)


# -----------------------------------------------------------------------------
# Pileup
# -----------------------------------------------------------------------------
def pileup(ecal, hcal, threshold):
    """Subtract the ring mean. Arrays are (N, 14, 18), threshold is (N,)."""
    ecal = np.asarray(ecal, dtype=np.int64)
    hcal = np.asarray(hcal, dtype=np.int64)
    threshold = np.asarray(threshold, dtype=np.int64).reshape(-1, 1, 1)
    raw = ecal + hcal
    below = raw < threshold
    ring_sum = np.where(below, raw, 0).sum(axis=2)
    ring_count = below.sum(axis=2)
    mean = (ring_sum * RECIPROCAL[ring_count] + 2048) >> 12
    mean = mean[:, :, None]
    energy = np.maximum(0, raw - mean)
    ecal_sub = np.maximum(0, ecal - mean)
    hcal_sub = np.maximum(0, hcal - np.maximum(0, mean - ecal))
    return energy, ecal_sub, hcal_sub, mean[:, :, 0]


# -----------------------------------------------------------------------------
# Window sums
# -----------------------------------------------------------------------------
def _padded(energy, rows):
    return np.pad(energy, ((0, 0), (rows, rows), (0, 0)))


def window_sum(energy, half):
    padded = _padded(energy, half)
    rings = energy.shape[1]
    total = np.zeros_like(energy)
    for deta in range(-half, half + 1):
        band = padded[:, half + deta:half + deta + rings, :]
        for dphi in range(-half, half + 1):
            total = total + np.roll(band, -dphi, axis=2)
    return total


# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------
STRICT_NEIGHBOURS = ((-1, -1), (-1, 0), (-1, 1), (0, -1))
EQUAL_NEIGHBOURS = ((0, 1), (1, -1), (1, 0), (1, 1))


def neighbour(energy, deta, dphi):
    """Value at (eta + deta, phi + dphi), phi wrapped, zero beyond eta."""
    padded = _padded(energy, 1)
    rings = energy.shape[1]
    band = padded[:, 1 + deta:1 + deta + rings, :]
    return np.roll(band, -dphi, axis=2)


def seeds(energy, threshold):
    threshold = np.asarray(threshold, dtype=np.int64).reshape(-1, 1, 1)
    seed = energy >= threshold
    for deta, dphi in STRICT_NEIGHBOURS:
        seed &= energy > neighbour(energy, deta, dphi)
    for deta, dphi in EQUAL_NEIGHBOURS:
        seed &= energy >= neighbour(energy, deta, dphi)
    return seed


def veto(sum3, sum5, fraction):
    fraction = np.asarray(fraction, dtype=np.int64).reshape(-1, 1, 1)
    return 64 * (sum5 - sum3) > fraction * sum3


# -----------------------------------------------------------------------------
# Sort
# -----------------------------------------------------------------------------
def top_jets(seed, sum3, count=JETS):
    """Leading jets by ET, then lower eta, then lower phi."""
    number = seed.shape[0]
    cells = seed.shape[1] * seed.shape[2]
    position = np.arange(cells, dtype=np.int64)
    key = sum3.reshape(number, cells) * 1024 + (cells - 1 - position)
    key = np.where(seed.reshape(number, cells), key, -1)
    order = np.argsort(-key, axis=1, kind="stable")[:, :count]
    valid = np.take_along_axis(key, order, axis=1) >= 0
    eta = order // seed.shape[2]
    phi = order % seed.shape[2]
    return valid, eta, phi


def cluster(ecal, hcal, threshold, fraction):
    """Whole clustering of N crossings, arrays (N, 14, 18)."""
    energy, ecal_sub, hcal_sub, mean = pileup(ecal, hcal, threshold)
    sum3 = window_sum(energy, 1)
    sum5 = window_sum(energy, 2)
    seed = seeds(energy, threshold)
    vetoed = veto(sum3, sum5, fraction)
    valid, eta, phi = top_jets(seed, sum3)
    rows = np.arange(energy.shape[0])[:, None]
    return {
        "energy": energy,
        "ecal": ecal_sub,
        "hcal": hcal_sub,
        "mean": mean,
        "sum3": sum3,
        "sum5": sum5,
        "seed": seed,
        "valid": valid,
        "eta": np.where(valid, eta, 0),
        "phi": np.where(valid, phi, 0),
        "et": np.where(valid, sum3[rows, eta, phi], 0),
        "veto": valid & vetoed[rows, eta, phi],
        "count": valid.sum(axis=1),
    }


def patches(ecal_sub, hcal_sub, eta, phi):
    """Patches (N, J, 2, 5, 5) around jets (N, J), zero rows beyond eta."""
    channels = np.stack([ecal_sub, hcal_sub], axis=1)
    padded = np.pad(channels, ((0, 0), (0, 0), (2, 2), (0, 0)))
    sectors = channels.shape[3]
    offsets = np.arange(5)
    rows = eta[:, :, None] + offsets
    cols = (phi[:, :, None] - 2 + offsets) % sectors
    crossing = np.arange(channels.shape[0])[:, None, None, None, None]
    channel = np.arange(2)[None, None, :, None, None]
    return padded[crossing, channel, rows[:, :, None, :, None], cols[:, :, None, None, :]]
