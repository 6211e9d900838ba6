#!/usr/bin/env python3
# ============================================================================
# lul_fixed.py : bit-exact fixed-point LSTM cell and file formats
# ============================================================================

import numpy as np

LAYERS = 32
UNITS = 8
GATES = 4
INPUTS_X = 4
IMAGE_BYTES = 464
HEAD_OFFSET = 448

# ============================================================================
# Arithmetic
# ============================================================================


def rhe(value, shift):
    value = np.asarray(value, dtype=np.int64)
    floor = value >> shift
    remainder = value - (floor << shift)
    half = np.int64(1) << np.int64(shift - 1)
    up = (remainder > half) | ((remainder == half) & ((floor & 1) == 1))
    return floor + up.astype(np.int64)


def crc16(data):
    crc = 0xFFFF
    for byte in bytes(data):
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


# ============================================================================
# Parameter image
# ============================================================================


def read_image(path):
    with open(path) as handle:
        values = [int(line, 16) for line in handle if line.strip()]
    if len(values) != IMAGE_BYTES or any(v < 0 or v > 255 for v in values):
        raise ValueError(f"{path}: expected {IMAGE_BYTES} bytes")
    return np.array(values, dtype=np.uint8)


def write_image(path, image):
    with open(path, "w") as handle:
        for value in image:
            handle.write(f"{int(value):02x}\n")


def unpack(image):
    """Signed parameters by role: weights [unit, input, gate], bias [unit, gate]."""
    signed = np.asarray(image, dtype=np.uint8).astype(np.int8).astype(np.int64)
    rows = signed[:HEAD_OFFSET].reshape(UNITS, 56)
    return {
        "weights": rows[:, :48].reshape(UNITS, INPUTS_X + UNITS, GATES),
        "bias": rows[:, 48:52],
        "head_weights": signed[HEAD_OFFSET:HEAD_OFFSET + UNITS],
        "head_bias": signed[HEAD_OFFSET + UNITS],
    }


def pack(weights, bias, head_weights, head_bias):
    image = np.zeros(IMAGE_BYTES, dtype=np.int64)
    rows = image[:HEAD_OFFSET].reshape(UNITS, 56)
    rows[:, :48] = np.asarray(weights).reshape(UNITS, 48)
    rows[:, 48:52] = bias
    image[HEAD_OFFSET:HEAD_OFFSET + UNITS] = head_weights
    image[HEAD_OFFSET + UNITS] = head_bias
    return (image & 0xFF).astype(np.uint8)


# ============================================================================
# Cell
# ============================================================================


def score(image, present, drift, tot, ht, threshold=None):
    """Scores of N roads given [N, 32] layer arrays; decisions too with a threshold."""
    params = unpack(image)
    present = np.asarray(present, dtype=bool)
    drift = np.asarray(drift, dtype=np.int64) & 31
    tot = np.asarray(tot, dtype=np.int64) & 63
    ht = np.asarray(ht, dtype=np.int64) & 1

    # columns are unit-major, gate-minor
    by_input = params["weights"].transpose(1, 0, 2).reshape(INPUTS_X + UNITS, UNITS * GATES)
    weights_x = by_input[:INPUTS_X]
    weights_h = by_input[INPUTS_X:]
    bias = params["bias"].reshape(UNITS * GATES) << 9

    count = present.shape[0]
    h = np.zeros((count, UNITS), dtype=np.int64)
    c = np.zeros((count, UNITS), dtype=np.int64)

    for layer in range(LAYERS):
        rows = np.nonzero(present[:, layer])[0]
        if rows.size == 0:
            continue
        x = np.stack([drift[rows, layer] << 4,
                      tot[rows, layer] << 3,
                      ht[rows, layer] << 8,
                      np.full(rows.size, layer << 4, dtype=np.int64)], axis=1)
        z = (x @ weights_x + h[rows] @ weights_h + bias).reshape(rows.size, UNITS, GATES)

        gate_i = np.clip(z[:, :, 0] + 32768, 0, 65536)
        gate_f = np.clip(z[:, :, 1] + 32768, 0, 65536)
        gate_g = np.clip(z[:, :, 2], -16384, 16384)
        gate_o = np.clip(z[:, :, 3] + 32768, 0, 65536)

        c_next = np.clip(rhe(gate_f * c[rows] * 16 + gate_i * gate_g, 20), -2048, 2047)
        h_next = np.clip(rhe(gate_o * np.clip(c_next, -1024, 1024), 17), -512, 511)
        c[rows] = c_next
        h[rows] = h_next

    head = (params["head_bias"] << 9) + h @ params["head_weights"]
    scores = np.minimum(rhe(np.clip(head + 32768, 0, 65536), 8), 255)
    if threshold is None:
        return scores
    return scores, (scores >= threshold).astype(np.int64)


# ============================================================================
# Roads file
# ============================================================================


def read_roads(path):
    """Arrays present, drift, tot, ht of shape [N, 32] from a roads file."""
    tokens = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != LAYERS:
                raise ValueError(f"{path}:{number}: expected {LAYERS} tokens")
            tokens.append([int(field, 16) for field in fields])
    words = np.array(tokens, dtype=np.int64).reshape(-1, LAYERS)
    return ((words >> 15) & 1).astype(bool), words & 31, (words >> 5) & 63, (words >> 11) & 1


def write_roads(path, present, drift, tot, ht):
    words = (np.asarray(present, dtype=np.int64) << 15) | (np.asarray(ht, dtype=np.int64) << 11) \
        | (np.asarray(tot, dtype=np.int64) << 5) | np.asarray(drift, dtype=np.int64)
    words = np.where(present, words, 0)
    with open(path, "w") as handle:
        for row in words:
            handle.write(" ".join(f"{int(word):04x}" for word in row) + "\n")


def read_kinds(path):
    with open(path) as handle:
        kinds = [line.strip() for line in handle if line.strip()]
    if any(kind not in ("e", "p") for kind in kinds):
        raise ValueError(f"{path}: kinds must be e or p")
    return np.array([kind == "e" for kind in kinds])
