# =============================================================================
# events.py : synthetic jet events, features and the ensemble file
# =============================================================================
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

from pjt_bdt_model import feature_vectors, pack_jet, unpack_jets  # noqa: E402

ENSEMBLE_FILE = Path(__file__).resolve().parent / "ensemble.json"

# -----------------------------------------------------------------------------
# Geometry and event mix
# -----------------------------------------------------------------------------
INPUTS = 4
JETS = 6
RINGS = 14
SECTORS = 18
ETA_OFFSETS = (0, 14, 28, 42)
GLOBAL_RINGS = RINGS * INPUTS
ET_MIN = 8
ET_MAX = 8191
SCORE_MAX = 255

# Generators in label order, signal first
SIGNAL_KINDS = ("boosted", "dijet")
BACKGROUND_KINDS = ("multijet", "pileup")
KINDS = SIGNAL_KINDS + BACKGROUND_KINDS


# -----------------------------------------------------------------------------
# Jet helpers
# -----------------------------------------------------------------------------
def clip_et(value):
    return int(min(ET_MAX, max(ET_MIN, round(value))))


def tag_score(rng, a, b):
    return int(min(SCORE_MAX, rng.beta(a, b) * (SCORE_MAX + 1)))


def wrap_phi(phi):
    return int(phi) % SECTORS


def clamp_eta(eta):
    return int(min(GLOBAL_RINGS - 1, max(0, eta)))


def random_cell(rng):
    return int(rng.integers(0, GLOBAL_RINGS)), int(rng.integers(0, SECTORS))


def soft_jets(rng, count, mean_et, veto_share):
    jets = []
    for _ in range(count):
        eta, phi = random_cell(rng)
        et = clip_et(ET_MIN + rng.exponential(mean_et))
        jets.append((eta, phi, et, int(rng.random() < veto_share), tag_score(rng, 1.5, 6.0)))
    return jets


# -----------------------------------------------------------------------------
# Signal: boosted two-prong jets and close dijet or trijet systems
# -----------------------------------------------------------------------------
def boosted_event(rng):
    eta, phi = int(rng.integers(3, GLOBAL_RINGS - 3)), int(rng.integers(0, SECTORS))
    energy = 600.0 + rng.exponential(900.0)
    share = rng.uniform(0.2, 0.5)
    while True:
        deta, dphi = int(rng.integers(-2, 3)), int(rng.integers(-1, 2))
        if deta or dphi:
            break
    jets = [(eta, phi, clip_et(energy * (1.0 - share)), int(rng.random() < 0.15), tag_score(rng, 2.5, 2.5)),
            (clamp_eta(eta + deta), wrap_phi(phi + dphi), clip_et(energy * share), int(rng.random() < 0.15),
             tag_score(rng, 2.5, 2.5))]

    # Recoil roughly back to back in phi
    recoil_phi = wrap_phi(phi + SECTORS // 2 + int(rng.integers(-1, 2)))
    recoil_et = clip_et(energy * rng.uniform(0.5, 1.0))
    jets.append((int(rng.integers(0, GLOBAL_RINGS)), recoil_phi, recoil_et, int(rng.random() < 0.2),
                 tag_score(rng, 2.0, 4.0)))
    return jets + soft_jets(rng, int(rng.integers(0, 5)), 60.0, 0.3)


def dijet_event(rng):
    eta, phi = int(rng.integers(0, GLOBAL_RINGS)), int(rng.integers(0, SECTORS))
    leading = 500.0 + rng.exponential(800.0)
    jets = [(eta, phi, clip_et(leading), int(rng.random() < 0.15), tag_score(rng, 2.5, 3.0))]
    for _ in range(int(rng.integers(1, 3))):
        jets.append((clamp_eta(eta + int(rng.integers(-4, 5))), wrap_phi(phi + int(rng.integers(-3, 4))),
                     clip_et(leading * rng.uniform(0.4, 1.0)), int(rng.random() < 0.15), tag_score(rng, 2.5, 3.0)))
    return jets + soft_jets(rng, int(rng.integers(0, 5)), 60.0, 0.3)


# -----------------------------------------------------------------------------
# Background: QCD multijet and pileup noise
# -----------------------------------------------------------------------------
def multijet_event(rng):
    jets = []

    # Half of the events hold a hard pair roughly back to back in phi
    if rng.random() < 0.5:
        phi = int(rng.integers(0, SECTORS))
        leading = 500.0 + rng.exponential(800.0)
        jets.append((int(rng.integers(0, GLOBAL_RINGS)), phi, clip_et(leading), int(rng.random() < 0.3),
                     tag_score(rng, 2.0, 3.0)))
        jets.append((int(rng.integers(0, GLOBAL_RINGS)), wrap_phi(phi + SECTORS // 2 + int(rng.integers(-2, 3))),
                     clip_et(leading * rng.uniform(0.6, 1.0)), int(rng.random() < 0.3), tag_score(rng, 2.0, 3.0)))

        # Hard final-state radiation next to the leading jet mimics a second prong
        if rng.random() < 0.5:
            eta, phi, et, veto, score = jets[0]
            share = rng.uniform(0.1, 0.4)
            jets[0] = (eta, phi, clip_et(et * (1.0 - share)), veto, score)
            jets.append((clamp_eta(eta + int(rng.integers(-2, 3))), wrap_phi(phi + int(rng.integers(-1, 2))),
                         clip_et(et * share), int(rng.random() < 0.3), tag_score(rng, 2.0, 3.0)))
    for _ in range(int(rng.integers(1, 7))):
        eta, phi = random_cell(rng)
        et = clip_et(40.0 + 300.0 * rng.pareto(1.8))
        jets.append((eta, phi, et, int(rng.random() < 0.3), tag_score(rng, 2.0, 4.0)))
    return jets


def pileup_event(rng):
    return soft_jets(rng, int(rng.integers(6, 21)), 70.0, 0.5)


GENERATORS = {
    "boosted": boosted_event,
    "dijet": dijet_event,
    "multijet": multijet_event,
    "pileup": pileup_event,
}


# -----------------------------------------------------------------------------
# Events on the inputs
# -----------------------------------------------------------------------------
def place(jets):
    """Jet words of one event by input, shape (4, 6).

    A cell hit twice keeps its harder jet. Each input reports its six
    hardest jets, as a jet processor does, so softer ones are lost here and
    never reach the features.
    """
    cells = {}
    for eta, phi, et, veto, score in jets:
        if (eta, phi) not in cells or et > cells[(eta, phi)][0]:
            cells[(eta, phi)] = (et, veto, score)
    words = np.zeros((INPUTS, JETS), np.int64)
    for p in range(INPUTS):
        region = [(et, eta, phi, veto, score) for (eta, phi), (et, veto, score) in cells.items()
                  if ETA_OFFSETS[p] <= eta < ETA_OFFSETS[p] + RINGS]
        region.sort(key=lambda jet: (-jet[0], jet[1], jet[2]))
        for slot, (et, eta, phi, veto, score) in enumerate(region[:JETS]):
            words[p, slot] = pack_jet(eta - ETA_OFFSETS[p], phi, et, veto, score)
    return words


def events(seed, count):
    """Jet words (N, 4, 6), labels (1 for signal) and generator kinds of N events."""
    rng = np.random.default_rng(seed)
    words = np.zeros((count, INPUTS, JETS), np.int64)
    kinds = rng.integers(0, len(KINDS), count)
    for index, kind in enumerate(kinds):
        words[index] = place(GENERATORS[KINDS[kind]](rng))
    labels = (kinds < len(SIGNAL_KINDS)).astype(np.int64)
    return words, labels, kinds


def features(words, ht_threshold, mass_shift):
    """Feature vectors (N, 32) of the classifier for events placed by place()."""
    count = words.shape[0]
    offsets = np.broadcast_to(np.array(ETA_OFFSETS, np.int64), (count, INPUTS))
    return feature_vectors(unpack_jets(words), offsets, np.full(count, ht_threshold, np.int64),
                           np.full(count, mass_shift, np.int64))


# -----------------------------------------------------------------------------
# Ensemble file
# -----------------------------------------------------------------------------
def load_ensemble(path=ENSEMBLE_FILE):
    with open(path, encoding="ascii") as handle:
        return json.load(handle)


def tree_scores(trees, bias, vectors):
    """Bias plus the leaves reached by a plain walk of every tree, per vector."""
    vectors = np.asarray(vectors)
    rows = np.arange(len(vectors))
    scores = np.full(len(vectors), bias)
    for tree in trees:
        feature, threshold, leaf = (np.asarray(tree[name]) for name in ("feature", "threshold", "leaf"))
        node = np.zeros(len(vectors), np.int64)
        for level in range(4):
            index = (1 << level) - 1 + node
            node = 2 * node + (vectors[rows, feature[index]] > threshold[index])
        scores = scores + leaf[node]
    return scores


def ensemble_scores(ensemble, vectors):
    return tree_scores(ensemble["trees"][:ensemble["tree_count"]], ensemble["bias"], vectors)


def decision_bits(scores, thresholds):
    scores = np.asarray(scores)
    return sum((scores >= cut).astype(np.int64) << k for k, cut in enumerate(thresholds))


def pass_counts(bits, labels):
    """Events passing each decision bit, as (signal counts, background counts)."""
    bits = np.asarray(bits, np.int64)
    labels = np.asarray(labels, np.int64)
    signal = [int(np.sum(((bits >> k) & 1) & labels)) for k in range(4)]
    background = [int(np.sum(((bits >> k) & 1) & (1 - labels))) for k in range(4)]
    return signal, background
