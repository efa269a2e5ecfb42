#!/usr/bin/env python3
"""Back-end model check against scalar detector and decoder."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, det_model, ldpc_model  # noqa: E402

SEED = 5150
failures = []


def expect(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL:", message)


def clip(x, lo, hi):
    return lo if x < lo else hi if x > hi else x


# Scalar detector, one engine

def scalar_engine(e, engines, y, er, lam, target, sm_tail):
    seg = code.CODE_BITS // engines
    b0 = e * seg
    lvl = [det_model.target_level(*target, j) for j in range(8)]
    pm = [0] * 16
    if e == 0:
        start = 0
        for n in range(4):
            start |= ((sm_tail >> n) & 1) << (3 - n)
        pm = [16384] * 16
        pm[start] = 0
    h = [[0] * 45 for _ in range(16)]
    r = [[0] * 45 for _ in range(16)]
    out = {}
    for i in range(seg + 96):
        k = b0 - 48 + i
        if k < 0:
            continue
        lam_k = lam[k] if k < code.CODE_BITS else 0

        def bm(p):
            # Branch metric of pattern p at step k, release tables
            if k >= code.CODE_BITS:
                post = 1 if (k - code.CODE_BITS) % 4 < 2 else 0
                if (p >> 4) != post:
                    return 8191
            n0 = y[k] - lvl[p >> 2]
            e_val = clip(n0, -127, 127)
            s_term = 0 if er[k] else (e_val * e_val * 64) >> 10
            prior = max(lam_k, 0) if (p >> 4) else max(-lam_k, 0)
            return min(s_term + prior, 8191)

        new_pm = [0] * 16
        new_h = [None] * 16
        new_r = [None] * 16
        for s in range(16):
            cand0 = pm[(s & 7) << 1] + bm(s << 1)
            cand1 = pm[((s & 7) << 1) | 1] + bm((s << 1) | 1)
            d = 1 if cand1 < cand0 else 0
            new_pm[s] = cand1 if d else cand0
            delta = min(abs(cand0 - cand1), 63)
            q = ((s & 7) << 1) | d
            o = ((s & 7) << 1) | (1 - d)
            hh = [d]
            rr = [delta]
            for j in range(1, 45):
                hh.append(h[q][j - 1])
                if h[q][j - 1] != h[o][j - 1]:
                    rr.append(min(r[q][j - 1], delta))
                else:
                    rr.append(r[q][j - 1])
            new_h[s] = hh
            new_r[s] = rr
        pm, h, r = new_pm, new_h, new_r
        if i >= 96:
            best = min(range(16), key=lambda s: (pm[s], s))
            total = r[best][44] if h[best][44] == 0 else -r[best][44]
            b = k - 48
            out[b] = clip(total - lam[b], -31, 31)
    return out


# Scalar decoder

def scalar_decode(chn, iterations, offset):
    base = code.base_matrix()
    app = [[int(v) for v in row] for row in chn]
    stored = {}
    for _ in range(iterations):
        for row in range(code.BLOCK_ROWS):
            edges = [(c, int(base[row, c])) for c in range(code.BLOCK_COLS) if base[row, c] >= 0]
            for i in range(code.CIRC):
                a = [app[c][(i + s) % 256] for c, s in edges]

                def message(state, k):
                    min1, min2, idx, tsign, esign = state
                    mag = min2 if k == idx else min1
                    m = max(mag - offset, 0)
                    return -m if tsign ^ esign[k] else m

                old = stored.get((row, i))
                q = [clip(a[k] - (message(old, k) if old else 0), -127, 127) for k in range(len(a))]
                mq = [min(abs(v), 15) for v in q]
                sq = [1 if v < 0 else 0 for v in q]
                min1 = min(mq)
                idx = mq.index(min1)
                min2 = min(mq[k] for k in range(len(mq)) if k != idx)
                tsign = 0
                for v in sq:
                    tsign ^= v
                new = (min1, min2, idx, tsign, sq)
                stored[(row, i)] = new
                for k, (c, s) in enumerate(edges):
                    app[c][(i + s) % 256] = clip(q[k] + message(new, k), -127, 127)
    return np.array(app)


def main():
    rng = np.random.default_rng(SEED)
    target = (6, 18, 10)

    # Detector: engines 0 and last of the large build, noisy, erased, with priors
    print("detector: scalar engines 0 and 15 against the model")
    cw = code.encode(code.info_bits(code.random_host_words(rng)))
    sm_tail = int(rng.integers(16))
    clean = det_model.det_bits_to_samples(cw, target, sm_tail)
    y = np.clip(np.round(clean + 6.0 * rng.standard_normal(clean.size)), -64, 63).astype(np.int64)
    er = np.zeros(y.size, dtype=bool)
    er[rng.integers(0, y.size, size=300)] = True
    er[2300:2340] = True
    er[36850:36900] = True
    lam = rng.integers(-31, 32, size=code.CODE_BITS)
    model = det_model.det_pass(y, er, lam, target, sm_tail, 1, 16)
    for e in (0, 15):
        ref = scalar_engine(e, 16, y.tolist(), er.tolist(), lam.tolist(), target, sm_tail)
        bits = sorted(ref)
        got = model[bits]
        want = np.array([ref[b] for b in bits])
        wrong = int((got != want).sum())
        expect(len(bits) == 2304, f"engine {e} emits 2,304 LLRs")
        expect(wrong == 0, f"engine {e}: {wrong} LLRs differ from the scalar detector")
        print(f"detector: engine {e}, {len(bits)} LLRs compared, {wrong} differ")

    # Decoder: two iterations with no early stop, noisy channel LLRs
    print("decoder: scalar layered decoder against the model, two iterations")
    cw = code.encode(code.info_bits(code.random_host_words(rng)))
    sigma = 0.75
    llr = 2.0 * ((1.0 - 2.0 * cw) + sigma * rng.standard_normal(cw.size)) / sigma**2
    chn = np.clip(np.round(llr * 2.0), -32, 31).astype(np.int64).reshape(code.BLOCK_COLS, -1)
    trace = []
    result = ldpc_model.decode(chn, 2, 1, trace=trace)
    app = scalar_decode(chn, result["local_iters"], 1)
    expect(np.array_equal(result["app"], app), "decoder APP values match the scalar decoder")
    expect(np.array_equal(result["ext"], np.clip(app - chn, -31, 31)), "extrinsic write-back")
    print(f"decoder: {result['local_iters']} iterations compared, "
          f"{int((result['app'] != app).sum())} APP values differ")

    if failures:
        print(f"TEST FAILED: {len(failures)} checks failed")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
