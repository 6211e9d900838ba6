#!/usr/bin/env python3
# ============================================================================
# lul_secded_gen.py : Hsiao check-bit table for the SECDED codec
# ============================================================================
"""Print the check-bit row masks of the Hsiao codes that lul_pkg holds for
lul_secded_enc and lul_secded_dec. Columns of weight 3 are taken first, then weight 5, and each
next column is the one that keeps the row weights most even."""

import itertools
import sys

# ============================================================================
# Column choice
# ============================================================================


def hsiao_columns(check_bits, data_bits):
    columns = []
    row_weight = [0] * check_bits
    for weight in (3, 5, 7):
        pool = [c for c in itertools.combinations(range(check_bits), weight)]
        while pool and len(columns) < data_bits:
            best = min(pool, key=lambda c: (sorted((row_weight[r] for r in c), reverse=True), c))
            pool.remove(best)
            columns.append(best)
            for r in best:
                row_weight[r] += 1
        if len(columns) == data_bits:
            return columns, row_weight
    sys.exit(f"no Hsiao code for {data_bits} data bits and {check_bits} check bits")


def row_masks(check_bits, data_bits):
    columns, row_weight = hsiao_columns(check_bits, data_bits)
    masks = [0] * check_bits
    for bit, column in enumerate(columns):
        for r in column:
            masks[r] |= 1 << bit
    return masks, row_weight


# ============================================================================
# Output
# ============================================================================


def main():
    for data_bits, check_bits in ((64, 8), (32, 7)):
        masks, row_weight = row_masks(check_bits, data_bits)
        digits = data_bits // 4
        print(f"// ({data_bits + check_bits},{data_bits}), row weights {row_weight}")
        for r in reversed(range(check_bits)):
            print(f"  {data_bits}'h{masks[r]:0{digits}x},")
        print()


if __name__ == "__main__":
    main()
