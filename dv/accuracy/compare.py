#!/usr/bin/env python3
# ============================================================================
# compare.py : fixed-point scores against the ONNX float cell
# ============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lul_fixed  # noqa: E402
import onnx_cell  # noqa: E402

REPO = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases")
BUILD = os.path.join(REPO, "build", "model")

SCORE_TOLERANCE = 2       # in units of 1/256
SCORE_TARGET    = 0.99
DECISION_TARGET = 0.995


def read_scores(path, count):
    scores = np.full(count, -1, dtype=np.int64)
    decisions = np.full(count, -1, dtype=np.int64)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 3:
                raise ValueError(f"{path}:{number}: expected <index> <score> <decision>")
            index, score, decision = (int(field) for field in fields)
            if not 0 <= index < count or scores[index] >= 0:
                raise ValueError(f"{path}:{number}: index {index} out of range or repeated")
            if not 0 <= score <= 255 or decision not in (0, 1):
                raise ValueError(f"{path}:{number}: bad score or decision")
            scores[index], decisions[index] = score, decision
    missing = np.nonzero(scores < 0)[0]
    if missing.size:
        raise ValueError(f"{path}: {missing.size} roads have no score, first {missing[0]}")
    return scores, decisions


def main():
    parser = argparse.ArgumentParser(description="Check scores against the float cell.")
    parser.add_argument("--roads", default=os.path.join(BUILD, "roads.txt"))
    parser.add_argument("--kinds", default=None, help="kinds file, default beside the roads file")
    parser.add_argument("--scores", default=os.path.join(BUILD, "scores.txt"))
    parser.add_argument("--weights", default=os.path.join(CASES, "weights.hex"))
    parser.add_argument("--threshold", default=os.path.join(CASES, "threshold.txt"))
    parser.add_argument("--fixed", action="store_true",
                        help="take the scores from lul_fixed.py instead of a scores file")
    args = parser.parse_args()

    image = lul_fixed.read_image(args.weights)
    with open(args.threshold) as handle:
        threshold = int(handle.read().split()[0])
    present, drift, tot, ht = lul_fixed.read_roads(args.roads)
    count = present.shape[0]
    if count == 0:
        print("no roads")
        return 1

    if args.fixed:
        scores, decisions = lul_fixed.score(image, present, drift, tot, ht, threshold)
        source = "lul_fixed.py"
    else:
        try:
            scores, decisions = read_scores(args.scores, count)
        except (OSError, ValueError) as error:
            print(f"FAIL: {error}")
            return 1
        source = args.scores

    reference = onnx_cell.run(onnx_cell.build(image), present, drift, tot, ht) * 256.0
    reference_decisions = (reference >= threshold).astype(np.int64)

    # every miss is listed
    error = scores - reference
    score_miss = np.abs(error) > SCORE_TOLERANCE
    decision_miss = decisions != reference_decisions
    for index in np.nonzero(score_miss | decision_miss)[0]:
        kinds = []
        if score_miss[index]:
            kinds.append("score")
        if decision_miss[index]:
            kinds.append("decision")
        print(f"miss {index:6d}  score {scores[index]:3d}  float {reference[index]:8.3f}  "
              f"decision {decisions[index]} float {reference_decisions[index]}  ({', '.join(kinds)})")

    score_fraction = 1.0 - score_miss.mean()
    decision_fraction = 1.0 - decision_miss.mean()
    print(f"roads              {count} from {source}, threshold {threshold}")
    print(f"score error        mean {error.mean():+.3f}  rms {np.sqrt(np.mean(error ** 2)):.3f}  "
          f"max |{np.abs(error).max():.3f}|")
    print(f"scores within {SCORE_TOLERANCE}    {score_fraction:.5f}  (target {SCORE_TARGET})")
    print(f"decisions agree    {decision_fraction:.5f}  (target {DECISION_TARGET})")

    kinds_path = args.kinds or os.path.join(os.path.dirname(args.roads), "kinds.txt")
    if os.path.exists(kinds_path):
        electron = lul_fixed.read_kinds(kinds_path)
        if electron.size == count:
            print(f"electron eff.      {np.mean(decisions[electron] == 1):.4f}")
            print(f"pion pass rate     {np.mean(decisions[~electron] == 1):.4f}")

    passed = score_fraction >= SCORE_TARGET and decision_fraction >= DECISION_TARGET
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
