"""Windowed soft-output Viterbi detector model, bit-exact to the detector specification."""

import numpy as np

from . import code

STATES = 16
PATTERNS = 32
HISTORY = 45
WARMUP = 48
LATENCY = 48
EQ_W = 7
BM_MAX = 8191
REL_MAX = 63
LLR_MAX = 31
START_METRIC = 16384
SAMPLE_BITS = code.SLOT_BITS


def wrap(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def target_level(g0, g1, g2, bits):
    """Level of three NRZ bits (bit 2 the newest) through the target, 7-bit two's complement."""
    total = ((g0 if bits & 4 else -g0) + (g1 if bits & 2 else -g1) + (g2 if bits & 1 else -g2))
    return wrap(total, EQ_W)


def levels(target):
    g0, g1, g2 = target
    return np.array([target_level(g0, g1, g2, j) for j in range(8)], dtype=np.int64)


def release_tables():
    """Per-pattern tables of this release: no prediction or bias, inverse variance 64/1024."""
    return {
        "c1": np.zeros(PATTERNS, dtype=np.int64),
        "c2": np.zeros(PATTERNS, dtype=np.int64),
        "bias": np.zeros(PATTERNS, dtype=np.int64),
        "ivar": np.full(PATTERNS, 64, dtype=np.int64),
        "logvar": np.zeros(PATTERNS, dtype=np.int64),
    }


def postamble_bits(count=code.POST_BITS):
    return code.tone(count)


def det_bits_to_samples(bits, target, sm_tail=0):
    """Clean samples of a codeword and its postamble; bits before bit 0 come from sm_tail."""
    bits = np.asarray(bits, dtype=np.int64)
    if bits.size == code.CODE_BITS:
        bits = np.concatenate([bits, postamble_bits()])
    before = np.array([(sm_tail >> 1) & 1, sm_tail & 1], dtype=np.int64)
    full = np.concatenate([before, bits])
    index = (full[2:] << 2) | (full[1:-1] << 1) | full[:-2]
    return levels(target)[index]


def _branch_metrics(y, er, lam, lvl, tables, engines, fixed):
    # Metrics of every branch pattern at every step of every engine
    seg = code.CODE_BITS // engines
    steps = seg + 2 * WARMUP
    b0 = np.arange(engines, dtype=np.int64) * seg
    k = b0[:, None] - WARMUP + np.arange(steps, dtype=np.int64)[None, :]
    kc = np.clip(k, 0, SAMPLE_BITS - 1)
    first = np.maximum(b0 - WARMUP, 0)[:, None]
    p = np.arange(PATTERNS)
    p4 = (p >> 4) & 1

    n0 = y[kc][..., None] - lvl[p >> 2][None, None, :]
    noise = []
    for back, lvl_index in ((1, (p >> 1) & 7), (2, p & 7)):
        kb = k - back
        kbc = np.clip(kb, 0, SAMPLE_BITS - 1)
        usable = (kb >= first) & ~er[kbc]
        noise.append(np.where(usable[..., None], y[kbc][..., None] - lvl[lvl_index][None, None, :], 0))
    n1, n2 = noise

    if fixed:
        pred = (tables["c1"] * n1 + tables["c2"] * n2 + 16) >> 5
        e = np.clip(n0 - pred - tables["bias"], -127, 127)
        t = (e * e * tables["ivar"]) >> 10
    else:
        pred = (tables["c1"] * n1 + tables["c2"] * n2) / 32.0
        e = n0 - pred - tables["bias"]
        t = e * e * tables["ivar"] / 1024.0
    s_term = np.where(er[kc][..., None], 0, t + tables["logvar"])

    in_code = (k >= 0) & (k < code.CODE_BITS)
    lam_k = np.where(in_code, lam[np.clip(k, 0, code.CODE_BITS - 1)], 0)
    prior = np.where(p4[None, None, :] == 1, np.maximum(lam_k, 0)[..., None],
                     np.maximum(-lam_k, 0)[..., None])
    bm = s_term + prior
    if fixed:
        bm = np.minimum(bm, BM_MAX)

    # Tie the postamble steps to the known pattern
    post = k >= code.CODE_BITS
    post_bit = (((k - code.CODE_BITS) % 4) < 2).astype(np.int64)
    off_pattern = post[..., None] & (p4[None, None, :] != post_bit[..., None])
    big = BM_MAX if fixed else 1.0e9
    bm = np.where(off_pattern, big, bm)
    return k, bm


def det_pass(samples, erasures, prior, target, sm_tail, global_iter, engines,
             tables=None, fixed=True):
    """One detector pass over a slot; returns the 36,864 channel LLRs.

    samples are the 36,928 signed 7-bit equalized samples (data field and
    postamble), erasures their flags, prior the decoder's extrinsic LLRs
    (ignored when global_iter is 0). With fixed=False the same algorithm runs
    in floating point: no rounding, clipping or reliability limit.
    """
    if tables is None:
        tables = release_tables()
    dtype = np.int64 if fixed else np.float64
    y = np.asarray(samples, dtype=np.int64)
    er = np.asarray(erasures, dtype=bool)
    if global_iter and prior is not None:
        lam = np.asarray(prior, dtype=dtype).reshape(-1)
    else:
        lam = np.zeros(code.CODE_BITS, dtype=dtype)
    lvl = levels(target)
    k, bm = _branch_metrics(y, er, lam, lvl, tables, engines, fixed)
    bm = bm.astype(dtype)
    steps = k.shape[1]

    # Start metrics and histories
    pm = np.zeros((engines, STATES), dtype=dtype)
    start = ((sm_tail & 1) << 3) | (((sm_tail >> 1) & 1) << 2) | (((sm_tail >> 2) & 1) << 1) \
        | ((sm_tail >> 3) & 1)
    pm[0, :] = START_METRIC
    pm[0, start] = 0
    hist_h = np.zeros((engines, STATES, HISTORY), dtype=np.uint8)
    hist_r = np.zeros((engines, STATES, HISTORY), dtype=np.uint8 if fixed else dtype)
    rel_max = REL_MAX if fixed else np.inf

    s = np.arange(STATES)
    pred0 = (s & 7) << 1
    pat0 = s << 1
    pat1 = pat0 | 1
    rows = np.arange(engines)[:, None]
    engine_index = np.arange(engines)
    llr = np.zeros(code.CODE_BITS, dtype=dtype)

    # Keep each history as a ring: entry j sits at (head - j) mod 45
    head = 0
    for i in range(steps):
        bmi = bm[:, i, :]
        c0 = pm[:, pred0] + bmi[:, pat0]
        c1 = pm[:, pred0 | 1] + bmi[:, pat1]
        d = c1 < c0
        new_pm = np.where(d, c1, c0)
        delta = np.minimum(np.abs(c0 - c1), rel_max).astype(hist_r.dtype)

        # Hagenauer update along the survivor
        q = pred0[None, :] | d
        o = q ^ 1
        hq = hist_h[rows, q]
        rq = hist_r[rows, q]
        new_r = np.where(hq != hist_h[rows, o], np.minimum(rq, delta[..., None]), rq)
        new_head = (head + 1) % HISTORY
        hq[:, :, new_head] = d
        new_r[:, :, new_head] = delta

        # Leave engine 0 untouched before codeword bit 0
        live = k[:, i] >= 0
        if live.all():
            pm, hist_h, hist_r, head = new_pm, hq, new_r, new_head
        else:
            # Only engine 0 idles here; roll its ring so the heads stay shared
            keep_h = np.roll(hist_h, 1, axis=2)
            keep_r = np.roll(hist_r, 1, axis=2)
            pm = np.where(live[:, None], new_pm, pm)
            hist_h = np.where(live[:, None, None], hq, keep_h)
            hist_r = np.where(live[:, None, None], new_r, keep_r)
            head = new_head

        # Emit the oldest entry of the best state
        if i >= 2 * WARMUP:
            oldest = (head + 1) % HISTORY
            best = np.argmin(pm, axis=1)
            hb = hist_h[engine_index, best, oldest]
            rel = hist_r[engine_index, best, oldest].astype(dtype)
            b = k[:, i] - LATENCY
            total = np.where(hb == 0, rel, -rel)
            out = total - lam[b]
            if fixed:
                out = np.clip(out, -LLR_MAX, LLR_MAX)
            llr[b] = out
    return llr


def sample_words(samples, erasures):
    """Slot sample memory: {erasure, sample[6:0]} bytes, 32 to a 256-bit word."""
    byte = (np.asarray(samples, dtype=np.int64) & 0x7F) | (np.asarray(erasures, dtype=np.int64) << 7)
    return byte.reshape(-1, 32)
