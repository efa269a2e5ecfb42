#!/usr/bin/env python3
"""Detector running sets after training, fixed against floating point."""

import argparse
import multiprocessing
import pathlib
import sys
import types

import numpy as np

HERE = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(HERE))
from model import code, det_float, det_model, detection  # noqa: E402

ROOT = HERE.parent
ITER_GLOBAL = detection.ITER_GLOBAL

# Seeds of the longer training lie past every seed that make detection reads
EXTRA_FIRST = detection.SEED_LIMIT * (detection.WARMUP_SECTORS + 200)
SCALE = detection.DET_ZONE["det_llr_scale"] / 8.0


def captured(indices, args, cache, pool):
    jobs = [(index, args.base_seed, args.pw50, args.snr, args.jitter, cache) for index in indices]
    return [sector for _, sector in pool.map(detection.capture, jobs) if sector["samples"].size]


def float_tables(dset):
    return {"levels": dset.level.copy(), "c1": dset.coef1.copy(), "c2": dset.coef2.copy(),
            "bias": dset.offset.copy(), "weight": SCALE / dset.var,
            "logvar": SCALE * np.log(dset.var)}


def float_from_fixed(dset):
    """Running set of the fixed-point model in the real units of the floating-point model."""
    var = dset.var / 16.0
    return {"levels": dset.level / 256.0, "c1": dset.coef1 / 32768.0, "c2": dset.coef2 / 32768.0,
            "bias": dset.offset / 256.0, "weight": SCALE / var, "logvar": SCALE * np.log(var)}


def fixed_from_float(dset, llr_scale):
    """Running set of the floating-point model rounded to the pass set's formats."""
    var = np.clip(np.floor(dset.var * 16 + 0.5), *det_model.VAR_LIMITS).astype(np.int64)
    ivar, logvar = det_model.inverse_variance(var, llr_scale)

    def rounded(value, scale, top):
        return np.minimum(np.floor(value * scale + 0.5).astype(np.int64), top)

    return {"level": rounded(dset.level, 8, det_model.L_MAX),
            "c1": rounded(dset.coef1, 32, det_model.C_MAX),
            "c2": rounded(dset.coef2, 32, det_model.C_MAX),
            "bias": rounded(dset.offset, 8, det_model.BIAS_MAX), "ivar": ivar, "logvar": logvar}


def first_pass(kind, tables, sector, lam):
    y = sector["samples"].astype(np.int64)
    er = np.asarray(sector["erasures"], dtype=bool)
    if kind == "fixed":
        return det_model._trellis(y, er, lam.astype(np.int64), tables["level"], tables,
                                  int(sector["sm_tail"]), detection.ENGINES)
    total, hard = det_float.trellis(y.astype(np.float64), er, lam.astype(np.float64),
                                    tables["levels"], tables["c1"], tables["c2"], tables["bias"],
                                    tables["weight"], tables["logvar"], sector["sm_tail"],
                                    detection.ENGINES, det_float.DetectorSet.REL_MAX)
    return np.clip(total - lam, -31, 31), hard


def decode_sector(job):
    """Run the global iterations of one sector on one fixed pass set; bit errors and passes."""
    kind, tables, sector = job
    written = code.info_bits(sector["words"])
    lam = np.zeros(code.CODE_BITS)
    passes = 0
    while True:
        llrs, _ = first_pass(kind, tables, sector, lam)
        passes += 1
        ext, info, converged = detection.decode(kind, llrs)
        if converged or passes >= ITER_GLOBAL:
            return int(np.count_nonzero(info != written)), passes
        lam = ext


def limits_reached(dset):
    # Count running values held at a limit of the running set
    low, high = det_model.COEF_LIMITS
    held = np.count_nonzero((dset.level <= det_model.LEVEL_LIMITS[0])
                            | (dset.level >= det_model.LEVEL_LIMITS[1]))
    for values in (dset.coef1, dset.coef2, dset.offset):
        held += np.count_nonzero((values <= low) | (values >= high))
    return held + np.count_nonzero((dset.var <= det_model.VAR_LIMITS[0])
                                   | (dset.var >= det_model.VAR_LIMITS[1]))


def clipped_errors(sector, hard, tables):
    # Count prediction errors of the statistics beyond the clip of the error
    y = sector["samples"].astype(np.int64)
    b = np.arange(det_model.STAT_FIRST, code.CODE_BITS)
    p = (hard[b] << 4) | (hard[b - 1] << 3) | (hard[b - 2] << 2) | (hard[b - 3] << 1) | hard[b - 4]
    lvl = tables["level"]
    n0 = 8 * y[b] - lvl[p >> 2]
    n1 = 8 * y[b - 1] - lvl[(p >> 1) & 7]
    n2 = 8 * y[b - 2] - lvl[p & 7]
    e = n0 - ((tables["c1"][p] * n1 + tables["c2"][p] * n2 + 16) >> 5) - tables["bias"][p]
    return int(np.count_nonzero(np.abs(e) > det_model.ERR_MAX))


def largest_step(sums, desc):
    # Take the largest shifted sum of the update, which the detector limits to 18 bits
    mu, mu_level, mu_var = desc["det_mu_coef"], desc["det_mu_level"], desc["det_mu_var"]
    steps = [sums["SL"] >> (mu_level + 3), sums["S1"] >> (mu + 6), sums["S2"] >> (mu + 6),
             sums["SB"] >> (mu + 3), sums["SV"] >> (mu_var + 2)]
    return int(max(np.abs(step).max() for step in steps))


def coefficient_gain(sectors):
    """Share of the way to the optimum that one sector moves the predictor, slow and fast."""
    mu = detection.DET_ZONE["det_mu_coef"]
    slow, fast = [], []
    for sector in sectors:
        zone = sector["zone"]
        a = code.encode(code.info_bits(sector["words"])).astype(np.int64)
        y = sector["samples"][:code.CODE_BITS].astype(np.float64)
        lvl = det_model.levels((zone["g0"], zone["g1"], zone["g2"])).astype(np.float64)
        b = np.arange(det_model.STAT_FIRST, code.CODE_BITS)
        p = (a[b] << 4) | (a[b - 1] << 3) | (a[b - 2] << 2) | (a[b - 3] << 1) | a[b - 4]
        past = np.vstack([y[b - 1] - lvl[(p >> 1) & 7], y[b - 2] - lvl[p & 7]])

        # Step along each eigenvector of a pattern's moments of the two past noise samples
        for pattern in range(det_model.PATTERNS):
            noise = past[:, p == pattern]
            moments = noise @ noise.T
            low, high = np.linalg.eigvalsh(moments) / 2.0 ** (mu + 15)
            slow.append(low)
            fast.append(high)
    return float(np.mean(slow)), float(np.min(slow)), float(np.max(slow)), float(np.mean(fast))


def train(sets, sectors, first_number, report):
    """First passes of both models in sector order, reporting the sets after each."""
    fixed, real = sets
    for offset, sector in enumerate(sectors):
        number = first_number + offset
        desc = detection.descriptor(sector["zone"], sector["sm_tail"], 0)
        written = code.encode(code.info_bits(sector["words"]))
        zero = np.zeros(code.CODE_BITS)
        slot = number % detection.SLOTS

        # Load the zone set ahead of the first sector, as a cancelled first pass does
        if not fixed.valid:
            fixed.run_pass(sector["samples"], sector["erasures"], zero, desc, slot, cancel=True)
            real.run_pass(sector["samples"], sector["erasures"], zero, desc, slot, cancel=True)

        # Decide with each model's own set before it takes the sector's sums
        tables = det_model.pass_set(fixed._source(), det_model._complete(desc))
        _, hard_fixed = first_pass("fixed", tables, sector, zero)
        _, hard_real = first_pass("float", float_tables(real), sector, zero)
        fixed.run_pass(sector["samples"], sector["erasures"], zero, desc, slot)
        real.run_pass(sector["samples"], sector["erasures"], zero, desc, slot)
        if not report:
            continue

        # Compare the running sets in sample steps
        differences = {
            "levels": fixed.level / 256.0 - real.level,
            "c1": fixed.coef1 / 32768.0 - real.coef1,
            "c2": fixed.coef2 / 32768.0 - real.coef2,
            "biases": fixed.offset / 256.0 - real.offset,
            "variances": fixed.var / 16.0 - real.var,
        }
        print(f"det_training: sector {number:3d}: first-pass decision errors fixed "
              f"{np.count_nonzero(hard_fixed != written)} float "
              f"{np.count_nonzero(hard_real != written)}; mean c1 fixed "
              f"{fixed.coef1.mean() / 32768:+.3f} float {real.coef1.mean():+.3f}, "
              f"mean variance fixed {fixed.var.mean() / 16:.2f} float {real.var.mean():.2f}",
              flush=True)
        print("det_training:   fixed less float, mean and largest magnitude: "
              + ", ".join(f"{name} {value.mean():+.3f} {np.abs(value).max():.3f}"
                          for name, value in differences.items())
              + f"; clipped errors {clipped_errors(sector, hard_fixed, tables)}, largest step "
              f"{largest_step(fixed.last_sums, desc)} (limit {2 ** 17 - 1}), running values "
              f"at a limit {limits_reached(fixed)}", flush=True)


def decode_all(label, sectors, table_sets, pool):
    """Decode the sectors with the given pass sets and print the outcome."""
    jobs = [(kind, tables, sector) for sector, row in zip(sectors, table_sets)
            for kind, tables in row]
    results = pool.map(decode_sector, jobs)
    width = len(table_sets[0])
    rows = [results[n:n + width] for n in range(0, len(results), width)]
    for number, row in enumerate(rows):
        print(f"det_training: {label}: sector {number}: (bit errors, passes) "
              + ", ".join(f"{name} {value}" for name, value in zip(LABELS[label], row)),
              flush=True)
    for column, name in enumerate(LABELS[label]):
        failed = [number for number, row in enumerate(rows) if row[column][0]]
        passes = sum(row[column][1] for row in rows)
        print(f"det_training: {label}: {name}: {len(failed)} of {len(rows)} failed {failed}, "
              f"{passes} passes", flush=True)


LABELS = {
    "own sets": ("fixed", "float", "fixed with the float set", "float with the fixed set"),
    "longer training": ("fixed", "float"),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--base-seed", type=int, default=detection.BASE_SEED)
    parser.add_argument("--sectors", type=int, default=10,
                        help="measured sectors after the training sectors to follow")
    parser.add_argument("--extra", type=int, default=25,
                        help="extra training sectors, from seeds past the set, for the last run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cache", default=str(ROOT / "build" / "detection"))
    args = parser.parse_args()
    args.pw50, args.snr, args.jitter = detection.PW50, detection.SNR_DB, detection.JITTER
    cache = pathlib.Path(args.cache) / detection.channel_key(args)
    cache.mkdir(parents=True, exist_ok=True)
    warmup = detection.WARMUP_SECTORS

    with multiprocessing.Pool(args.jobs) as pool:
        # Capture the training sectors and the first measured sectors as make detection does
        print(f"det_training: base seed {args.base_seed}, {warmup} training sectors, "
              f"{args.sectors} measured sectors, capture cache {cache.name}", flush=True)
        count = warmup + args.sectors
        sectors = captured(range(detection.SEED_LIMIT * count), args, cache, pool)[:count]
        if len(sectors) < count:
            print(f"det_training: only {len(sectors)} of {count} sectors captured")
            print("TEST FAILED")
            return 1

        # Give the predictor's step along the slow and fast directions, from the written bits
        slow, low, high, fast = coefficient_gain(sectors[warmup:])
        print(f"det_training: predictor step per sector at det_mu_coef "
              f"{detection.DET_ZONE['det_mu_coef']}: {slow:.2f} of the way along the slow "
              f"direction ({low:.2f} to {high:.2f} by pattern), {fast:.2f} along the fast one; "
              f"{(1 - slow) ** warmup:.2f} of the slow part is left after {warmup} sectors",
              flush=True)

        # Follow both running sets through training and the first measured sectors
        sets = (det_model.DetectorSet(detection.ENGINES), det_float.DetectorSet(detection.ENGINES))
        train(sets, sectors[:warmup], -warmup, True)
        measured = sectors[warmup:]
        table_sets = []
        fixed, real = sets
        for number, sector in enumerate(measured):
            desc = detection.descriptor(sector["zone"], sector["sm_tail"], 0)
            llr_scale = desc["det_llr_scale"]
            own = det_model.pass_set(fixed._source(), det_model._complete(desc))
            table_sets.append((("fixed", own), ("float", float_tables(real)),
                               ("fixed", fixed_from_float(real, llr_scale)),
                               ("float", float_from_fixed(fixed))))
            train(sets, [sector], number, True)

        # Decode each measured sector on each model's set and on the other model's set
        decode_all("own sets", measured, table_sets, pool)

        # Train longer on sectors from past the set, then the same training and measured sectors
        extra_indices = range(EXTRA_FIRST, EXTRA_FIRST + detection.SEED_LIMIT * args.extra)
        extra = captured(extra_indices, args, cache, pool)[:args.extra]
        print(f"det_training: {len(extra)} extra training sectors ahead of the "
              f"{warmup}", flush=True)
        sets = (det_model.DetectorSet(detection.ENGINES), det_float.DetectorSet(detection.ENGINES))
        train(sets, extra + sectors[:warmup], -warmup - len(extra), False)
        fixed, real = sets
        print(f"det_training: after {len(extra) + warmup} training sectors: mean c1 fixed "
              f"{fixed.coef1.mean() / 32768:+.3f} float {real.coef1.mean():+.3f}", flush=True)
        table_sets = []
        for number, sector in enumerate(measured):
            desc = detection.descriptor(sector["zone"], sector["sm_tail"], 0)
            table_sets.append((("fixed", det_model.pass_set(fixed._source(),
                                                            det_model._complete(desc))),
                               ("float", float_tables(real))))
            train(sets, [sector], number, False)
        decode_all("longer training", measured, table_sets, pool)
    print("det_training: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
