"""Layered offset min-sum decoder model, bit-exact to the decoder specification."""

import numpy as np

from . import code

CIRC = code.CIRC
APP_W = 8
LLR_W = 6
MAG_MAX = 15


def sat(x, bits):
    limit = (1 << (bits - 1)) - 1
    return np.clip(x, -limit, limit)


def hard(x):
    return (np.asarray(x) < 0).astype(np.uint8)


def layers():
    """Per block row, the (column, shift) pairs in column order."""
    rows = [[] for _ in range(code.BLOCK_ROWS)]
    for r, c, s in code.edges():
        rows[r].append((c, s))
    return [sorted(row) for row in rows]


def _message(min1, min2, idx, tsign, esign, offset):
    # Rebuild every edge's message of one layer from its compressed form
    k = np.arange(esign.shape[0])[:, None]
    mag = np.where(k == idx[None, :], min2[None, :], min1[None, :])
    m = np.maximum(mag - offset, 0)
    negative = (tsign[None, :] ^ esign).astype(bool)
    return np.where(negative, -m, m)


def _check_update(q, fixed):
    # Two minima, first index, sign product and edge signs of one layer
    if fixed:
        mq = np.minimum(np.abs(q), MAG_MAX)
    else:
        mq = np.abs(q)
    sq = hard(q)
    idx = np.argmin(mq, axis=0)
    cols = np.arange(q.shape[1])
    min1 = mq[idx, cols]
    masked = mq.copy()
    masked[idx, cols] = np.iinfo(np.int64).max if fixed else np.inf
    min2 = masked.min(axis=0)
    tsign = np.bitwise_xor.reduce(sq, axis=0)
    return min1, min2, idx, tsign, sq


def decode(chn, iter_local, offset, fixed=True, trace=None):
    """Decode one sector.

    chn is a (144, 256) array of channel LLRs. With fixed=True every
    saturation of the specification is applied; with fixed=False the same
    schedule runs in floating point with no clipping (chn and offset are then
    real). If trace is a list, one dictionary per iteration is appended.
    """
    dtype = np.int64 if fixed else np.float64
    chn = np.asarray(chn, dtype=dtype).reshape(code.BLOCK_COLS, CIRC)
    limit = max(int(iter_local), 1)
    plan = layers()
    app = chn.copy()
    state = [None] * len(plan)
    clip = (lambda x, bits: sat(x, bits)) if fixed else (lambda x, bits: x)

    iterations = 0
    for n in range(1, limit + 1):
        all_satisfied = True
        changed = False
        for r, row in enumerate(plan):
            cols = [c for c, _ in row]
            shifts = [s for _, s in row]

            # Read and rotate the layer's columns
            a = np.stack([code.rotate(app[c], s) for c, s in row])

            # Take the old messages off
            if state[r] is None:
                r_old = np.zeros_like(a)
            else:
                r_old = _message(*state[r], offset)
            q = clip(a - r_old, APP_W)

            # Update the check and rebuild the messages
            state[r] = _check_update(q, fixed)
            r_new = _message(*state[r], offset)
            a_new = clip(q + r_new, APP_W)

            # Gather the termination flags
            if np.bitwise_xor.reduce(hard(a), axis=0).any():
                all_satisfied = False
            if (hard(a_new) != hard(a)).any():
                changed = True

            # Write the columns back unrotated
            for k, (c, s) in enumerate(zip(cols, shifts)):
                app[c] = np.roll(a_new[k], s)

        iterations = n
        if trace is not None:
            decisions = hard(app)
            trace.append({
                "iteration": n,
                "satisfied": all_satisfied,
                "changed": changed,
                "codeword": code.is_codeword(decisions.reshape(-1)),
            })
        if all_satisfied and not changed:
            break

    # Write back extrinsics and decisions
    if fixed:
        ext = sat(app - chn, LLR_W)
    else:
        ext = app - chn
    decisions = hard(app)
    converged = code.is_codeword(decisions.reshape(-1))
    return {
        "ext": ext,
        "app": app,
        "decisions": decisions[: code.INFO_COLS],
        "local_iters": iterations,
        "converged": bool(converged),
    }
