#!/usr/bin/env python3
"""False-match rate of the sync marks over random data, for each mark tolerance.

Usage: mark_false_match.py [--max-tol N]
Counts, over every sequence of sm_len + 2 random bits, the level windows that
the sync search would take for SM1 or SM2 with at most sync_tol level
mismatches. The result is the chance that one search position over random data
matches, and the expected false matches over the data field of one sector.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_model, top_vectors  # noqa: E402


def mismatch_counts(zone, glb, which):
    """Mismatches of every random level window against the mark's expected levels."""
    n = glb["sm_len"]
    expected = np.array(acq_model.mark_expectation(zone, glb, which))
    g = (zone["g0"], zone["g1"], zone["g2"])
    count = 1 << (n + 2)
    bits = (np.arange(count)[:, None] >> np.arange(n + 2)[None, :]) & 1
    # Level j takes bit j as the newest and j+2 as the oldest, as mark_expectation does
    levels = np.zeros((count, n), dtype=int)
    for j in range(n):
        total = (np.where(bits[:, j] == 1, g[0], -g[0])
                 + np.where(bits[:, j + 1] == 1, g[1], -g[1])
                 + np.where(bits[:, j + 2] == 1, g[2], -g[2]))
        total &= 0x7F
        levels[:, j] = np.where(total & 0x40, total - 128, total)
    return (levels != expected[None, :]).sum(axis=1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--max-tol", type=int, default=5)
    args = parser.parse_args()
    zone = top_vectors.default_zone(8)
    glb = top_vectors.default_glb()
    positions = 36864
    print(f"mark_false_match: sm_len {glb['sm_len']}, target {zone['g0']}, {zone['g1']}, "
          f"{zone['g2']}, {positions} search positions a sector", flush=True)
    for which in (1, 2):
        misses = mismatch_counts(zone, glb, which)
        for tol in range(args.max_tol + 1):
            rate = float(np.mean(misses <= tol))
            print(f"mark_false_match: SM{which} sync_tol {tol}: {rate:.3e} a position, "
                  f"{rate * positions:.3g} a sector of data", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
