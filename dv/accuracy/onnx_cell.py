#!/usr/bin/env python3
# ============================================================================
# onnx_cell.py : float LSTM cell as an ONNX graph
# ============================================================================

import argparse
import os
import sys

import numpy as np
import onnx
from onnx import TensorProto, helper, numpy_helper

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lul_fixed  # noqa: E402

LAYERS = lul_fixed.LAYERS
UNITS = lul_fixed.UNITS
GATES = lul_fixed.GATES
OPSET = 17

# ============================================================================
# Graph
# ============================================================================


def float_params(image):
    """Weights as floats, gate-major columns q * 8 + u."""
    params = lul_fixed.unpack(image)
    weights = params["weights"].transpose(1, 2, 0).reshape(4 + UNITS, GATES * UNITS) / 32.0
    return {
        "weights_x": weights[:4].astype(np.float32),
        "weights_h": weights[4:].astype(np.float32),
        "bias": (params["bias"].T.reshape(GATES * UNITS) / 32.0).astype(np.float32),
        "head_weights": (params["head_weights"].reshape(UNITS, 1) / 32.0).astype(np.float32),
        "head_bias": np.array([params["head_bias"] / 32.0], dtype=np.float32),
    }


def build(image):
    """Graph with inputs x [32, N, 4] and present [32, N, 1] (bool), output score [N, 1]."""
    nodes = []
    constants = [numpy_helper.from_array(value, name) for name, value in float_params(image).items()]
    constants += [
        numpy_helper.from_array(np.array(value, dtype=np.float32), name) for name, value in (
            ("one_low", -1.0), ("one_high", 1.0), ("cell_low", -2.0), ("cell_high", 2047 / 1024))
    ]
    constants.append(numpy_helper.from_array(np.array([UNITS] * GATES, dtype=np.int64), "gate_split"))
    constants.append(numpy_helper.from_array(np.array([UNITS], dtype=np.int64), "units"))

    def node(op, inputs, name, **attributes):
        nodes.append(helper.make_node(op, inputs, [name], name=name, **attributes))
        return name

    # zero state of batch size
    shape = node("Shape", ["x"], "x_shape")
    batch = node("Slice", [shape, "index_1", "index_2"], "batch")
    constants.append(numpy_helper.from_array(np.array([1], dtype=np.int64), "index_1"))
    constants.append(numpy_helper.from_array(np.array([2], dtype=np.int64), "index_2"))
    state_shape = node("Concat", [batch, "units"], "state_shape", axis=0)
    zero = helper.make_tensor("zero", TensorProto.FLOAT, [1], [0.0])
    h = node("ConstantOfShape", [state_shape], "h_init", value=zero)
    c = h

    # one step per layer, an absent layer keeps the state
    for layer in range(LAYERS):
        name = f"s{layer}"
        constants.append(numpy_helper.from_array(np.array(layer, dtype=np.int64), f"{name}_index"))
        xt = node("Gather", ["x", f"{name}_index"], f"{name}_x", axis=0)
        mt = node("Gather", ["present", f"{name}_index"], f"{name}_present", axis=0)
        zx = node("MatMul", [xt, "weights_x"], f"{name}_zx")
        zh = node("MatMul", [h, "weights_h"], f"{name}_zh")
        z = node("Add", [node("Add", [zx, zh], f"{name}_zsum"), "bias"], f"{name}_z")
        gates = [f"{name}_z{q}" for q in "ifgo"]
        nodes.append(helper.make_node("Split", [z, "gate_split"], gates, name=f"{name}_split", axis=1))

        gate_i = node("HardSigmoid", [gates[0]], f"{name}_i", alpha=0.25, beta=0.5)
        gate_f = node("HardSigmoid", [gates[1]], f"{name}_f", alpha=0.25, beta=0.5)
        gate_g = node("Clip", [gates[2], "one_low", "one_high"], f"{name}_g")
        gate_o = node("HardSigmoid", [gates[3]], f"{name}_o", alpha=0.25, beta=0.5)

        c_sum = node("Add", [node("Mul", [gate_f, c], f"{name}_fc"),
                             node("Mul", [gate_i, gate_g], f"{name}_ig")], f"{name}_csum")
        c_new = node("Clip", [c_sum, "cell_low", "cell_high"], f"{name}_cnew")
        c_tanh = node("Clip", [c_new, "one_low", "one_high"], f"{name}_ctanh")
        h_new = node("Mul", [gate_o, c_tanh], f"{name}_hnew")

        h = node("Where", [mt, h_new, h], f"{name}_h")
        c = node("Where", [mt, c_new, c], f"{name}_c")

    head = node("Add", [node("MatMul", [h, "head_weights"], "head_sum"), "head_bias"], "head")
    node("HardSigmoid", [head], "score", alpha=0.25, beta=0.5)

    graph = helper.make_graph(
        nodes, "lul_cell",
        [helper.make_tensor_value_info("x", TensorProto.FLOAT, [LAYERS, "N", 4]),
         helper.make_tensor_value_info("present", TensorProto.BOOL, [LAYERS, "N", 1])],
        [helper.make_tensor_value_info("score", TensorProto.FLOAT, ["N", 1])],
        constants)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    onnx.checker.check_model(model)
    return model


# ============================================================================
# Run
# ============================================================================


def inputs(present, drift, tot, ht):
    layer = np.broadcast_to(np.arange(LAYERS), present.shape)
    x = np.stack([drift * 16, tot * 8, ht * 256, layer * 16], axis=2) / 512.0
    return {
        "x": np.ascontiguousarray(x.transpose(1, 0, 2)).astype(np.float32),
        "present": np.ascontiguousarray(np.asarray(present, dtype=bool).T[:, :, None]),
    }


def run(model, present, drift, tot, ht):
    """Float scores in 0 to 1 of N roads."""
    import onnxruntime

    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 2
    session = onnxruntime.InferenceSession(model.SerializeToString(), options,
                                           providers=["CPUExecutionProvider"])
    return session.run(["score"], inputs(present, drift, tot, ht))[0][:, 0].astype(np.float64)


def main():
    parser = argparse.ArgumentParser(description="Write the ONNX graph of a parameter image.")
    parser.add_argument("weights")
    parser.add_argument("output")
    args = parser.parse_args()
    onnx.save(build(lul_fixed.read_image(args.weights)), args.output)
    print(f"wrote {args.output}")


if __name__ == "__main__":
    main()
