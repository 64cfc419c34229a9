#!/usr/bin/env python3
"""Dead-pattern summation lower bound on the block error rate of the product code."""
import argparse
import re
import sys
from math import comb

import numpy as np

ROWS = 1016
COLS = 1023
VZ = 154
ROW0_COLS = COLS - VZ

# Minimal dead patterns up to weight 20: (rows, columns, weight, fillings of one grid)
CLASSES = [
    ("4x4 full", 4, 4, 16, 1),
    ("5x5, four per row and column", 5, 5, 20, 120),
]


def count_patterns(rows, cols, fill):
    """Patterns of a class that avoid the virtual zeros (row 0, columns 0..153)."""
    without_row0 = comb(ROWS - 1, rows) * comb(COLS, cols) * fill
    if rows == 4:
        with_row0 = comb(ROWS - 1, rows - 1) * comb(ROW0_COLS, cols)
    else:
        # row 0 misses one column of the grid: all five real, or it misses the one virtual column
        with_row0 = comb(ROWS - 1, rows - 1) * (comb(ROW0_COLS, 5) * 120 + VZ * comb(ROW0_COLS, 4) * 24)
    return without_row0 + with_row0


def entries(rows, i, j):
    """Most bits a pattern of the class can have in i of its rows and j of its columns."""
    if rows == 4:
        return i * j
    # every row of a 5x5 pattern misses one column, and the misses are distinct columns
    return i * j - max(0, i + j - 5)


def pair_excess(ber):
    """Upper bound of the Bonferroni pair term, summed over every unordered pair of counted patterns."""
    total = 0.0
    for _, ax, bx, wx, _ in CLASSES:
        nx = count_patterns(ax, bx, 1 if ax == 4 else 120)
        for _, ay, by, wy, fy in CLASSES:
            acc = 0.0
            for i in range(0, min(ax, ay) + 1):
                for j in range(0, min(bx, by) + 1):
                    grids = comb(ax, i) * comb(ROWS - ax, ay - i) * comb(bx, j) * comb(COLS - bx, by - j)
                    if grids == 0:
                        continue
                    shared = min(entries(ax, i, j), entries(ay, i, j))
                    if (ax, bx) == (ay, by) == (i, j):
                        # the other fillings of the same grid differ in at least two rows
                        acc += (fy - 1) * ber ** (wx + wy - (shared - 2))
                    else:
                        acc += grids * fy * ber ** (wx + wy - shared)
            total += nx * acc
    return total / 2.0


def bound(ber):
    first = sum(count_patterns(a, b, f) * ber ** w for _, a, b, w, f in CLASSES)
    return max(first - pair_excess(ber), 0.0)


def terms(ber):
    return [(name, count_patterns(a, b, f), count_patterns(a, b, f) * ber ** w) for name, a, b, w, f in CLASSES]


def check(log_path):
    pattern = re.compile(r"^measured ber=(\S+) blocks=(\d+) block_errors=(\d+)")
    rows = []
    with open(log_path) as fh:
        for line in fh:
            m = pattern.match(line)
            if m:
                rows.append((float(m.group(1)), int(m.group(2)), int(m.group(3))))
    if len(rows) < 2:
        print("bound-check: FAIL (found %d BERs with block errors, need 2)" % len(rows))
        return 1
    bad = 0
    print("  %-12s %-8s %-12s %-12s %-12s" % ("BER", "blocks", "errors", "measured", "bound"))
    for ber, blocks, errors in rows[:2]:
        rate = errors / blocks
        low = bound(ber)
        bad += rate < low
        print("  %-12.5e %-8d %-12d %-12.4e %-12.4e" % (ber, blocks, errors, rate, low))
    if bad:
        print("bound-check: FAIL (measured block error rate below the dead-pattern bound)")
        return 1
    print("bound-check: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", metavar="LOG", help="compare the measured rates of a threshold scan log")
    parser.add_argument("--ber", type=float, nargs="*", default=list(np.arange(1e-3, 5.01e-3, 0.5e-3)))
    args = parser.parse_args()
    if args.check:
        return check(args.check)
    for ber in args.ber:
        parts = ", ".join("%s %.3e" % (name, value) for name, _, value in terms(ber))
        print("ber %.3e  bound %.4e  (%s; pair term %.1e)" % (ber, bound(ber), parts, pair_excess(ber)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
