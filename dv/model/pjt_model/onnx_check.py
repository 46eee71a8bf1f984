# =============================================================================
# onnx_check.py : tagger accumulators through ConvInteger and MatMulInteger
# =============================================================================
import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper

from .network import network_layers, unpack_weights

OPSET = 13


def _session(graph):
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    onnx.checker.check_model(model)
    options = onnxruntime.SessionOptions()
    options.graph_optimization_level = onnxruntime.GraphOptimizationLevel.ORT_DISABLE_ALL
    return onnxruntime.InferenceSession(model.SerializeToString(), options, providers=["CPUExecutionProvider"])


def conv_integer(patch, conv_weight):
    """ConvInteger of uint8 patches (N, 2, 5, 5) with int8 kernels (4, 2, 3, 3)."""
    graph = helper.make_graph(
        [helper.make_node("ConvInteger", ["x", "w", "x_zero", "w_zero"], ["y"])],
        "conv",
        [
            helper.make_tensor_value_info("x", TensorProto.UINT8, [None, 2, 5, 5]),
            helper.make_tensor_value_info("w", TensorProto.INT8, [4, 2, 3, 3]),
        ],
        [helper.make_tensor_value_info("y", TensorProto.INT32, [None, 4, 3, 3])],
        initializer=[
            helper.make_tensor("x_zero", TensorProto.UINT8, [], [0]),
            helper.make_tensor("w_zero", TensorProto.INT8, [], [0]),
        ],
    )
    session = _session(graph)
    return session.run(None, {"x": patch.astype(np.uint8), "w": conv_weight.astype(np.int8)})[0]


def matmul_integer(activation, weight):
    """MatMulInteger of uint8 activations (N, K) with int8 weights (K, M)."""
    rows, cols = weight.shape
    graph = helper.make_graph(
        [helper.make_node("MatMulInteger", ["a", "b", "a_zero", "b_zero"], ["y"])],
        "matmul",
        [
            helper.make_tensor_value_info("a", TensorProto.UINT8, [None, rows]),
            helper.make_tensor_value_info("b", TensorProto.INT8, [rows, cols]),
        ],
        [helper.make_tensor_value_info("y", TensorProto.INT32, [None, cols])],
        initializer=[
            helper.make_tensor("a_zero", TensorProto.UINT8, [], [0]),
            helper.make_tensor("b_zero", TensorProto.INT8, [], [0]),
        ],
    )
    session = _session(graph)
    return session.run(None, {"a": activation.astype(np.uint8), "b": weight.astype(np.int8)})[0]


def nibble_planes(activation):
    """Split uint8 activations into high and low nibbles, each a uint8 tensor.

    The runtime's u8 x s8 kernels on x86 without VNNI saturate each pair of
    products to 16 bits. Nibble planes keep every pair below that bound, so
    16 x f(high) + f(low) is exact on every host.
    """
    activation = np.asarray(activation, dtype=np.int64)
    return activation >> 4, activation & 0xF


def _layer(function, activation, weight, split):
    if not split:
        return function(activation, weight)
    high, low = nibble_planes(activation)
    return 16 * function(high, weight).astype(np.int64) + function(low, weight)


def cross_check(patch, weights, biases, shifts, split=True):
    """Compare the model's accumulators with the runtime's, layer by layer.

    Each layer is fed the model's own requantized input, so a mismatch points
    at one layer. With split set the activations go through the runtime as
    nibble planes (see nibble_planes), otherwise as they are.
    """
    patch = np.asarray(patch).reshape(-1, 2, 5, 5)
    conv, dense, output = unpack_weights(weights)
    layers = network_layers(patch, weights, biases, shifts)

    runtime_conv = _layer(conv_integer, patch, conv.transpose(0, 3, 1, 2), split)
    runtime_dense = _layer(matmul_integer, layers["a1"].reshape(-1, 36), dense.T, split)
    runtime_output = _layer(matmul_integer, layers["a2"], output.reshape(4, 1), split)[:, 0]

    return {
        "conv": bool(np.array_equal(runtime_conv, layers["conv"])),
        "dense": bool(np.array_equal(runtime_dense, layers["dense"])),
        "output": bool(np.array_equal(runtime_output, layers["output"])),
        "model": layers,
        "runtime": {"conv": runtime_conv, "dense": runtime_dense, "output": runtime_output},
    }
