#!/usr/bin/env python3
"""Start window after a noisy erased gap."""

import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_model, code, eq_model, fe_model, top_vectors, waveform  # noqa: E402

BASE_SEED = 61000
PW50 = 2.5
SNRS = (21.0, 18.0, None)
GAIN_ERROR_DB = 6.0
PHASE_CODES = 128
PREAMBLE_LEN = 200
START_BIT = 16
GAP_CLOCKS = 40
# The sequencer takes the gate three clocks after the pin and is in TONE three clocks later
TONE_FROM = 6
START_LIMIT = 40
TAIL_BITS = 128
BUILDS = {"large": eq_model.LARGE, "small": eq_model.SMALL}


def snr_name(snr_db):
    return "none" if snr_db is None else f"{snr_db:g} dB"


def read_point(base_seed, lanes, index):
    """Waveform seed, lane of the preamble's first bit, initial phase and gain error of a read.

    Each SNR plays the same points, so the runs differ only in the noise.
    """
    rng = np.random.default_rng([base_seed, lanes, index])
    lane = int(rng.integers(0, lanes))
    phase = int(rng.integers(0, PHASE_CODES))
    gain_db = float(rng.uniform(-GAIN_ERROR_DB, GAIN_ERROR_DB))
    return base_seed + 10000 * lanes + index, lane, phase, gain_db


def sector_bits(zone, glb, lanes, rng):
    """Preamble, SM1, gap and SM2, then random data to the end of the play."""
    n = glb["sm_len"]
    data = rng.integers(0, 2, (START_LIMIT + 4) * lanes + TAIL_BITS)
    return np.concatenate([code.tone(zone["preamble_len"]), code.mark_bits(glb["sm1"], n),
                           code.prbs7(zone["gap_len"]), code.mark_bits(glb["sm2"], n),
                           data]).astype(np.uint8)


def one_read(job):
    build, snr_db, index, base_seed = job
    cfg = BUILDS[build]
    lanes = cfg["lanes"]
    window = 32 // lanes
    zone = top_vectors.default_zone(lanes, PREAMBLE_LEN)
    glb = top_vectors.default_glb()
    seed, lane, phase, gain_db = read_point(base_seed, lanes, index)

    # Write the sector behind the erased gap
    erased = START_BIT + lanes * GAP_CLOCKS + lane
    rng = np.random.default_rng(seed)
    bits = np.concatenate([np.zeros(erased, dtype=np.uint8), sector_bits(zone, glb, lanes, rng)])
    wave = waveform.make(bits, PW50, snr_db, gain_ref=zone["gain_init"], gain_error_db=gain_db,
                         seed=seed, erased=erased)
    front_end = fe_model.FrontEnd(wave, lanes, PHASE_CODES * START_BIT)
    codes = (phase, zone["gain_init"], zone["pole_code"])

    # Place the gate on the lane 0 nearest the preamble's first bit
    first = erased - START_BIT
    gate = first // lanes + int(first % lanes > lanes // 2)
    whole_start = -(-first // lanes) + window + 4

    # Run the correlator and the gain step on the port words, one word a clock
    correlator = acq_model.Correlator(lanes)
    agc = acq_model.Agc(cfg)
    ctl = eq_model.Ctl()
    idle_eq = {"eq_valid": 0, "eq_level": [0] * lanes, "eq_err": [0] * lanes,
               "eq_erasure": [0] * lanes}
    tones, steps = [], []
    start = None
    for clock in range(gate + START_LIMIT + 3):
        corr = correlator.corr
        tones.append(int(bool(corr["valid"] and corr["tone"])))
        held = all(tones[-(window // 2 + 1):]) and corr["whole"]
        if start is None and clock >= gate + TONE_FROM and held:
            start = clock + 1
        agc.step(zone, 0, ctl, 0, corr, idle_eq)
        steps.append(agc.gstep_q)
        word = front_end.step(*codes)
        if word is None:
            raise RuntimeError(f"{build} read {index}: the waveform ended in clock {clock}")
        correlator.step(1, word)

    # Measure the start's window, corr of clock s - 1, whose gain step is ready in clock s + 1
    result = {"index": index, "seed": seed, "lane": lane, "phase": phase, "gain_db": gain_db,
              "start": None, "early": 0, "late": 0}
    if start is not None and start - gate <= START_LIMIT:
        result.update(start=start - gate, early=first - (start - window - 4) * lanes,
                      late=start - whole_start, taken=steps[start + 1],
                      later=steps[start + 2])
    return result


def histogram(values):
    counts = {}
    for value in values:
        counts[value] = counts.get(value, 0) + 1
    return ", ".join(f"{n} at {key}" for key, n in sorted(counts.items())) or "none"


def tally(results):
    started = [r for r in results if r["start"] is not None]
    early = [r for r in started if r["early"] > 0]
    differences = [abs(r["taken"] - r["later"]) for r in early]
    others = [abs(r["taken"] - r["later"]) for r in started if r["early"] <= 0]
    late = [r for r in started if r["late"] > 0]
    return {"reads": len(results), "early": early, "early_by": histogram(r["early"] for r in early),
            "largest": max(differences) if differences else None,
            "mean": float(np.mean(differences)) if differences else None,
            "others_largest": max(others) if others else None,
            "others_mean": float(np.mean(others)) if others else None,
            "late": len(late), "late_by": histogram(r["late"] for r in late),
            "starts": histogram(r["start"] for r in started),
            "no_start": len(results) - len(started)}


def run_point(pool, build, snr_db, args):
    name = f"{build} build, SNR {snr_name(snr_db)}"
    work = [(build, snr_db, index, args.base_seed) for index in range(args.reads)]
    began = time.time()
    results = []
    for result in pool.imap_unordered(one_read, work, chunksize=10):
        results.append(result)
        if len(results) % 100 == 0 or len(results) == args.reads:
            print(f"erased_gap_noise: {name}: {len(results)} of {args.reads} reads "
                  f"({time.time() - began:.0f} s)", flush=True)
    results.sort(key=lambda r: r["index"])
    counts = tally(results)

    # Print the point and every read that measured silent lanes
    print(f"erased_gap_noise: {name}: starts by clock after the gate's clock: "
          f"{counts['starts']}", flush=True)
    print(f"erased_gap_noise: {name}: {len(counts['early'])} of {counts['reads']} starts "
          f"measure a window that begins before the preamble's first bit, by samples: "
          f"{counts['early_by']}", flush=True)
    if counts["early"]:
        print(f"erased_gap_noise: {name}: gain step of those starts against the window one "
              f"clock later: largest {counts['largest']} codes, mean {counts['mean']:.2f} codes",
              flush=True)
    if counts["others_largest"] is not None:
        print(f"erased_gap_noise: {name}: the same over the other starts: largest "
              f"{counts['others_largest']} codes, mean {counts['others_mean']:.2f} codes",
              flush=True)
    print(f"erased_gap_noise: {name}: {counts['late']} starts come after the first start "
          f"whose window begins in the preamble, by clocks: {counts['late_by']}", flush=True)
    print(f"erased_gap_noise: {name}: {counts['no_start']} reads with no start within "
          f"{START_LIMIT} clocks of the gate's clock", flush=True)
    for r in counts["early"]:
        print(f"erased_gap_noise: {name}:   read {r['index']} seed {r['seed']}, lane "
              f"{r['lane']}, phase {r['phase']} codes, gain error {r['gain_db']:+.1f} dB: start "
              f"in clock {r['start']}, {r['early']} samples early, gain step {r['taken']:+d} "
              f"against {r['later']:+d}", flush=True)
    return counts


def print_table(table):
    rows = []
    for (build, snr_db), c in table.items():
        largest = "-" if c["largest"] is None else str(c["largest"])
        mean = "-" if c["mean"] is None else f"{c['mean']:.2f}"
        rows.append((build, snr_name(snr_db), str(c["reads"]), str(len(c["early"])),
                     c["early_by"], largest, mean, str(c["late"]), c["late_by"],
                     str(c["no_start"])))
    heads = ("build", "SNR", "reads", "early", "samples early", "step diff max", "mean",
             "late", "clocks late", "no start")
    widths = [max(len(row[k]) for row in rows + [heads]) for k in range(len(heads))]
    print(f"erased_gap_noise: summary, starts within {START_LIMIT} clocks of the gate's clock, "
          f"absolute gain step differences of the early starts in codes")
    for row in [heads] + rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reads", type=int, default=500, help="reads a build and SNR")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--base-seed", type=int, default=BASE_SEED)
    args = parser.parse_args()
    began = time.time()
    print(f"erased_gap_noise: {args.reads} reads a build and SNR, preamble_len {PREAMBLE_LEN} "
          f"after an erased gap of {GAP_CLOCKS} clocks and up to one more, PW50/T {PW50}, "
          f"gain error within +/-{GAIN_ERROR_DB:.0f} dB, SNR "
          f"{', '.join(snr_name(s) for s in SNRS)}", flush=True)
    table = {}
    with multiprocessing.Pool(args.jobs) as pool:
        for build in args.builds.split(","):
            for snr_db in SNRS:
                table[(build, snr_db)] = run_point(pool, build, snr_db, args)
    print_table(table)

    # Fail on any early start without noise
    failed = [build for (build, snr_db), c in table.items() if snr_db is None and c["early"]]
    for build in failed:
        print(f"erased_gap_noise: FAILED, {build} build: a noise-free start measured a window "
              f"that begins before the preamble", flush=True)
    print(f"erased_gap_noise: {'failed' if failed else 'done'} in {time.time() - began:.0f} s",
          flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
