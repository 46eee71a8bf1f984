# =============================================================================
# test_runs.py : whole runs with an enabled ensemble
# =============================================================================
import time

import numpy as np

from pjt_bdt_model import Classifier, feature_vectors, latency, tree_sums, unpack_jets, walk
from stimulus import ADDR, CROSSING, Stimulus, stream

MARKER_GAP = 40


def random_jets(rng):
    def jets_of(b, p):
        count = int(rng.integers(0, 7))
        cells = rng.choice(14 * 18, count, replace=False)
        return [(int(c // 18), int(c % 18), int(min(8191, rng.exponential(300))), int(rng.integers(0, 2)),
                 int(rng.integers(0, 256))) for c in cells]
    return jets_of


def enabled_run(inputs, engines, crossings, seed, orbit=None):
    rng = np.random.default_rng(seed)
    trees = 14 * engines
    writes = 31 * trees + 16
    marker = 6 + 4 * writes + MARKER_GAP
    delay = 30
    s0 = marker + 1 + delay
    cycles = s0 + CROSSING * crossings + 60
    stim = Stimulus(inputs, cycles)
    stim.write(ADDR["ALIGN_DELAY"], delay)
    feature = rng.integers(0, 32, (trees, 15))
    threshold = rng.integers(0, 400, (trees, 15))
    leaf = rng.integers(-(1 << 15), 1 << 15, (trees, 16))
    for tree in range(trees):
        stim.write_tree(tree, feature[tree], threshold[tree], leaf[tree])
    tree_count = int(rng.integers(1, trees + 1))
    stim.write(ADDR["TREE_COUNT"], tree_count)
    stim.write(ADDR["BIAS"], int(rng.integers(-5000, 5000)) & 0x3FFFFF)
    for k in range(4):
        stim.write(ADDR["THRESHOLD"] + 4 * k, int(rng.integers(-200000, 200000)) & 0xFFFFFF)
    stim.write(ADDR["HT_THRESHOLD"], 20)
    stim.write(ADDR["MASS_SHIFT"], 12)
    for p in range(inputs):
        stim.write(ADDR["ETA_OFFSET"] + 4 * p, 14 * p)
    stim.write(ADDR["INPUT_MASK"], 1 << (inputs - 1))
    stim.write(ADDR["ENABLE"], 1)
    assert stim.next_access < marker
    stim.marker_at(marker)
    if orbit:
        for m in range(marker + orbit * CROSSING, cycles, orbit * CROSSING):
            stim.marker_at(m)
    skew = [int(x) for x in rng.integers(0, 49, inputs)]
    stream(stim, s0, crossings + 4, random_jets(rng), skew=skew)
    bad = int(rng.integers(0, crossings))
    header = s0 + CROSSING * bad - 2 - skew[0]
    stim.in_valid[header:header + 7, 0] = 0
    model = Classifier(inputs, engines)
    started = time.perf_counter()
    result = model.run(stim.record())
    return result, s0, (feature, threshold, leaf, tree_count), time.perf_counter() - started


def test_enabled_stream_default_size():
    result, s0, (feature, threshold, leaf, tree_count), _ = enabled_run(4, 4, 200, 1)
    beats = result.beats
    assert len(beats) >= 200
    assert all(b[0] - a[0] == CROSSING for a, b in zip(beats, beats[1:]))
    assert beats[0][0] == s0 + 4 + latency(4, 4) == s0 + 45
    assert [d & 0xFFF for _, d in beats[:200]] == list(range(200))

    scored = [x for x in result.crossings if x.emitted and not x.empty]
    words = np.array([x.jets for x in scored])
    bank = scored[0].bank
    features = feature_vectors(unpack_jets(words), np.array([bank.eta_offset] * len(scored)),
                               [bank.ht_threshold] * len(scored), [bank.mass_shift] * len(scored))
    scores = tree_sums(walk(features, feature, threshold, leaf), [tree_count] * len(scored)) + bank.signed_bias()
    assert [x.score for x in scored] == list(scores)
    assert all(sum(x.engine_sums) + bank.signed_bias() == x.score for x in scored)
    assert len({x.decision for x in scored}) > 1
    assert all(x.table_complete for x in scored)

    empties = [x for x in result.crossings if x.emitted and x.empty]
    assert len(empties) == 1 and empties[0].data >> 32 == 0
    registers = result.registers
    assert registers[ADDR["CROSSING_COUNT"]] == len(beats)
    assert registers[ADDR["EMPTY_COUNT"]] == 1
    for k in range(4):
        assert registers[ADDR["DECISION_COUNT"] + 4 * k] == sum(d >> (32 + k) & 1 for _, d in beats)
    assert all(d >> 24 & 0xFF == 0x8 and d >> 13 & 1 == 0 for _, d in beats)


def test_sizes_and_orbits():
    for inputs, engines in ((2, 1), (8, 8), (5, 3)):
        result, s0, _, _ = enabled_run(inputs, engines, 60, inputs + engines, orbit=24)
        assert result.beats[0][0] == s0 + 4 + latency(inputs, engines)
        starts = [x for x in result.crossings if x.orbit_start]
        assert len(starts) >= 3 and [x.epoch for x in starts[:3]] == [1, 0, 1]
        assert result.registers[ADDR["ORBIT_ERROR_COUNT"]] == 0


def test_latency_table():
    table = {(2, 1): 39, (4, 2): 40, (4, 3): 40, (3, 4): 41, (4, 7): 41, (4, 8): 42,
             (5, 1): 41, (8, 3): 42, (6, 5): 43, (8, 8): 44}
    assert {size: latency(*size) for size in table} == table


def test_two_thousand_crossings_run_time():
    result, _, _, seconds = enabled_run(4, 4, 2000, 3, orbit=400)
    assert len(result.beats) >= 2000
    assert seconds < 30, seconds
