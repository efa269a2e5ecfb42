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

def scalar_engine(e, engines, y, er, lam, lvl, tables, sm_tail):
    seg = code.CODE_BITS // engines
    b0 = e * seg
    first = max(b0 - 48, 0)
    c1, c2, bias, ivar, logvar = (tables[name].tolist()
                                  for name in ("c1", "c2", "bias", "ivar", "logvar"))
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
    hard = {}
    for i in range(seg + 96):
        k = b0 - 48 + i
        if k < 0:
            continue
        lam_k = lam[k] if k < code.CODE_BITS else 0

        def bm(p):
            # Branch metric of pattern p at step k
            if k >= code.CODE_BITS:
                post = 1 if (k - code.CODE_BITS) % 4 < 2 else 0
                if (p >> 4) != post:
                    return 16383
            n0 = 8 * y[k] - lvl[p >> 2]
            n1 = 8 * y[k - 1] - lvl[(p >> 1) & 7] if k - 1 >= first and not er[k - 1] else 0
            n2 = 8 * y[k - 2] - lvl[p & 7] if k - 2 >= first and not er[k - 2] else 0
            e_val = clip(n0 - ((c1[p] * n1 + c2[p] * n2 + 16) >> 5) - bias[p], -255, 255)
            s_term = 0 if er[k] else ((e_val * e_val * ivar[p]) >> 15) + logvar[p]
            prior = 8 * max(lam_k, 0) if (p >> 4) else 8 * max(-lam_k, 0)
            return min(s_term + prior, 16383)

        new_pm = [0] * 16
        new_h = [None] * 16
        new_r = [None] * 16
        for s in range(16):
            cand0 = pm[(s & 7) << 1] + bm(s << 1)
            cand1 = pm[((s & 7) << 1) | 1] + bm((s << 1) | 1)
            d = 1 if cand1 < cand0 else 0
            new_pm[s] = cand1 if d else cand0
            delta = min(abs(cand0 - cand1) // 8, 63)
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
            hard[b] = h[best][44]
    return out, hard


# Scalar statistics and update

def scalar_update(y, er, hard, pass_set, running, desc, engines):
    seg = code.CODE_BITS // engines
    lvl = pass_set["level"].tolist()
    sl = [0] * 8
    s1 = [0] * 32
    s2 = [0] * 32
    sb = [0] * 32
    sv = [0] * 32
    for b in range(code.CODE_BITS):
        if b % seg < 4 or er[b] or er[b - 1] or er[b - 2]:
            continue
        p = 0
        for n in range(5):
            p = (p << 1) | int(hard[b - n])
        n0 = 8 * y[b] - lvl[p >> 2]
        n1 = 8 * y[b - 1] - lvl[(p >> 1) & 7]
        n2 = 8 * y[b - 2] - lvl[p & 7]
        pred = (int(pass_set["c1"][p]) * n1 + int(pass_set["c2"][p]) * n2 + 16) >> 5
        e_val = clip(n0 - pred - int(pass_set["bias"][p]), -255, 255)
        sl[p >> 2] += n0
        s1[p] += e_val * n1
        s2[p] += e_val * n2
        sb[p] += e_val
        sv[p] += e_val * e_val - 4 * int(running["var"][p])
    new = {name: [int(v) for v in running[name]] for name in ("level", "coef1", "coef2",
                                                                "offset", "var")}
    if desc["det_level_adapt"]:
        shift = desc["det_mu_level"] + 3
        new["level"] = [clip(new["level"][j] + (sl[j] >> shift), -16384, 16383)
                        for j in range(8)]
    if desc["det_np_enable"]:
        mu = desc["det_mu_coef"]
        for p in range(32):
            new["coef1"][p] = clip(new["coef1"][p] + (s1[p] >> (mu + 6)), -32768, 32767)
            new["coef2"][p] = clip(new["coef2"][p] + (s2[p] >> (mu + 6)), -32768, 32767)
            new["offset"][p] = clip(new["offset"][p] + (sb[p] >> (mu + 3)), -32768, 32767)
            new["var"][p] = clip(new["var"][p] + (sv[p] >> (desc["det_mu_var"] + 2)), 16, 65535)
    return new


# Inverse variance from the chapter's tables and example

CHAPTER_R = [3972, 3745, 3542, 3361, 3197, 3048, 2913, 2789, 2675, 2570, 2473, 2383, 2300, 2222,
             2149, 2081]
CHAPTER_G = [11, 33, 54, 73, 92, 109, 126, 142, 157, 172, 186, 200, 213, 226, 238, 250]


def scalar_inverse_variance(var, scale):
    var = int(var)
    exponent = var.bit_length() - 1
    f = (var >> (exponent - 4)) & 15
    ivar = min((scale * CHAPTER_R[f]) >> (exponent - 1), 4095)
    logvar = min((scale * ((exponent - 4) * 256 + CHAPTER_G[f]) * 355 + (1 << 16)) >> 17, 127)
    return ivar, logvar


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


def zero_desc(target, sm_tail):
    return {"zone_id": 1, "reload": 0, "target_g0": target[0], "target_g1": target[1],
            "target_g2": target[2], "det_level": [0] * 8, "det_var_init": 0, "det_mu_coef": 0,
            "det_mu_level": 0, "det_mu_var": 0, "det_llr_scale": 0, "det_np_enable": 0,
            "det_level_adapt": 0, "sm_tail": sm_tail, "global_iter": 0}


def running_pass_set(running):
    # Round halves up and limit the top, one value at a time
    def rounded(values, shift, top):
        return np.array([min((int(v) + (1 << (shift - 1))) >> shift, top) for v in values],
                        dtype=np.int64)

    return {"level": rounded(running["level"], 5, 511), "c1": rounded(running["coef1"], 10, 31),
            "c2": rounded(running["coef2"], 10, 31), "bias": rounded(running["offset"], 5, 1023),
            "ivar": running["ivar"], "logvar": running["logvar"]}


def fixed_tables():
    return {"c1": np.zeros(32, dtype=np.int64), "c2": np.zeros(32, dtype=np.int64),
            "bias": np.zeros(32, dtype=np.int64), "ivar": np.full(32, 256, dtype=np.int64),
            "logvar": np.zeros(32, dtype=np.int64)}


def states_equal(a, b, copies=True):
    for name in a:
        if name == "copies":
            if copies and a[name].keys() != b[name].keys():
                return False
            continue
        if not np.array_equal(a[name], b[name]):
            return False
    return True


def compare_engines(model, y, er, lam, lvl, tables, sm_tail, label):
    # Engines 0 and 15 of the large build, one step at a time
    hard = np.full(code.CODE_BITS, -1, dtype=np.int64)
    model_hard = det_model._trellis(y, er, lam, lvl, tables, sm_tail, 16)[1]
    for e in (0, 15):
        ref, ref_hard = scalar_engine(e, 16, y.tolist(), er.tolist(), lam.tolist(),
                                      [int(v) for v in lvl], tables, sm_tail)
        bits = sorted(ref)
        wrong = int((model[bits] != np.array([ref[b] for b in bits])).sum())
        wrong_hard = int((model_hard[bits] != np.array([ref_hard[b] for b in bits])).sum())
        expect(len(bits) == 2304, f"{label}: engine {e} emits 2,304 LLRs")
        expect(wrong == 0, f"{label}: engine {e}: {wrong} LLRs differ from the scalar detector")
        expect(wrong_hard == 0, f"{label}: engine {e}: {wrong_hard} hard decisions differ")
        print(f"detector: {label}, engine {e}, {len(bits)} LLRs compared, {wrong} differ")
        hard[bits] = [ref_hard[b] for b in bits]
    # Take the other engines' decisions from the array model
    missing = hard < 0
    hard[missing] = model_hard[missing]
    return hard


def main():
    rng = np.random.default_rng(SEED)
    target = (6, 18, 10)

    # Detector: engines 0 and last of the large build, noisy, erased, with priors
    print("detector: scalar engines 0 and 15 against the fixed detector")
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
    target_levels = 8 * det_model.levels(target)
    compare_engines(model, y, er, lam, target_levels, fixed_tables(), sm_tail, "fixed")

    # Detector set: all zone fields zero gives the fixed detector and applies nothing
    print("detector set: zone fields all zero against the fixed detector")
    desc = zero_desc(target, sm_tail)
    dset = det_model.DetectorSet(16)
    llr, applied = dset.run_pass(y, er, None, desc, 0)
    expect(np.array_equal(llr, det_model.det_pass(y, er, None, target, sm_tail, 0, 16)),
           "zero fields: first pass equals det_pass")
    expect(not applied, "zero fields: no sums applied")
    llr, applied = dset.run_pass(y, er, lam, dict(desc, global_iter=1), 0)
    expect(np.array_equal(llr, model), "zero fields: later pass equals det_pass")

    # Inverse variance against the chapter's tables and example
    print("detector set: inverse variance and log-variance of every variance and scale")
    expect(det_model.R_TABLE.tolist() == CHAPTER_R, "R table")
    expect(det_model.G_TABLE.tolist() == CHAPTER_G, "G table")
    expect(scalar_inverse_variance(256, 8) == (248, 22), "example var 256 at scale 8")
    wrong = 0
    variances = np.arange(16, 65536)
    for scale in range(16):
        ivar, logvar = det_model.inverse_variance(variances, scale)
        for v in list(range(16, 4096)) + list(range(4096, 65536, 97)) + [65535]:
            if (int(ivar[v - 16]), int(logvar[v - 16])) != scalar_inverse_variance(v, scale):
                wrong += 1
    expect(wrong == 0, f"inverse variance: {wrong} values differ from the scalar form")
    print(f"detector set: inverse variance, {wrong} values differ")
    top = max(scalar_inverse_variance(v, 15)[1] for v in range(16, 65536))
    expect(top == 125, f"largest log-variance is {top}, not 125")
    print(f"detector set: largest log-variance {top}")

    # Adapt over two sectors, then check a third pass and its update one step at a time
    print("detector set: adapted pass set, engines 0 and 15 and the update against scalar code")
    desc = zero_desc(target, sm_tail)
    desc.update(zone_id=5, det_np_enable=1, det_level_adapt=1, det_var_init=500,
                det_mu_coef=1, det_mu_level=4, det_mu_var=10, det_llr_scale=11,
                det_level=[-30, -8, 2, 28, -28, -2, 6, 30])
    dset = det_model.DetectorSet(16)
    for _ in range(2):
        _, applied = dset.run_pass(y, er, None, desc, 1)
        expect(applied, "adapting first pass applies its sums")
    running = dset.state()
    llr, applied = dset.run_pass(y, er, None, desc, 2)
    pass_set = running_pass_set(running)
    copy = dset.state()["copies"][2]
    expect(all(np.array_equal(copy[name], pass_set[name]) for name in pass_set),
           "slot copy holds the running set's pass-set values")
    expect(int(np.count_nonzero(pass_set["c1"])) > 0, "predictor coefficients are not all zero")
    hard = compare_engines(llr, y, er, np.zeros(code.CODE_BITS, int), pass_set["level"],
                           pass_set, sm_tail, "adapted")
    want = scalar_update(y.tolist(), er.tolist(), hard.tolist(), pass_set, running, desc, 16)
    after = dset.state()
    for name in want:
        expect(after[name].tolist() == want[name], f"update of {name}")
    ivar = [scalar_inverse_variance(v, desc["det_llr_scale"]) for v in want["var"]]
    expect(after["ivar"].tolist() == [v for v, _ in ivar], "ivar after the update")
    expect(after["logvar"].tolist() == [v for _, v in ivar], "logvar after the update")

    # A later pass reuses its slot's copy and changes nothing
    llr_later, applied = dset.run_pass(y, er, lam, dict(desc, global_iter=1), 2)
    expect(not applied, "later pass applies no sums")
    expect(states_equal(after, dset.state()), "later pass leaves the running set")
    want_llr = det_model._trellis(y, er, lam, copy["level"], copy, sm_tail, 16)[0]
    expect(np.array_equal(llr_later, want_llr), "later pass runs on the slot copy")

    # Each enable that is off replaces its part of the source set
    for np_enable, level_adapt in ((0, 0), (0, 1), (1, 0)):
        masked = det_model.pass_set(copy, dict(desc, det_np_enable=np_enable,
                                               det_level_adapt=level_adapt))
        want_levels = copy["level"] if level_adapt else target_levels
        want_tables = copy if np_enable else fixed_tables()
        expect(np.array_equal(masked["level"], want_levels)
               and all(np.array_equal(masked[name], want_tables[name])
                       for name in ("c1", "c2", "bias", "ivar", "logvar")),
               f"pass set with np_enable {np_enable} and level_adapt {level_adapt}")
    expect(not np.array_equal(copy["level"], target_levels),
           "adapted levels differ from the target")

    # A cancelled first pass drops its sums but still reloads on its mark
    _, applied = dset.run_pass(y, er, None, desc, 0, cancel=True)
    expect(not applied and states_equal(after, dset.state(), copies=False),
           "cancelled first pass without the mark changes nothing")
    dset.run_pass(y, er, None, dict(desc, reload=1), 0, cancel=True)
    reloaded = dset.state()
    expect(reloaded["loads"] == 2 and reloaded["level"].tolist()
           == [v << 8 for v in desc["det_level"]] and not reloaded["coef1"].any()
           and reloaded["var"].tolist() == [500] * 32, "cancelled first pass reloads on its mark")

    # Round running values near both limits into a slot copy
    print("detector set: pass-set rounding and limits of the running values")
    dset.level = np.array([-16384, -16369, -16368, -1, 15, 16, 16335, 16383], dtype=np.int64)
    edges = np.array([-32768, -32257, -32256, -513, -512, 511, 512, 32255, 32256, 32767]
                     + [0] * 22, dtype=np.int64)
    dset.coef1 = edges.copy()
    dset.coef2 = -edges[::-1].copy()
    dset.offset = edges.copy()
    dset.run_pass(y, er, None, desc, 3, cancel=True)
    copy = dset.state()["copies"][3]
    want = running_pass_set(dset.state())
    expect(all(np.array_equal(copy[name], want[name]) for name in ("level", "c1", "c2", "bias")),
           "slot copy of running values near the limits")
    expect((copy["level"].min(), copy["level"].max()) == (-512, 511), "level limits -512 and 511")
    expect((copy["c1"].min(), copy["c1"].max()) == (-32, 31), "coefficient limits -32 and 31")
    expect((copy["bias"].min(), copy["bias"].max()) == (-1024, 1023), "bias limits -1024 and 1023")
    print(f"detector set: levels {copy['level'].tolist()}, "
          f"coefficients {copy['c1'][:10].tolist()}")
    dset.reset()
    expect(not dset.state()["valid"], "reset leaves the running set unloaded")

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
