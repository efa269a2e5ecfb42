#!/usr/bin/env python3
"""Hold fraction of the tone guard on random sectors in the closed-loop model."""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import eq_model, top_vectors  # noqa: E402

TONE_WINDOW = 32


def run_sector(job):
    """Data clocks, clocks with the guard high and the fewest misses of a window, in 1/64."""
    build_name, seed, snr_db = job
    cfg = eq_model.LARGE if build_name == "large" else eq_model.SMALL
    lanes = cfg["lanes"]
    scenario = top_vectors.Scenario(cfg, seed, snr_db=snr_db)
    scenario.zone["tone_window"] = TONE_WINDOW
    scenario.run()
    data = [r for r in scenario.records if r["ctl"].data_field and r["eq"]["eq_valid"]]
    held = sum(r["eq"]["tone"] for r in data)

    # Misses against the decision a tone period earlier, per window from the field start
    levels = np.array([r["eq"]["eq_level"] for r in data]).reshape(-1)
    misses = np.concatenate([np.zeros(eq_model.TONE_PERIOD, dtype=int),
                             (levels[eq_model.TONE_PERIOD:]
                              != levels[:-eq_model.TONE_PERIOD]).astype(int)])
    size = TONE_WINDOW * lanes
    count = misses.size // size
    per_window = misses[:count * size].reshape(count, size).sum(axis=1)
    fewest = per_window[1:].min() * eq_model.TONE_FRAC / size
    return build_name, seed, len(data), held, fewest


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sectors", type=int, default=20, help="random sectors per build")
    parser.add_argument("--snr", type=float, default=21.0)
    parser.add_argument("--base-seed", type=int, default=27000)
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    builds = args.builds.split(",")
    jobs = [(b, args.base_seed + k, args.snr) for b in builds for k in range(args.sectors)]
    print(f"tone_guard: {args.sectors} random sectors per build at {args.snr} dB, "
          f"tone_window {TONE_WINDOW}, tone_miss {eq_model.TONE_DEFAULTS['tone_miss']}, "
          f"tone_hyst {eq_model.TONE_DEFAULTS['tone_hyst']}", flush=True)
    totals = {b: [0, 0, None] for b in builds}
    with multiprocessing.Pool(args.jobs) as pool:
        for build_name, seed, clocks, held, fewest in pool.imap_unordered(run_sector, jobs):
            print(f"tone_guard: {build_name} seed {seed}: guard high in {held} of {clocks} "
                  f"data clocks, fewest misses in a window {fewest:.1f}/64", flush=True)
            total = totals[build_name]
            total[0] += clocks
            total[1] += held
            total[2] = fewest if total[2] is None else min(total[2], fewest)

    failed = False
    for build_name, (clocks, held, fewest) in totals.items():
        print(f"tone_guard: {build_name}: hold fraction {held} of {clocks} data clocks "
              f"({100 * held / clocks:.3f} %), fewest misses in a window {fewest:.1f}/64 "
              f"against a hold threshold of {eq_model.TONE_DEFAULTS['tone_miss']}/64")
        failed |= held > 0
    if failed:
        print("tone_guard: FAILED, the guard holds on random data")
        return 1
    print("tone_guard: passed, the guard never holds on random data")
    return 0


if __name__ == "__main__":
    sys.exit(main())
