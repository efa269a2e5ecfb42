#!/usr/bin/env python3
"""Write the detector unit-test vectors (e16 and e8 subfolders) into the folder given."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, det_model, ldpc_model, vecio  # noqa: E402

SEED = 4400
BUILDS = {"e16": 16, "e8": 8}
SYMMETRIC = (8, 16, 8)
ASYMMETRIC = (6, 18, 10)


def noisy(rng, clean, sigma):
    return np.clip(np.round(clean + sigma * rng.standard_normal(clean.size)), -64, 63).astype(np.int64)


def sector(rng, target):
    # Draw a codeword, its SM2 tail and its clean samples
    cw = code.encode(code.info_bits(code.random_host_words(rng)))
    sm_tail = int(rng.integers(16))
    clean = det_model.det_bits_to_samples(cw, target, sm_tail)
    return cw, sm_tail, clean


def erasure_map(rng):
    # Bursts across segment boundaries of both builds, at bit 0 and in the postamble
    er = np.zeros(code.SLOT_BITS, dtype=bool)
    for start, length in ((0, 5), (2304 - 30, 60), (4608 - 100, 120), (9216 - 3, 70),
                          (18432 - 48, 96), (27648 + 40, 30), (34560 - 1, 2),
                          (36864 - 10, 30)):
        er[start:start + length] = True
    er[rng.integers(0, code.SLOT_BITS, size=40)] = True
    return er


def main():
    out = pathlib.Path(sys.argv[1])
    rng = np.random.default_rng(SEED)

    # Build the case inputs once for both builds
    cases = []
    cw, tail, clean = sector(rng, SYMMETRIC)
    cases.append(("clean", SYMMETRIC, tail, 0, clean, np.zeros(clean.size, bool), None, cw))
    cw, tail, clean = sector(rng, ASYMMETRIC)
    cases.append(("noisy", ASYMMETRIC, tail, 0, noisy(rng, clean, 5.0),
                  np.zeros(clean.size, bool), None, cw))
    cw, tail, clean = sector(rng, SYMMETRIC)
    cases.append(("very_noisy", SYMMETRIC, tail, 0, noisy(rng, clean, 8.0),
                  np.zeros(clean.size, bool), None, cw))
    cw, tail, clean = sector(rng, SYMMETRIC)
    er = erasure_map(rng)
    samples = noisy(rng, clean, 4.0)
    samples[er] = rng.integers(-64, 64, size=int(er.sum()))
    cases.append(("erasures", SYMMETRIC, tail, 0, samples, er, None, cw))
    cw, tail, clean = sector(rng, ASYMMETRIC)
    cases.append(("random_prior", ASYMMETRIC, tail, 2, noisy(rng, clean, 5.0),
                  np.zeros(clean.size, bool), rng.integers(-31, 32, size=code.CODE_BITS), cw))
    cw, tail, clean = sector(rng, SYMMETRIC)
    cases.append(("decoder_prior", SYMMETRIC, tail, 1, noisy(rng, clean, 6.0),
                  np.zeros(clean.size, bool), "decoder", cw))

    for folder, engines in BUILDS.items():
        target_dir = out / folder
        target_dir.mkdir(parents=True, exist_ok=True)
        names = []
        for name, target, tail, global_iter, samples, er, prior, cw in cases:
            # Take the decoder's extrinsics after a first pass as priors
            if isinstance(prior, str):
                first = det_model.det_pass(samples, er, None, target, tail, 0, engines)
                prior = ldpc_model.decode(first.reshape(code.BLOCK_COLS, code.CIRC), 2, 1)["ext"]
                prior = prior.reshape(-1)
            llr = det_model.det_pass(samples, er, prior, target, tail, global_iter, engines)
            pri = prior if (prior is not None and global_iter) else np.zeros(code.CODE_BITS, int)

            vecio.write_lines(target_dir / f"{name}.desc",
                              [f"{target[0]} {target[1]} {target[2]} {tail} {global_iter}"])
            words = det_model.sample_words(samples, er)
            vecio.write_lines(target_dir / f"{name}.smp", [vecio.pack_hex(w, 8, 64) for w in words])
            vecio.write_llr_words(target_dir / f"{name}.pri", pri)
            vecio.write_llr_words(target_dir / f"{name}.llr", llr)
            vecio.write_bit_words(target_dir / f"{name}.bits", cw)
            names.append(name)
            wrong = int(((llr < 0) != cw).sum())
            print(f"det vectors: {folder} {name}: {wrong} hard-decision errors, "
                  f"mean |LLR| {np.abs(llr).mean():.1f}")
        vecio.write_lines(target_dir / "cases.txt", names)
    print("det vectors: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
