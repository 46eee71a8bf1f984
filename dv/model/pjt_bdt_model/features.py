# =============================================================================
# features.py : global merge, jet sums and the feature vector
# =============================================================================
import numpy as np

from .tables import COS, FEATURE_MAX, MASS, MASS_ETA_ROWS, MASS_PHI_COLS, SECTORS, SIN

JETS = 6
TOP_JETS = 4
FEATURES = 32
ETA_MASK = 0x7F
MHT_SHIFT = 11
PAIRS = ((0, 1), (0, 2), (1, 2))
MASS_PAIRS = 2
FIELDS = ("valid", "eta", "phi", "et", "veto", "score")

F_ET = 0
F_ETA = 4
F_PHI = 8
F_SCORE = 12
F_VETO = 16
F_HT = 20
F_MHT = 21
F_NJET = 22
F_NVETO = 23
F_DETA = 24
F_DPHI = 27
F_MASS = 30


def unpack_jets(words):
    """Fields of bits [31:0] of jet beats, any shape of integers."""
    words = np.asarray(words, dtype=np.int64)
    return {
        "valid": words & 1,
        "eta": (words >> 1) & 0xF,
        "phi": (words >> 5) & 0x1F,
        "et": (words >> 10) & 0x1FFF,
        "veto": (words >> 23) & 1,
        "score": (words >> 24) & 0xFF,
    }


def pack_jet(eta, phi, et, veto=0, score=0, valid=1):
    return (valid & 1) | (eta & 0xF) << 1 | (phi & 0x1F) << 5 | (et & 0x1FFF) << 10 | (veto & 1) << 23 | (score & 0xFF) << 24


def saturate(value):
    return np.minimum(value, FEATURE_MAX)


# -----------------------------------------------------------------------------
# Global merge
# -----------------------------------------------------------------------------
def global_top(jets, eta_offset):
    """Jets 1 to 4 of every crossing.

    jets holds the fields of unpack_jets with shape (N, P, 6), absent jets
    already zeroed; eta_offset has shape (N, P). Returns a dict of (N, 4)
    arrays with "present" and the jet fields in global coordinates.
    """
    valid = jets["valid"].astype(bool)
    count, inputs, beats = valid.shape
    global_eta = (jets["eta"] + np.asarray(eta_offset, dtype=np.int64)[:, :, None]) & ETA_MASK
    source = np.broadcast_to(np.arange(inputs)[None, :, None], valid.shape)
    beat = np.broadcast_to(np.arange(beats)[None, None, :], valid.shape)

    def flat(array):
        return np.asarray(array).reshape(count, inputs * beats)

    # ET first, then lower eta, phi and input; beat order only splits jets outside the format
    order = np.lexsort(
        (flat(beat), flat(source), flat(jets["phi"]), flat(global_eta), -flat(jets["et"]), ~flat(valid)),
        axis=-1,
    )[:, :TOP_JETS]

    def pick(array):
        return np.take_along_axis(flat(array), order, axis=-1)

    present = pick(valid)
    top = {"present": present}
    for name, array in (("et", jets["et"]), ("eta", global_eta), ("phi", jets["phi"]),
                        ("veto", jets["veto"]), ("score", jets["score"]), ("source", source)):
        top[name] = np.where(present, pick(array), 0)
    return top


# -----------------------------------------------------------------------------
# Jet sums
# -----------------------------------------------------------------------------
def jet_sums(jets, ht_threshold):
    """HT, NJET, NVETO and the MHT components X and Y over the counted jets."""
    threshold = np.asarray(ht_threshold, dtype=np.int64)[:, None, None]
    counted = jets["valid"].astype(bool) & (jets["et"] >= threshold)
    et = np.where(counted, jets["et"], 0)
    phi = jets["phi"]
    in_range = phi < SECTORS
    sector = np.where(in_range, phi, 0)
    cos = np.where(in_range, COS[sector], 0)
    sin = np.where(in_range, SIN[sector], 0)
    return {
        "ht": et.sum(axis=(1, 2)),
        "njet": counted.sum(axis=(1, 2)),
        "nveto": (counted & (jets["veto"] != 0)).sum(axis=(1, 2)),
        "x": (et * cos).sum(axis=(1, 2)),
        "y": (et * sin).sum(axis=(1, 2)),
    }


def mht(x, y):
    """max(|X'|, |Y'|) + ((3 min(|X'|, |Y'|)) >> 3), X' = (X + 1024) >> 11, saturated."""
    half = 1 << (MHT_SHIFT - 1)
    x_scaled = np.abs((np.asarray(x, dtype=np.int64) + half) >> MHT_SHIFT)
    y_scaled = np.abs((np.asarray(y, dtype=np.int64) + half) >> MHT_SHIFT)
    large = np.maximum(x_scaled, y_scaled)
    small = np.minimum(x_scaled, y_scaled)
    return saturate(large + ((3 * small) >> 3))


def phi_distance(phi_a, phi_b):
    d = np.abs(np.asarray(phi_a, dtype=np.int64) - phi_b)
    return np.minimum(d, SECTORS - d)


def pair_mass(et_a, et_b, deta, dphi, shift):
    """(ET_a ET_b M[min(deta, 31)][dphi] + r) >> s, saturated."""
    shift = np.asarray(shift, dtype=np.int64)
    row = np.minimum(deta, MASS_ETA_ROWS - 1)
    col = np.clip(dphi, 0, MASS_PHI_COLS - 1)
    product = np.asarray(et_a, dtype=np.int64) * et_b * MASS[row, col]
    rounding = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    return saturate((product + rounding) >> shift)


# -----------------------------------------------------------------------------
# Feature vector
# -----------------------------------------------------------------------------
def feature_vectors(jets, eta_offset, ht_threshold, mass_shift):
    """The 32 features of N crossings, shape (N, 32), int64."""
    top = global_top(jets, eta_offset)
    sums = jet_sums(jets, ht_threshold)
    count = top["present"].shape[0]
    features = np.zeros((count, FEATURES), dtype=np.int64)
    features[:, F_ET:F_ET + TOP_JETS] = top["et"]
    features[:, F_ETA:F_ETA + TOP_JETS] = top["eta"]
    features[:, F_PHI:F_PHI + TOP_JETS] = top["phi"]
    features[:, F_SCORE:F_SCORE + TOP_JETS] = top["score"]
    features[:, F_VETO:F_VETO + TOP_JETS] = top["veto"]
    features[:, F_HT] = saturate(sums["ht"])
    features[:, F_MHT] = mht(sums["x"], sums["y"])
    features[:, F_NJET] = sums["njet"]
    features[:, F_NVETO] = sums["nveto"]

    shift = np.asarray(mass_shift, dtype=np.int64)
    for index, (a, b) in enumerate(PAIRS):
        both = top["present"][:, a] & top["present"][:, b]
        deta = np.abs(top["eta"][:, a] - top["eta"][:, b])
        dphi = phi_distance(top["phi"][:, a], top["phi"][:, b])
        features[:, F_DETA + index] = np.where(both, deta, 0)
        features[:, F_DPHI + index] = np.where(both, dphi, 0)
        if index < MASS_PAIRS:
            mass = pair_mass(top["et"][:, a], top["et"][:, b], deta, dphi, shift)
            features[:, F_MASS + index] = np.where(both, mass, 0)
    return features
