"""Layered offset min-sum decoder in real arithmetic."""

import functools

import numpy as np

from model import code

EXT_MAX = 31.0


@functools.lru_cache(maxsize=None)
def layer_index():
    """Per block row, the flat APP index of every edge, shape (circulants, 256).

    Row k of a layer's array addresses rot(app[c_k], s_k), so check i of the
    layer reads bit (i + s_k) mod 256 of column c_k.
    """
    rows = [[] for _ in range(code.BLOCK_ROWS)]
    for row, column, shift in code.edges():
        rows[row].append((column, shift))
    check = np.arange(code.CIRC)
    layers = []
    for row in rows:
        edges = sorted(row)
        layers.append(np.array([column * code.CIRC + (check + shift) % code.CIRC
                                for column, shift in edges], dtype=np.int64))
    return layers


def messages(min1, min2, first, sign, edge_sign, offset):
    """Check messages of one layer from the two minima, the first index and the signs."""
    position = np.arange(edge_sign.shape[0])[:, None]
    magnitude = np.where(position == first[None, :], min2[None, :], min1[None, :])
    magnitude = np.maximum(magnitude - offset, 0.0)
    return np.where(sign[None, :] != edge_sign, -magnitude, magnitude)


def decode(chn, iter_local, offset):
    """Decode one sector from 36,864 real channel LLRs.

    Returns the extrinsic LLRs (APP minus channel, held to the write-back's
    symmetric limit of 31), the 32,768 information decisions, the local
    iterations made and the convergence flag computed from the final decisions.
    """
    chn = np.asarray(chn, dtype=np.float64).reshape(-1)
    app = chn.copy()
    layers = layer_index()
    stored = [None] * len(layers)
    limit = max(int(iter_local), 1)

    iterations = 0
    for iteration in range(1, limit + 1):
        satisfied = True
        changed = False
        for number, index in enumerate(layers):
            # Read the layer and take the old messages off
            a = app[index]
            if stored[number] is None:
                q = a.copy()
            else:
                q = a - messages(*stored[number], offset)

            # Find the two minima, the first index and the signs
            magnitude = np.abs(q)
            edge_sign = q < 0
            first = np.argmin(magnitude, axis=0)
            checks = np.arange(q.shape[1])
            min1 = magnitude[first, checks]
            masked = magnitude.copy()
            masked[first, checks] = np.inf
            min2 = masked.min(axis=0)
            sign = np.logical_xor.reduce(edge_sign, axis=0)
            stored[number] = (min1, min2, first, sign, edge_sign)

            # Add the new messages and write the layer back
            a_new = q + messages(min1, min2, first, sign, edge_sign, offset)
            hard = a < 0
            if np.logical_xor.reduce(hard, axis=0).any():
                satisfied = False
            if ((a_new < 0) != hard).any():
                changed = True
            app[index] = a_new

        iterations = iteration
        if satisfied and not changed:
            break

    decisions = (app < 0).astype(np.uint8)
    return {
        "ext": np.clip(app - chn, -EXT_MAX, EXT_MAX),
        "info": decisions[:code.INFO_BITS],
        "local_iters": iterations,
        "converged": code.is_codeword(decisions),
    }
