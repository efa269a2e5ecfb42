"""Noise-predictive soft-output Viterbi detector model, bit-exact to the detector chapter."""

import math

import numpy as np

from . import code

STATES = 16
PATTERNS = 32
LEVELS = 8
HISTORY = 45
WARMUP = 48
LATENCY = 48
EQ_W = 7
BM_MAX = 16383
REL_MAX = 63
LLR_MAX = 31
ERR_MAX = 255
START_METRIC = 16384
SAMPLE_BITS = code.SLOT_BITS

# Eighths of a sample step (noise, levels, biases) and of an LLR step (metrics)
UNIT = 8

# Pass-set formats and the values of a detector without prediction
IVAR_ONE = 4096
TERM_SHIFT = 15
IVAR_UNIT = 256
IVAR_MAX = 4095
LOGVAR_MAX = 127
L_MAX = 511
BIAS_MAX = 1023
C_MAX = 31

# Running-set limits
LEVEL_LIMITS = (-16384, 16383)
COEF_LIMITS = (-32768, 32767)
VAR_LIMITS = (16, 65535)
LEVEL_FRAC = 8
LEVEL_SHIFT = 5
COEF_SHIFT = 10
OFFSET_SHIFT = 5
LN2_512 = 355
STAT_FIRST = 4


def _round_half_up(value):
    return int(math.floor(value + 0.5))


R_TABLE = np.array([_round_half_up(2**17 / (33 + 2 * f)) for f in range(16)], dtype=np.int64)
G_TABLE = np.array([_round_half_up(256 * math.log2((33 + 2 * f) / 32)) for f in range(16)],
                   dtype=np.int64)


def wrap(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def target_level(g0, g1, g2, bits):
    """Level of three NRZ bits (bit 2 the newest) through the target, 7-bit two's complement."""
    total = ((g0 if bits & 4 else -g0) + (g1 if bits & 2 else -g1) + (g2 if bits & 1 else -g2))
    return wrap(total, EQ_W)


def levels(target):
    """Target levels in sample steps, as the samples and det_level carry them."""
    g0, g1, g2 = target
    return np.array([target_level(g0, g1, g2, j) for j in range(LEVELS)], dtype=np.int64)


def pass_levels(target):
    """Target levels as a pass set holds them, in eighths of a sample step."""
    return UNIT * levels(target)


def release_tables():
    """Per-pattern tables with no prediction: inverse variance 256/4096, no bias."""
    return {
        "c1": np.zeros(PATTERNS, dtype=np.int64),
        "c2": np.zeros(PATTERNS, dtype=np.int64),
        "bias": np.zeros(PATTERNS, dtype=np.int64),
        "ivar": np.full(PATTERNS, IVAR_UNIT, dtype=np.int64),
        "logvar": np.zeros(PATTERNS, dtype=np.int64),
    }


def inverse_variance(var, llr_scale):
    """ivar and logvar of running variances (units of 1/16), with no divider."""
    var = np.asarray(var, dtype=np.int64)
    exponent = np.array([int(v).bit_length() - 1 for v in var.reshape(-1)],
                        dtype=np.int64).reshape(var.shape)
    frac = (var >> (exponent - 4)) & 0xF
    ivar = np.minimum((llr_scale * R_TABLE[frac]) >> (exponent - 1), IVAR_MAX)
    logvar = np.minimum((llr_scale * ((exponent - 4) * 256 + G_TABLE[frac]) * LN2_512
                         + (1 << 16)) >> 17, LOGVAR_MAX)
    return ivar, logvar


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
    # Metrics of every branch pattern at every step of every engine, in eighths of an LLR
    # step when fixed and in LLR steps otherwise
    seg = code.CODE_BITS // engines
    steps = seg + 2 * WARMUP
    b0 = np.arange(engines, dtype=np.int64) * seg
    k = b0[:, None] - WARMUP + np.arange(steps, dtype=np.int64)[None, :]
    kc = np.clip(k, 0, SAMPLE_BITS - 1)
    first = np.maximum(b0 - WARMUP, 0)[:, None]
    p = np.arange(PATTERNS)
    p4 = (p >> 4) & 1

    # Take the noise in eighths when fixed and in sample steps otherwise
    if fixed:
        y = UNIT * y
    else:
        y = y.astype(np.float64)
        lvl = lvl / UNIT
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
        e = np.clip(n0 - pred - tables["bias"], -ERR_MAX, ERR_MAX)
        t = (e * e * tables["ivar"]) >> TERM_SHIFT
        s_term = t + tables["logvar"]
        prior_weight = UNIT
    else:
        pred = (tables["c1"] * n1 + tables["c2"] * n2) / 32.0
        e = n0 - pred - tables["bias"] / UNIT
        t = e * e * tables["ivar"] / IVAR_ONE
        s_term = t + tables["logvar"] / UNIT
        prior_weight = 1
    s_term = np.where(er[kc][..., None], 0, s_term)

    in_code = (k >= 0) & (k < code.CODE_BITS)
    lam_k = np.where(in_code, lam[np.clip(k, 0, code.CODE_BITS - 1)], 0)
    prior = prior_weight * np.where(p4[None, None, :] == 1, np.maximum(lam_k, 0)[..., None],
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


def _trellis(y, er, lam, lvl, tables, sm_tail, engines, fixed=True):
    """Run every engine over its window; returns the channel LLRs and the hard decisions."""
    dtype = np.int64 if fixed else np.float64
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

    s = np.arange(STATES)
    pred0 = (s & 7) << 1
    pred1 = pred0 | 1
    rows = np.arange(engines)[:, None]
    engine_index = np.arange(engines)
    llr = np.zeros(code.CODE_BITS, dtype=dtype)
    hard = np.zeros(code.CODE_BITS, dtype=np.int64)

    # Branch patterns s << 1 and (s << 1) | 1 into each state s
    bm_even = bm[:, :, 0::2]
    bm_odd = bm[:, :, 1::2]

    # Oldest entry of the best state in every step that emits
    emit_first = 2 * WARMUP
    best_h = np.zeros((max(steps - emit_first, 0), engines), dtype=hist_h.dtype)
    best_r = np.zeros((max(steps - emit_first, 0), engines), dtype=hist_r.dtype)

    # Steps in which every engine has reached codeword bit 0
    every_live = (k >= 0).all(axis=0)

    # Keep each history as a ring: entry j sits at (head - j) mod 45
    head = 0
    for i in range(steps):
        c0 = pm[:, pred0] + bm_even[:, i, :]
        c1 = pm[:, pred1] + bm_odd[:, i, :]
        d = c1 < c0
        new_pm = np.where(d, c1, c0)
        if fixed:
            delta = np.minimum(np.abs(c0 - c1) >> 3, REL_MAX).astype(hist_r.dtype)
        else:
            delta = np.abs(c0 - c1)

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
        if every_live[i]:
            pm, hist_h, hist_r, head = new_pm, hq, new_r, new_head
        else:
            # Only engine 0 idles here; roll its ring so the heads stay shared
            live = k[:, i] >= 0
            keep_h = np.roll(hist_h, 1, axis=2)
            keep_r = np.roll(hist_r, 1, axis=2)
            pm = np.where(live[:, None], new_pm, pm)
            hist_h = np.where(live[:, None, None], hq, keep_h)
            hist_r = np.where(live[:, None, None], new_r, keep_r)
            head = new_head

        # Take the oldest entry of the best state
        if i >= emit_first:
            oldest = (head + 1) % HISTORY
            best = np.argmin(pm, axis=1)
            best_h[i - emit_first] = hist_h[engine_index, best, oldest]
            best_r[i - emit_first] = hist_r[engine_index, best, oldest]

    # Emit every step's entry, each engine at its own bits
    b = (k[:, emit_first:] - LATENCY).T
    rel = best_r.astype(dtype)
    total = np.where(best_h == 0, rel, -rel)
    out = total - lam[b]
    if fixed:
        out = np.clip(out, -LLR_MAX, LLR_MAX)
    llr[b] = out
    hard[b] = best_h
    return llr, hard


def _inputs(samples, erasures, prior, global_iter, dtype=np.int64):
    y = np.asarray(samples, dtype=np.int64)
    er = np.asarray(erasures, dtype=bool)
    if global_iter and prior is not None:
        lam = np.asarray(prior, dtype=dtype).reshape(-1)
    else:
        lam = np.zeros(code.CODE_BITS, dtype=dtype)
    return y, er, lam


def det_pass(samples, erasures, prior, target, sm_tail, global_iter, engines,
             tables=None, fixed=True):
    """One pass of the detector with every detector zone field zero.

    samples are the 36,928 signed 7-bit equalized samples (data field and
    postamble), erasures their flags, prior the decoder's extrinsic LLRs
    (ignored when global_iter is 0). tables are in the pass set's formats.
    With fixed=False the same algorithm runs in floating point, in sample
    steps and LLR steps: no rounding, clipping or reliability limit.
    """
    if tables is None:
        tables = release_tables()
    y, er, lam = _inputs(samples, erasures, prior, global_iter,
                         np.int64 if fixed else np.float64)
    llr, _ = _trellis(y, er, lam, pass_levels(target), tables, sm_tail, engines, fixed)
    return llr


def statistics(y, er, hard, pass_set, var, engines):
    """Sums of one first pass over every engine's own decisions."""
    seg = code.CODE_BITS // engines
    b = np.arange(code.CODE_BITS, dtype=np.int64)
    b = b[(b % seg) >= STAT_FIRST]
    b = b[~er[b] & ~er[b - 1] & ~er[b - 2]]
    p = (hard[b] << 4) | (hard[b - 1] << 3) | (hard[b - 2] << 2) | (hard[b - 3] << 1) | hard[b - 4]
    lvl = pass_set["level"]
    n0 = UNIT * y[b] - lvl[p >> 2]
    n1 = UNIT * y[b - 1] - lvl[(p >> 1) & 7]
    n2 = UNIT * y[b - 2] - lvl[p & 7]
    pred = (pass_set["c1"][p] * n1 + pass_set["c2"][p] * n2 + 16) >> 5
    e = np.clip(n0 - pred - pass_set["bias"][p], -ERR_MAX, ERR_MAX)
    return {
        "SL": _sum_by(p >> 2, n0, LEVELS),
        "S1": _sum_by(p, e * n1, PATTERNS),
        "S2": _sum_by(p, e * n2, PATTERNS),
        "SB": _sum_by(p, e, PATTERNS),
        "SV": _sum_by(p, e * e - 4 * var[p], PATTERNS),
        "count": np.bincount(p, minlength=PATTERNS),
    }


def _rounded(value, shift, top):
    # Round halves up to the pass set's step, and keep the top running values in its width
    return np.minimum((value + (1 << (shift - 1))) >> shift, top)


def _sum_by(index, values, size):
    # Exact integer sums per bin
    out = np.zeros(size, dtype=np.int64)
    np.add.at(out, index, values.astype(np.int64))
    return out


DETECTOR_FIELDS = ("det_var_init", "det_mu_coef", "det_mu_level", "det_mu_var", "det_llr_scale",
                   "det_np_enable", "det_level_adapt")


def _complete(desc):
    # Give a descriptor without detector fields the values of a fixed detector
    full = dict(desc)
    for name in DETECTOR_FIELDS:
        full.setdefault(name, 0)
    if "det_level" not in full:
        full["det_level"] = [target_level(full["target_g0"], full["target_g1"],
                                          full["target_g2"], j) for j in range(LEVELS)]
    return full


def pass_set(source, desc):
    """Pass set of a pass from its source set and its own descriptor."""
    if desc["det_np_enable"]:
        tables = {name: source[name].copy() for name in ("c1", "c2", "bias", "ivar", "logvar")}
    else:
        tables = release_tables()
    if desc["det_level_adapt"]:
        tables["level"] = source["level"].copy()
    else:
        tables["level"] = pass_levels((desc["target_g0"], desc["target_g1"], desc["target_g2"]))
    return tables


class DetectorSet:
    """Running set of the detector, and the pass set kept for each slot."""

    def __init__(self, engines):
        self.engines = int(engines)
        self.reset()

    def reset(self):
        """Channel reset: the running set holds no zone until the next first pass loads one."""
        self.valid = False
        self.loads = 0
        self.level = np.zeros(LEVELS, dtype=np.int64)
        self.coef1 = np.zeros(PATTERNS, dtype=np.int64)
        self.coef2 = np.zeros(PATTERNS, dtype=np.int64)
        self.offset = np.zeros(PATTERNS, dtype=np.int64)
        self.var = np.full(PATTERNS, VAR_LIMITS[0], dtype=np.int64)
        self.ivar = np.zeros(PATTERNS, dtype=np.int64)
        self.logvar = np.zeros(PATTERNS, dtype=np.int64)
        self.copies = {}

    def _reload(self, desc):
        if desc["det_level_adapt"]:
            seeds = [wrap(v, EQ_W) for v in desc["det_level"]]
        else:
            seeds = [target_level(desc["target_g0"], desc["target_g1"], desc["target_g2"], j)
                     for j in range(LEVELS)]
        self.level = np.array(seeds, dtype=np.int64) << LEVEL_FRAC
        self.coef1 = np.zeros(PATTERNS, dtype=np.int64)
        self.coef2 = np.zeros(PATTERNS, dtype=np.int64)
        self.offset = np.zeros(PATTERNS, dtype=np.int64)
        self.var = np.full(PATTERNS, max(int(desc["det_var_init"]), VAR_LIMITS[0]),
                           dtype=np.int64)
        self.ivar, self.logvar = inverse_variance(self.var, int(desc["det_llr_scale"]))
        self.valid = True
        self.loads += 1

    def _source(self):
        # Round the running set to the pass set's steps, before the enables act on it
        return {"level": _rounded(self.level, LEVEL_SHIFT, L_MAX),
                "c1": _rounded(self.coef1, COEF_SHIFT, C_MAX),
                "c2": _rounded(self.coef2, COEF_SHIFT, C_MAX),
                "bias": _rounded(self.offset, OFFSET_SHIFT, BIAS_MAX),
                "ivar": self.ivar.copy(), "logvar": self.logvar.copy()}

    def _update(self, sums, desc):
        # Shift the sums of eighths back to whole sample steps on the way
        if desc["det_level_adapt"]:
            self.level = np.clip(self.level + (sums["SL"] >> (int(desc["det_mu_level"]) + 3)),
                                 *LEVEL_LIMITS)
        if desc["det_np_enable"]:
            mu = int(desc["det_mu_coef"])
            self.coef1 = np.clip(self.coef1 + (sums["S1"] >> (mu + 6)), *COEF_LIMITS)
            self.coef2 = np.clip(self.coef2 + (sums["S2"] >> (mu + 6)), *COEF_LIMITS)
            self.offset = np.clip(self.offset + (sums["SB"] >> (mu + 3)), *COEF_LIMITS)
            self.var = np.clip(self.var + (sums["SV"] >> (int(desc["det_mu_var"]) + 2)),
                               *VAR_LIMITS)
            self.ivar, self.logvar = inverse_variance(self.var, int(desc["det_llr_scale"]))

    def run_pass(self, samples, erasures, prior, desc, slot, cancel=False):
        """One pass on a slot; returns (channel LLRs, sums_applied).

        A first pass (global_iter 0) reloads the running set when its
        descriptor carries the reload mark or nothing has been loaded since
        reset, keeps the running set's pass-set values for the slot, and
        applies its sums on completion unless its descriptor carries
        no_sums. A later pass takes its values from the slot's copy. Either
        pass masks them with its own enables. A cancelled pass still reloads,
        as the chapter has the reload in the clock after the start, but
        returns no LLRs and applies nothing.
        """
        desc = _complete(desc)
        first = int(desc["global_iter"]) == 0
        if first:
            if int(desc["reload"]) or not self.valid:
                self._reload(desc)
            self.copies[slot] = self._source()
        elif slot not in self.copies:
            raise ValueError(f"later pass on slot {slot} before any first pass")
        if cancel:
            return None, False

        tables = pass_set(self.copies[slot], desc)
        y, er, lam = _inputs(samples, erasures, prior, desc["global_iter"])
        llr, hard = _trellis(y, er, lam, tables["level"], tables, int(desc["sm_tail"]),
                             self.engines)
        gather = (first and not int(desc.get("no_sums", 0))
                  and (desc["det_np_enable"] or desc["det_level_adapt"]))
        if gather:
            self.last_sums = statistics(y, er, hard, tables, self.var, self.engines)
            self._update(self.last_sums, desc)
        return llr.astype(np.int64), bool(gather)

    def state(self):
        """The running set, its load count and the slot copies, for debugging."""
        return {
            "valid": self.valid, "loads": self.loads,
            "level": self.level.copy(), "coef1": self.coef1.copy(), "coef2": self.coef2.copy(),
            "offset": self.offset.copy(), "var": self.var.copy(), "ivar": self.ivar.copy(),
            "logvar": self.logvar.copy(),
            "copies": {slot: {name: v.copy() for name, v in tables.items()}
                       for slot, tables in self.copies.items()},
        }


def sample_words(samples, erasures):
    """Slot sample memory: {erasure, sample[6:0]} bytes, 32 to a 256-bit word."""
    byte = (np.asarray(samples, dtype=np.int64) & 0x7F) | (np.asarray(erasures, dtype=np.int64) << 7)
    return byte.reshape(-1, 32)
