#!/usr/bin/env python3
"""Detection target: fixed-point against floating-point back end over the same sectors."""

import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import backend, code, det_model  # noqa: E402

TARGET = (8, 16, 8)
SIGMA = 6.75
ITER_LOCAL = 4
ITER_GLOBAL = 4
OFFSET = 1
BASE_SEED = 91000


def make_sector(index, sigma):
    # Draw one sector's data and noisy samples from its own seed
    rng = np.random.default_rng(BASE_SEED + index)
    words = code.random_host_words(rng)
    cw = code.encode(code.info_bits(words))
    sm_tail = int(rng.integers(16))
    clean = det_model.det_bits_to_samples(cw, TARGET, sm_tail)
    noisy = np.clip(np.round(clean + sigma * rng.standard_normal(clean.size)), -64, 63)
    return words, sm_tail, noisy.astype(np.int64)


def run_one(job):
    index, sigma, engines = job
    words, sm_tail, samples = make_sector(index, sigma)
    erasures = np.zeros(samples.size, dtype=bool)
    outcome = {"index": index}
    for name, fixed in (("fixed", True), ("float", False)):
        result = backend.run_sector(samples, erasures, TARGET, sm_tail, ITER_LOCAL, ITER_GLOBAL,
                                    OFFSET, engines, fixed=fixed)
        host, crc_ok = code.recover_words(result["info"])
        outcome[name] = {
            "ok": bool(crc_ok and np.array_equal(host, words)),
            "global_iters": result["global_iters"],
        }
    return outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sectors", type=int, default=200)
    parser.add_argument("--sigma", type=float, default=SIGMA)
    parser.add_argument("--engines", type=int, default=16)
    parser.add_argument("--jobs", type=int, default=multiprocessing.cpu_count())
    args = parser.parse_args()

    print(f"detection: {args.sectors} sectors, target {TARGET}, noise sigma {args.sigma}, "
          f"{args.engines} engines, {ITER_LOCAL} local and {ITER_GLOBAL} global iterations")
    start = time.time()
    jobs = [(i, args.sigma, args.engines) for i in range(args.sectors)]
    failures = {"fixed": 0, "float": 0}
    iterations = {"fixed": 0, "float": 0}
    done = 0
    with multiprocessing.Pool(args.jobs) as pool:
        for outcome in pool.imap_unordered(run_one, jobs):
            done += 1
            for name in failures:
                failures[name] += not outcome[name]["ok"]
                iterations[name] += outcome[name]["global_iters"]
            if done % 10 == 0 or done == args.sectors:
                print(f"detection: {done} sectors, failures fixed {failures['fixed']}, "
                      f"float {failures['float']}, {time.time() - start:.0f} s", flush=True)

    for name, label in (("fixed", "fixed-point"), ("float", "floating-point")):
        print(f"detection: {label} sector failure rate {failures[name]}/{args.sectors}, "
              f"mean global iterations {iterations[name] / args.sectors:.2f}")
    if failures["fixed"] <= 2 * failures["float"]:
        print("detection: target met (fixed-point failures at most twice floating-point)")
        print("TEST PASSED")
        return 0
    print("detection: target missed")
    print("TEST FAILED")
    return 1


if __name__ == "__main__":
    sys.exit(main())
