#!/usr/bin/env python3
# =============================================================================
# make_ensemble.py : train and quantize the boosted-tree test ensemble
# =============================================================================
import argparse
import json
import math
import sys

import numpy as np
from sklearn.ensemble import GradientBoostingRegressor

from events import (ENSEMBLE_FILE, ETA_OFFSETS, decision_bits, ensemble_scores, events, features, pass_counts,
                    tree_scores)
from pjt_bdt_model import Ensemble, decisions, tree_sums, walk

# -----------------------------------------------------------------------------
# Training set-up
# -----------------------------------------------------------------------------
TRAIN_SEED = 1
TRAIN_EVENTS = 24000
VALIDATION_SEED = 3
VALIDATION_EVENTS = 20000
HELD_APART_SEED = 2
HELD_APART_EVENTS = 420

HT_THRESHOLD = 40
MASS_SHIFT = 18

TREES = 56
DEPTH = 4
LEARNING_RATE = 0.1
MIN_SAMPLES_LEAF = 20

# Signal shares of the training set kept by decision bits 0 to 3
SIGNAL_EFFICIENCIES = (0.98, 0.95, 0.90, 0.80)

# -----------------------------------------------------------------------------
# Table format
# -----------------------------------------------------------------------------
NODES = 15
LEAVES = 16
PAD_THRESHOLD = 0xFFFF
LEAF_MAX = (1 << 15) - 1
BIAS_MAX = (1 << 21) - 1
SCORE_MAX = (1 << 23) - 1
ENGINES = TREES // 14


def complete_tree(estimator, learning_rate):
    """Nodes and float leaves of a depth-4 complete tree, shallow branches padded.

    A padded node holds threshold 0xFFFF, so the walk always goes left below
    it, and every leaf under it holds the same value.
    """
    tree = estimator.tree_
    feature = [0] * NODES
    threshold = [PAD_THRESHOLD] * NODES
    leaf = [0.0] * LEAVES

    def fill(node, level, position):
        if level == DEPTH:
            leaf[position] = learning_rate * float(tree.value[node, 0, 0])
            return
        index = (1 << level) - 1 + position
        left = tree.children_left[node]
        if left < 0:
            span = LEAVES >> level
            value = learning_rate * float(tree.value[node, 0, 0])
            leaf[position * span:(position + 1) * span] = [value] * span
            return
        split = math.floor(float(tree.threshold[node]))
        if not 0 <= split < PAD_THRESHOLD:
            raise ValueError(f"split {tree.threshold[node]} outside the 16-bit feature range")
        feature[index] = int(tree.feature[node])
        threshold[index] = split
        fill(left, level + 1, 2 * position)
        fill(tree.children_right[node], level + 1, 2 * position + 1)

    fill(0, 0, 0)
    return feature, threshold, leaf


def scale_bits(trees, initial):
    """Largest power of two that keeps every leaf, the bias and any score in range."""
    largest_leaf = max(abs(value) for _, _, leaf in trees for value in leaf)
    largest_sum = abs(initial) + sum(max(abs(value) for value in leaf) for _, _, leaf in trees)
    bits = 0
    while (round(largest_leaf * 2 ** (bits + 1)) <= LEAF_MAX and round(abs(initial) * 2 ** (bits + 1)) <= BIAS_MAX
           and largest_sum * 2 ** (bits + 1) + len(trees) <= SCORE_MAX):
        bits += 1
    return bits


def cut_at_efficiency(scores, efficiency):
    """Largest integer cut that keeps at least the given share of the scores."""
    ordered = np.sort(scores)
    return int(ordered[int((1.0 - efficiency) * len(ordered))])


# -----------------------------------------------------------------------------
# File
# -----------------------------------------------------------------------------
def render(ensemble):
    lines = ["{"]
    for key, value in ensemble.items():
        if key != "trees":
            lines.append(f"  {json.dumps(key)}: {json.dumps(value)},")
    rows = [f"    {json.dumps(tree)}" for tree in ensemble["trees"]]
    lines.append('  "trees": [')
    lines.append(",\n".join(rows))
    lines.append("  ]")
    lines.append("}")
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# Build and cross-check
# -----------------------------------------------------------------------------
def build():
    words, labels, _ = events(TRAIN_SEED, TRAIN_EVENTS)
    vectors = features(words, HT_THRESHOLD, MASS_SHIFT)
    model = GradientBoostingRegressor(loss="squared_error", n_estimators=TREES, max_depth=DEPTH,
                                      learning_rate=LEARNING_RATE, min_samples_leaf=MIN_SAMPLES_LEAF,
                                      random_state=TRAIN_SEED)
    model.fit(vectors.astype(np.float64), labels.astype(np.float64))
    initial = float(model.init_.constant_.ravel()[0])
    trees = [complete_tree(estimator, LEARNING_RATE) for estimator in model.estimators_[:, 0]]

    # Padded float trees against the trained model
    padded = tree_scores([dict(zip(("feature", "threshold", "leaf"), tree)) for tree in trees], initial, vectors)
    drift = float(np.max(np.abs(padded - model.predict(vectors.astype(np.float64)))))
    print(f"padded float trees against the trained model: largest difference {drift:.3g}")
    if drift > 1e-9:
        raise SystemExit("padded trees do not reproduce the trained model")

    # Quantize leaves and bias, cut at the background rates of the training set
    bits = scale_bits(trees, initial)
    scale = 1 << bits
    quantized = [{"feature": feature, "threshold": threshold, "leaf": [round(value * scale) for value in leaf]}
                 for feature, threshold, leaf in trees]
    bias = round(initial * scale)
    training_scores = tree_scores(quantized, bias, vectors)
    thresholds = [cut_at_efficiency(training_scores[labels == 1], share) for share in SIGNAL_EFFICIENCIES]
    print(f"scale 2^{bits}, bias {bias}, thresholds {thresholds}")

    # Held-apart crossings of the top-level test
    held_words, held_labels, _ = events(HELD_APART_SEED, HELD_APART_EVENTS)
    held_scores = tree_scores(quantized, bias, features(held_words, HT_THRESHOLD, MASS_SHIFT))
    signal, background = pass_counts(decision_bits(held_scores, thresholds), held_labels)

    ensemble = {
        "seed": TRAIN_SEED,
        "training_events": TRAIN_EVENTS,
        "eta_offset": list(ETA_OFFSETS),
        "ht_threshold": HT_THRESHOLD,
        "mass_shift": MASS_SHIFT,
        "scale_bits": bits,
        "tree_count": TREES,
        "bias": bias,
        "thresholds": thresholds,
        "signal_efficiencies": list(SIGNAL_EFFICIENCIES),
        "held_apart": {
            "seed": HELD_APART_SEED,
            "events": HELD_APART_EVENTS,
            "signal": int(held_labels.sum()),
            "background": int(HELD_APART_EVENTS - held_labels.sum()),
            "signal_pass": signal,
            "background_pass": background,
        },
        "trees": quantized,
    }
    return model, ensemble


def cross_check(model, ensemble):
    """Model walk against the plain walk, and quantized against float decisions."""
    words, labels, _ = events(VALIDATION_SEED, VALIDATION_EVENTS)
    vectors = features(words, ensemble["ht_threshold"], ensemble["mass_shift"])
    failures = 0

    # Score of the classifier's model against the plain walk of the file
    table = Ensemble(ENGINES)
    for index, tree in enumerate(ensemble["trees"]):
        table.set_tree(index, tree["feature"], tree["threshold"], tree["leaf"])
    leaves = walk(vectors, table.feature, table.threshold, table.leaf)
    model_scores = ensemble["bias"] + tree_sums(leaves, np.full(len(vectors), ensemble["tree_count"]))
    model_bits = decisions(model_scores, ensemble["thresholds"])
    plain_scores = ensemble_scores(ensemble, vectors)
    plain_bits = decision_bits(plain_scores, ensemble["thresholds"])
    differ = int(np.sum(model_scores != plain_scores) + np.sum(model_bits != plain_bits))
    print(f"model walk against the plain walk: {differ} of {len(vectors)} events differ")
    failures += differ != 0

    # Float decisions at the same cuts
    scale = 1 << ensemble["scale_bits"]
    scaled = model.predict(vectors.astype(np.float64)) * scale
    float_bits = decision_bits(scaled, ensemble["thresholds"])
    disagree = int(np.sum(float_bits != plain_bits))
    worst = float(np.max(np.abs(scaled - plain_scores)))
    print(f"quantized against float decisions: {disagree} of {len(vectors)} events differ in a decision bit, "
          f"largest score difference {worst:.1f} LSB")
    failures += disagree > len(vectors) // 100

    # Working points
    signal, background = pass_counts(plain_bits, labels)
    signal_float, background_float = pass_counts(float_bits, labels)
    total_signal = int(labels.sum())
    total_background = len(labels) - total_signal
    print("bit  threshold  signal eff  background rate  (float model)")
    for k in range(4):
        print(f"{k:3d}  {ensemble['thresholds'][k]:9d}  {signal[k] / total_signal:10.4f}  "
              f"{background[k] / total_background:15.4f}  ({signal_float[k] / total_signal:.4f} "
              f"{background_float[k] / total_background:.4f})")
    held = ensemble["held_apart"]
    print(f"held-apart set, seed {held['seed']}: {held['signal']} signal, {held['background']} background, "
          f"passing {held['signal_pass']} and {held['background_pass']}")
    return failures


def main():
    parser = argparse.ArgumentParser(description="Train and quantize the test ensemble.")
    parser.add_argument("--output", default=str(ENSEMBLE_FILE))
    parser.add_argument("--check", action="store_true", help="compare with the output file instead of writing it")
    args = parser.parse_args()
    model, ensemble = build()
    failures = cross_check(model, ensemble)
    text = render(ensemble)
    if args.check:
        with open(args.output, encoding="ascii") as handle:
            same = handle.read() == text
        print(f"{args.output}: {'identical' if same else 'differs'}")
        failures += not same
    else:
        with open(args.output, "w", encoding="ascii") as handle:
            handle.write(text)
        print(f"wrote {args.output}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
