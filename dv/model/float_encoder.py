"""Real-valued encoder in NumPy and as an ONNX graph, with the cross-check between the two.

The float network uses the integer weights, biases and shifts, and divides by 2^sc and 2^sd
instead of rounding and shifting. Activations are clamped to [0, 255] as in the integer network,
so a saturated cell compares like with like, and latents are clamped to [-8, 7].
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import vae_model as vm  # noqa: E402


def encode(cells, weights):
    cells = np.asarray(cells, dtype=np.float64).reshape(-1, 48)
    float_weights = dict(weights)
    for name in ("wc", "bc", "wd", "bd"):
        float_weights[name] = np.asarray(weights[name], dtype=np.float64)
    act = np.clip(vm.conv_acc(cells, float_weights) / 2.0 ** weights["sc"], 0.0, 255.0)
    acc = act @ float_weights["wd"].T + float_weights["bd"]
    return np.clip(acc / 2.0 ** weights["sd"], -8.0, 7.0)


def onnx_model(weights):
    from onnx import TensorProto, helper, numpy_helper

    def constant(name, value):
        return numpy_helper.from_array(np.asarray(value, dtype=np.float32), name)

    initializers = [
        constant("wc", np.asarray(weights["wc"]).reshape(4, 1, 3, 3)),
        constant("bc", weights["bc"]),
        constant("conv_scale", 2.0 ** -weights["sc"]),
        constant("zero", 0.0),
        constant("act_max", 255.0),
        numpy_helper.from_array(np.array([-1, 48], dtype=np.int64), "shape"),
        constant("wd", np.asarray(weights["wd"]).T),
        constant("bd", weights["bd"]),
        constant("dense_scale", 2.0 ** -weights["sd"]),
        constant("latent_min", -8.0),
        constant("latent_max", 7.0),
    ]
    nodes = [
        helper.make_node("Conv", ["cells", "wc", "bc"], ["conv"], kernel_shape=[3, 3], strides=[2, 2],
                         pads=[1, 1, 0, 0]),
        helper.make_node("Mul", ["conv", "conv_scale"], ["conv_scaled"]),
        helper.make_node("Clip", ["conv_scaled", "zero", "act_max"], ["act"]),
        helper.make_node("Reshape", ["act", "shape"], ["flat"]),
        helper.make_node("Gemm", ["flat", "wd", "bd"], ["dense"]),
        helper.make_node("Mul", ["dense", "dense_scale"], ["dense_scaled"]),
        helper.make_node("Clip", ["dense_scaled", "latent_min", "latent_max"], ["latents"]),
    ]
    graph = helper.make_graph(
        nodes, "vae_encoder",
        [helper.make_tensor_value_info("cells", TensorProto.FLOAT, ["batch", 1, 6, 8])],
        [helper.make_tensor_value_info("latents", TensorProto.FLOAT, ["batch", 16])],
        initializers)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    model.ir_version = 8
    return model


def encode_onnx(cells, weights):
    import onnx
    import onnxruntime

    model = onnx_model(weights)
    onnx.checker.check_model(model)
    session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
    batch = np.asarray(cells, dtype=np.float32).reshape(-1, 1, 6, 8)
    return session.run(["latents"], {"cells": batch})[0].astype(np.float64)


def cross_check(cells, weights, tolerance=1e-4):
    """Largest relative difference between NumPy and onnxruntime, scaled by the latent range."""
    reference = encode(cells, weights)
    runtime = encode_onnx(cells, weights)
    scale = np.maximum(np.abs(reference), 1.0)
    worst = float(np.max(np.abs(reference - runtime) / scale))
    return worst, worst <= tolerance
