"""Noise-predictive soft-output Viterbi detector in real arithmetic."""

import numpy as np

from model import code

STATES = 16
PATTERNS = 32
HISTORY = 45
WARMUP = 48
START_METRIC = 16384.0

PATTERN = np.arange(PATTERNS)
NEWEST = PATTERN >> 4


def trellis(y, er, lam, levels, c1, c2, bias, weight, logvar, sm_tail, engines, rel_max):
    """One pass of the windowed soft-output Viterbi detector.

    levels holds the eight reference levels, and c1, c2, bias, weight and logvar
    one value per branch pattern. The sample term of a branch is
    weight * e^2 + logvar. Returns the total LLR of every codeword bit (before
    the prior is taken off) and the decided bits.
    """
    segment = code.CODE_BITS // engines
    steps = segment + 2 * WARMUP
    first_bit = np.arange(engines) * segment
    k = first_bit[:, None] - WARMUP + np.arange(steps)[None, :]
    inside = np.clip(k, 0, code.SLOT_BITS - 1)
    earliest = np.maximum(first_bit - WARMUP, 0)[:, None]

    # Form the noise samples of every pattern, zero where erased or before the window
    n0 = y[inside][..., None] - levels[PATTERN >> 2][None, None, :]
    past = []
    for back, index in ((1, (PATTERN >> 1) & 7), (2, PATTERN & 7)):
        kb = k - back
        kb_inside = np.clip(kb, 0, code.SLOT_BITS - 1)
        usable = (kb >= earliest) & ~er[kb_inside]
        past.append(np.where(usable[..., None], y[kb_inside][..., None] - levels[index], 0.0))
    n1, n2 = past

    # Weigh the prediction error and add the prior
    e = n0 - c1 * n1 - c2 * n2 - bias
    sample_term = np.where(er[inside][..., None], 0.0, weight * e * e + logvar)
    in_code = (k >= 0) & (k < code.CODE_BITS)
    prior = np.where(in_code, lam[np.clip(k, 0, code.CODE_BITS - 1)], 0.0)[..., None]
    metric = sample_term + np.where(NEWEST == 1, np.maximum(prior, 0), np.maximum(-prior, 0))

    # Tie the postamble to its known bits
    post = k >= code.CODE_BITS
    post_bit = ((k - code.CODE_BITS) % 4 < 2).astype(np.int64)
    metric = np.where(post[..., None] & (NEWEST != post_bit[..., None]), 1.0e9, metric)

    # Start every engine open, engine 0 from the state of the sync-mark tail
    path = np.zeros((engines, STATES))
    start = sum(((sm_tail >> n) & 1) << (3 - n) for n in range(4))
    path[0, :] = START_METRIC
    path[0, start] = 0.0
    decided = np.zeros((engines, STATES, HISTORY), dtype=bool)
    reliable = np.zeros((engines, STATES, HISTORY))

    state = np.arange(STATES)
    from0 = (state & 7) << 1
    rows = np.arange(engines)[:, None]
    engine = np.arange(engines)
    total = np.zeros(code.CODE_BITS)
    hard = np.zeros(code.CODE_BITS, dtype=np.uint8)

    # Keep entry j of each history at column j, shifting by one each step
    for i in range(steps):
        branch = metric[:, i, :]
        cand0 = path[:, from0] + branch[:, state << 1]
        cand1 = path[:, from0 | 1] + branch[:, (state << 1) | 1]
        d = cand1 < cand0
        new_path = np.where(d, cand1, cand0)
        delta = np.minimum(np.abs(cand0 - cand1), rel_max)

        # Update the reliabilities along the survivor where the competitor disagrees
        survivor = from0[None, :] | d
        other = survivor ^ 1
        h_s = decided[rows, survivor]
        h_o = decided[rows, other]
        r_s = reliable[rows, survivor]
        r_s = np.where(h_s != h_o, np.minimum(r_s, delta[..., None]), r_s)
        new_decided = np.concatenate([d[..., None], h_s[..., :-1]], axis=2)
        new_reliable = np.concatenate([delta[..., None], r_s[..., :-1]], axis=2)

        live = (k[:, i] >= 0)[:, None]
        path = np.where(live, new_path, path)
        decided = np.where(live[..., None], new_decided, decided)
        reliable = np.where(live[..., None], new_reliable, reliable)

        # Emit the oldest entry of the best state
        if i >= 2 * WARMUP:
            best = np.argmin(path, axis=1)
            bit = k[:, i] - WARMUP
            h = decided[engine, best, HISTORY - 1]
            r = reliable[engine, best, HISTORY - 1]
            total[bit] = np.where(h, -r, r)
            hard[bit] = h
    return total, hard


class DetectorSet:
    """Running set, slot copies and passes of the detector, in real arithmetic.

    Levels, biases and noise samples are in sample steps, variances in square
    sample steps and metrics in LLR steps. The variance floor of one square
    step, the reliability cap of 63 and the channel-LLR clip of 31 are kept.
    Every other limit of the fixed-point formats is dropped.
    """

    VAR_FLOOR = 1.0
    REL_MAX = 63.0
    LLR_MAX = 31.0

    def __init__(self, engines):
        self.engines = engines
        self.reset()

    def reset(self):
        self.valid = False
        self.level = np.zeros(8)
        self.coef1 = np.zeros(PATTERNS)
        self.coef2 = np.zeros(PATTERNS)
        self.offset = np.zeros(PATTERNS)
        self.var = np.full(PATTERNS, self.VAR_FLOOR)
        self.copies = {}

    def reload(self, desc):
        if desc["det_level_adapt"]:
            self.level = np.array(desc["det_level"], dtype=np.float64)
        else:
            self.level = target_levels(desc)
        self.coef1 = np.zeros(PATTERNS)
        self.coef2 = np.zeros(PATTERNS)
        self.offset = np.zeros(PATTERNS)
        self.var = np.full(PATTERNS, max(desc["det_var_init"] / 16.0, self.VAR_FLOOR))
        self.valid = True

    def source(self, desc):
        # Keep the running set's values unmasked, as a slot copy holds them
        scale = desc["det_llr_scale"] / 8.0
        return {"levels": self.level.copy(), "c1": self.coef1.copy(), "c2": self.coef2.copy(),
                "bias": self.offset.copy(), "weight": scale / self.var,
                "logvar": scale * np.log(self.var)}

    @staticmethod
    def pass_set(source, desc):
        """Mask a source set with the pass's own enables."""
        used = dict(source)
        if not desc["det_level_adapt"]:
            used["levels"] = target_levels(desc)
        if not desc["det_np_enable"]:
            zero = np.zeros(PATTERNS)
            used.update({"c1": zero, "c2": zero, "bias": zero,
                         "weight": np.full(PATTERNS, 64 / 1024.0), "logvar": zero})
        return used

    def run_pass(self, samples, erasures, prior, desc, slot, cancel=False):
        """One pass over a slot; returns the channel LLRs and whether sums were applied.

        A cancelled first pass still reloads on its mark, as the detector does
        in the clock after the start, and returns no LLRs.
        """
        first = desc["global_iter"] == 0
        if first:
            if desc["reload"] or not self.valid:
                self.reload(desc)
            self.copies[slot] = self.source(desc)
        if cancel:
            return None, False
        used = self.pass_set(self.copies[slot], desc)

        y = np.asarray(samples, dtype=np.float64)
        er = np.asarray(erasures, dtype=bool)
        lam = np.zeros(code.CODE_BITS)
        if not first and prior is not None:
            lam = np.asarray(prior, dtype=np.float64).reshape(-1)
        total, hard = trellis(y, er, lam, used["levels"], used["c1"], used["c2"], used["bias"],
                              used["weight"], used["logvar"], desc["sm_tail"], self.engines,
                              self.REL_MAX)
        llrs = np.clip(total - lam, -self.LLR_MAX, self.LLR_MAX)

        gather = first and bool(desc["det_np_enable"] or desc["det_level_adapt"])
        if gather:
            self.update(y, er, hard, used, desc)
        return llrs, gather

    def update(self, y, er, hard, used, desc):
        # Pick the bits of every segment whose three samples are unerased
        segment = code.CODE_BITS // self.engines
        b = np.arange(code.CODE_BITS)
        own = (b % segment) >= 4
        clean = ~er[b] & ~er[np.maximum(b - 1, 0)] & ~er[np.maximum(b - 2, 0)]
        b = b[own & clean]
        a = hard.astype(np.int64)
        p = (a[b] << 4) | (a[b - 1] << 3) | (a[b - 2] << 2) | (a[b - 3] << 1) | a[b - 4]

        # Form the noise samples and prediction errors with the pass set
        levels = used["levels"]
        n0 = y[b] - levels[p >> 2]
        n1 = y[b - 1] - levels[(p >> 1) & 7]
        n2 = y[b - 2] - levels[p & 7]
        e = n0 - used["c1"][p] * n1 - used["c2"][p] * n2 - used["bias"][p]

        # Add up the sums and apply them
        if desc["det_level_adapt"]:
            sum_level = np.bincount(p >> 2, weights=n0, minlength=8)
            self.level = self.level + sum_level / 256.0 / 2.0 ** desc["det_mu_level"]
        if desc["det_np_enable"]:
            coef_step = 1.0 / 2.0 ** desc["det_mu_coef"]
            sum1 = np.bincount(p, weights=e * n1, minlength=PATTERNS)
            sum2 = np.bincount(p, weights=e * n2, minlength=PATTERNS)
            sum_bias = np.bincount(p, weights=e, minlength=PATTERNS)
            sum_var = np.bincount(p, weights=e * e - self.var[p], minlength=PATTERNS)
            self.coef1 = self.coef1 + sum1 / 32768.0 * coef_step
            self.coef2 = self.coef2 + sum2 / 32768.0 * coef_step
            self.offset = self.offset + sum_bias / 256.0 * coef_step
            self.var = np.maximum(self.var + sum_var / 2.0 ** desc["det_mu_var"], self.VAR_FLOOR)


def target_levels(desc):
    """Levels of the descriptor's target, indexed by three NRZ bits with the newest in bit 2."""
    g0, g1, g2 = desc["target_g0"], desc["target_g1"], desc["target_g2"]
    return np.array([(g0 if j & 4 else -g0) + (g1 if j & 2 else -g1) + (g2 if j & 1 else -g2)
                     for j in range(8)], dtype=np.float64)
