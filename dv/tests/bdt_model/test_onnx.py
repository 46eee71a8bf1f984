# =============================================================================
# test_onnx.py : ensemble score against the ONNX runtime tree ensemble
# =============================================================================
import numpy as np
import onnx
import onnxruntime
import pytest
from onnx import TensorProto, helper

from pjt_bdt_model import feature_vectors, tree_sums, unpack_jets, walk

ML_OPSET = 3
NODES = 15
LEAVES = 16


def ensemble_graph(feature, threshold, leaf, tree_count, bias):
    """TreeEnsembleRegressor of the first tree_count trees, true branch on x <= threshold."""
    attributes = {name: [] for name in (
        "nodes_treeids", "nodes_nodeids", "nodes_featureids", "nodes_values", "nodes_modes",
        "nodes_truenodeids", "nodes_falsenodeids", "nodes_missing_value_tracks_true",
        "target_treeids", "target_nodeids", "target_ids", "target_weights")}

    def node(tree, node_id, feature_id, value, mode, true_id, false_id):
        attributes["nodes_treeids"].append(tree)
        attributes["nodes_nodeids"].append(node_id)
        attributes["nodes_featureids"].append(feature_id)
        attributes["nodes_values"].append(float(value))
        attributes["nodes_modes"].append(mode)
        attributes["nodes_truenodeids"].append(true_id)
        attributes["nodes_falsenodeids"].append(false_id)
        attributes["nodes_missing_value_tracks_true"].append(0)

    for tree in range(tree_count):
        for index in range(NODES):
            left = 2 * index + 1
            node(tree, index, int(feature[tree, index]), int(threshold[tree, index]), "BRANCH_LEQ", left, left + 1)
        for index in range(LEAVES):
            node_id = NODES + index
            node(tree, node_id, 0, 0.0, "LEAF", 0, 0)
            attributes["target_treeids"].append(tree)
            attributes["target_nodeids"].append(node_id)
            attributes["target_ids"].append(0)
            attributes["target_weights"].append(float(leaf[tree, index]))

    ensemble = helper.make_node(
        "TreeEnsembleRegressor", ["x"], ["y"], domain="ai.onnx.ml", n_targets=1,
        aggregate_function="SUM", post_transform="NONE", base_values=[float(bias)], **attributes)
    graph = helper.make_graph(
        [ensemble], "ensemble",
        [helper.make_tensor_value_info("x", TensorProto.FLOAT, [None, 32])],
        [helper.make_tensor_value_info("y", TensorProto.FLOAT, [None, 1])])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13),
                                                   helper.make_opsetid("ai.onnx.ml", ML_OPSET)])
    onnx.checker.check_model(model)
    return model


def runtime_scores(model, vectors):
    options = onnxruntime.SessionOptions()
    options.graph_optimization_level = onnxruntime.GraphOptimizationLevel.ORT_DISABLE_ALL
    session = onnxruntime.InferenceSession(model.SerializeToString(), options, providers=["CPUExecutionProvider"])
    return session.run(None, {"x": vectors.astype(np.float32)})[0][:, 0]


def random_ensemble(rng, trees, vectors):
    feature = rng.integers(0, 32, (trees, NODES))
    # Thresholds from the vectors themselves, so both branches and equality are taken
    rows = rng.integers(0, vectors.shape[0], (trees, NODES))
    threshold = vectors[rows, feature] + rng.integers(-1, 2, (trees, NODES))
    threshold = np.clip(threshold, 0, 0xFFFF)
    threshold[rng.random((trees, NODES)) < 0.05] = 0xFFFF
    leaf = rng.integers(-(1 << 15), 1 << 15, (trees, LEAVES))
    return feature, threshold, leaf


def crossing_vectors(rng, count, inputs=4):
    words = np.zeros((count, inputs, 6), dtype=np.int64)
    for n in range(count):
        for p in range(inputs):
            jets = int(rng.integers(0, 7))
            cells = rng.choice(14 * 18, jets, replace=False)
            et = np.minimum(rng.exponential(400, jets).astype(np.int64), 8191)
            for k in range(jets):
                words[n, p, k] = (1 | (cells[k] // 18) << 1 | (cells[k] % 18) << 5 | int(et[k]) << 10
                                  | int(rng.integers(0, 2)) << 23 | int(rng.integers(0, 256)) << 24)
    offsets = rng.integers(0, 115, (count, inputs))
    threshold = rng.integers(0, 200, count)
    shift = rng.integers(0, 32, count)
    return feature_vectors(unpack_jets(words), offsets, threshold, shift)


@pytest.mark.parametrize("seed, trees, tree_count", [(1, 56, 56), (2, 56, 37), (3, 14, 1), (4, 112, 112)])
def test_score_bit_exact(seed, trees, tree_count):
    rng = np.random.default_rng(seed)
    vectors = np.concatenate([crossing_vectors(rng, 1500), rng.integers(0, 1 << 16, (500, 32))])
    feature, threshold, leaf = random_ensemble(rng, trees, vectors)
    bias = int(rng.integers(-(1 << 21), 1 << 21))
    model_scores = tree_sums(walk(vectors, feature, threshold, leaf), [tree_count] * len(vectors)) + bias
    runtime = runtime_scores(ensemble_graph(feature, threshold, leaf, tree_count, bias), vectors)
    assert np.array_equal(runtime.astype(np.int64), model_scores)
    assert np.all(runtime == np.round(runtime))


def test_extreme_leaves_bit_exact():
    rng = np.random.default_rng(9)
    vectors = rng.integers(0, 1 << 16, (300, 32))
    feature, threshold, _ = random_ensemble(rng, 112, vectors)
    for value, bias in ((-(1 << 15), -(1 << 21)), ((1 << 15) - 1, (1 << 21) - 1)):
        leaf = np.full((112, LEAVES), value)
        model_scores = tree_sums(walk(vectors, feature, threshold, leaf), [112] * 300) + bias
        runtime = runtime_scores(ensemble_graph(feature, threshold, leaf, 112, bias), vectors)
        assert np.array_equal(runtime.astype(np.int64), model_scores)
        assert abs(int(model_scores[0])) < 1 << 23
