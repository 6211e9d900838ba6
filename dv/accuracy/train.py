#!/usr/bin/env python3
# ============================================================================
# train.py : quantization-aware training of the 425 cell parameters
# ============================================================================

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lul_fixed  # noqa: E402
import tracks  # noqa: E402

REPO = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases")

LAYERS = lul_fixed.LAYERS
UNITS = lul_fixed.UNITS
GATES = lul_fixed.GATES

# ============================================================================
# Settings
# ============================================================================

SEED          = 7
TRAIN_ROADS   = 24000
CHECK_ROADS   = 8000
EPOCHS        = 24
BATCH         = 256
RATE          = 0.01
LOGIT_SCALE   = 3.0    # loss logit per unit of head sum
HEAD_LIMIT    = 1.5    # head sums beyond this are pushed back
LIMIT_WEIGHT  = 4.0
WEIGHT_MIN    = -128 / 32
WEIGHT_MAX    = 127 / 32
C_MAX         = 2047 / 1024
H_MAX         = 511 / 512

# ============================================================================
# Float cell with fixed-point formats in the loop
# ============================================================================


def features(present, drift, tot, ht):
    layer = np.broadcast_to(np.arange(LAYERS), present.shape)
    x = np.stack([drift * 16, tot * 8, ht * 256, layer * 16], axis=2) / 512.0
    return x.astype(np.float64), present.astype(np.float64)


def quantize_weight(w):
    return np.clip(np.round(w * 32), -128, 127) / 32


def hard_sigmoid(z):
    return np.clip(z * 0.25 + 0.5, 0.0, 1.0)


def forward(params, x, mask):
    wx = quantize_weight(params["wx"])
    wh = quantize_weight(params["wh"])
    b = quantize_weight(params["b"])
    wo = quantize_weight(params["wo"])
    bo = quantize_weight(params["bo"])

    count = x.shape[0]
    h = np.zeros((count, UNITS))
    c = np.zeros((count, UNITS))
    cache = []

    for layer in range(LAYERS):
        m = mask[:, layer:layer + 1]
        xt = x[:, layer]
        z = (xt @ wx + h @ wh + b).reshape(count, UNITS, GATES)
        zi, zf, zg, zo = z[:, :, 0], z[:, :, 1], z[:, :, 2], z[:, :, 3]
        i, f, o = hard_sigmoid(zi), hard_sigmoid(zf), hard_sigmoid(zo)
        g = np.clip(zg, -1.0, 1.0)

        # straight-through rounding of c and h
        c_sum = f * c + i * g
        c_new = np.round(np.clip(c_sum, -2.0, C_MAX) * 1024) / 1024
        c_tanh = np.clip(c_new, -1.0, 1.0)
        h_prod = o * c_tanh
        h_new = np.round(np.clip(h_prod, -1.0, H_MAX) * 512) / 512

        cache.append((xt, h, c, z, i, f, o, g, c_sum, c_new, h_prod))
        h = m * h_new + (1 - m) * h
        c = m * c_new + (1 - m) * c

    head = h @ wo + bo
    return head, (cache, h, wx, wh, wo)


def backward(params, x, mask, head_grad, state):
    cache, h_last, wx, wh, wo = state
    grads = {name: np.zeros_like(value) for name, value in params.items()}
    grads["wo"] = h_last.T @ head_grad
    grads["bo"] = np.sum(head_grad, keepdims=True).reshape(params["bo"].shape)
    dh = np.outer(head_grad, wo)
    dc = np.zeros_like(dh)

    for layer in reversed(range(LAYERS)):
        m = mask[:, layer:layer + 1]
        xt, h, c, z, i, f, o, g, c_sum, c_new, h_prod = cache[layer]
        zi, zf, zg, zo = z[:, :, 0], z[:, :, 1], z[:, :, 2], z[:, :, 3]

        dh_new = m * dh
        dc_new = m * dc
        dh_prev = (1 - m) * dh
        dc_prev = (1 - m) * dc

        dh_prod = dh_new * ((h_prod >= -1.0) & (h_prod <= H_MAX))
        c_tanh = np.clip(c_new, -1.0, 1.0)
        do = dh_prod * c_tanh
        dc_new = dc_new + dh_prod * o * (np.abs(c_new) <= 1.0)
        dc_sum = dc_new * ((c_sum >= -2.0) & (c_sum <= C_MAX))

        df = dc_sum * c
        di = dc_sum * g
        dg = dc_sum * i
        dc_prev += dc_sum * f

        dz = np.empty_like(z)
        dz[:, :, 0] = di * 0.25 * (np.abs(zi) < 2.0)
        dz[:, :, 1] = df * 0.25 * (np.abs(zf) < 2.0)
        dz[:, :, 2] = dg * (np.abs(zg) < 1.0)
        dz[:, :, 3] = do * 0.25 * (np.abs(zo) < 2.0)
        dz = dz.reshape(z.shape[0], UNITS * GATES)

        grads["wx"] += xt.T @ dz
        grads["wh"] += h.T @ dz
        grads["b"] += dz.sum(axis=0)
        dh = dh_prev + dz @ wh.T
        dc = dc_prev

    return grads


def loss_grad(head, electron):
    target = electron.astype(np.float64)
    probability = 1.0 / (1.0 + np.exp(-LOGIT_SCALE * head))
    excess = np.maximum(np.abs(head) - HEAD_LIMIT, 0.0)
    loss = -np.mean(target * np.log(probability + 1e-12) + (1 - target) * np.log(1 - probability + 1e-12)) \
        + LIMIT_WEIGHT * np.mean(excess ** 2)
    grad = LOGIT_SCALE * (probability - target) + 2 * LIMIT_WEIGHT * excess * np.sign(head)
    return loss, grad / head.shape[0]


# ============================================================================
# Parameter image
# ============================================================================


def to_image(params):
    def as_bytes(value):
        return np.clip(np.round(value * 32), -128, 127).astype(np.int64)
    weights = np.concatenate([as_bytes(params["wx"]), as_bytes(params["wh"])])
    weights = weights.reshape(4 + UNITS, UNITS, GATES).transpose(1, 0, 2)
    return lul_fixed.pack(weights, as_bytes(params["b"]).reshape(UNITS, GATES),
                          as_bytes(params["wo"]), int(as_bytes(params["bo"])[0]))


def choose_threshold(scores, electron):
    best, best_accuracy = 128, -1.0
    for threshold in range(1, 256):
        accuracy = np.mean(scores[electron] >= threshold) + np.mean(scores[~electron] < threshold)
        if accuracy > best_accuracy:
            best, best_accuracy = threshold, accuracy
    return best


def area_under_curve(scores, electron):
    order = np.argsort(scores, kind="stable")
    ranks = np.empty(len(scores))
    sorted_scores = scores[order]
    ranks[order] = np.arange(1, len(scores) + 1)
    # ties share their mean rank
    for value in np.unique(sorted_scores):
        tied = scores == value
        ranks[tied] = ranks[tied].mean()
    positives = electron.sum()
    negatives = len(scores) - positives
    return (ranks[electron].sum() - positives * (positives + 1) / 2) / (positives * negatives)


# ============================================================================
# Training
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Train the cell and write weights.hex and threshold.txt.")
    parser.add_argument("--out", default=CASES)
    parser.add_argument("--epochs", type=int, default=EPOCHS)
    args = parser.parse_args()

    start = time.time()
    rng = np.random.default_rng(SEED)
    train_set = tracks.roads(rng, TRAIN_ROADS)
    check_set = tracks.roads(rng, CHECK_ROADS)
    x, mask = features(*train_set[1:])
    electron = train_set[0]

    params = {
        "wx": rng.normal(0.0, 0.3, (4, UNITS * GATES)),
        "wh": rng.normal(0.0, 0.2, (UNITS, UNITS * GATES)),
        "b": np.zeros(UNITS * GATES),
        "wo": rng.normal(0.0, 0.3, UNITS),
        "bo": np.zeros(1),
    }
    # forget gates start open
    params["b"].reshape(UNITS, GATES)[:, 1] = 1.0

    moment = {name: np.zeros_like(value) for name, value in params.items()}
    velocity = {name: np.zeros_like(value) for name, value in params.items()}
    updates = 0

    for epoch in range(args.epochs):
        rate = RATE * (0.5 ** (epoch / 8))
        order = rng.permutation(TRAIN_ROADS)
        total = 0.0
        for first in range(0, TRAIN_ROADS, BATCH):
            rows = order[first:first + BATCH]
            head, state = forward(params, x[rows], mask[rows])
            loss, grad = loss_grad(head, electron[rows])
            grads = backward(params, x[rows], mask[rows], grad, state)
            total += loss * len(rows)

            # Adam, then weights are held inside the byte range
            updates += 1
            for name in params:
                moment[name] = 0.9 * moment[name] + 0.1 * grads[name]
                velocity[name] = 0.999 * velocity[name] + 0.001 * grads[name] ** 2
                step = moment[name] / (1 - 0.9 ** updates)
                scale = np.sqrt(velocity[name] / (1 - 0.999 ** updates)) + 1e-8
                params[name] = np.clip(params[name] - rate * step / scale, WEIGHT_MIN, WEIGHT_MAX)
        print(f"epoch {epoch:2d}  loss {total / TRAIN_ROADS:.4f}  {time.time() - start:5.0f} s", flush=True)

    # fixed-point figures
    image = to_image(params)
    train_scores = lul_fixed.score(image, *train_set[1:])
    threshold = choose_threshold(train_scores, electron)
    check_electron = check_set[0]
    check_scores = lul_fixed.score(image, *check_set[1:])
    efficiency = np.mean(check_scores[check_electron] >= threshold)
    pion_pass = np.mean(check_scores[~check_electron] >= threshold)
    saturated = np.mean((check_scores == 0) | (check_scores == 255))

    os.makedirs(args.out, exist_ok=True)
    lul_fixed.write_image(os.path.join(args.out, "weights.hex"), image)
    with open(os.path.join(args.out, "threshold.txt"), "w") as handle:
        handle.write(f"{threshold}\n")

    print(f"threshold          {threshold}")
    print(f"electron eff.      {efficiency:.4f}  (check set, {int(check_electron.sum())} roads)")
    print(f"pion pass rate     {pion_pass:.4f}  (check set, {int((~check_electron).sum())} roads)")
    print(f"AUC                {area_under_curve(check_scores, check_electron):.4f}")
    print(f"mean score e / p   {check_scores[check_electron].mean():.1f} / {check_scores[~check_electron].mean():.1f}")
    print(f"score range        {check_scores.min()} to {check_scores.max()}, saturated {saturated:.4f}")
    print(f"CRC-16             0x{lul_fixed.crc16(image.tobytes()):04X}")


if __name__ == "__main__":
    main()
