#!/usr/bin/env python3
"""Detection target: fixed-point against floating-point back end over the same sectors."""

import argparse
import collections
import hashlib
import importlib.util
import multiprocessing
import os
import pathlib
import pickle
import sys
import time

import numpy as np

HERE = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(HERE))
import model  # noqa: E402

# Take the detector model from the model package under DSG_DET_MODEL_ROOT when it is set
if os.environ.get("DSG_DET_MODEL_ROOT"):
    location = pathlib.Path(os.environ["DSG_DET_MODEL_ROOT"]) / "model" / "det_model.py"
    spec = importlib.util.spec_from_file_location("model.det_model", location)
    module = importlib.util.module_from_spec(spec)
    sys.modules["model.det_model"] = module
    spec.loader.exec_module(module)
    model.det_model = module
from model import code, det_channel, det_float, det_model, ldpc_float, ldpc_model  # noqa: E402
from model import det_two_reader  # noqa: E402

ROOT = HERE.parent

# Operating point
PW50 = 2.5
SNR_DB = 18.0
JITTER = 0.08
PREAMBLE = 512
MARKS = (0xA5C3F00D, 0x3C5A0FF1, 32)
SYNC_TOL = 6
WARMUP_SECTORS = 10
SEED_LIMIT = 2
ENGINES = 16
SLOTS = 4
BASE_SEED = 93000

# Zone settings of the back end
ITER_LOCAL = 4
ITER_GLOBAL = 6
OFFSET = 1
ZONE_ID = 3
DET_ZONE = {
    "det_var_init": 400,
    "det_mu_coef": 2,
    "det_mu_level": 6,
    "det_mu_var": 11,
    "det_llr_scale": 8,
}

MODELS = {
    "fixed": "fixed point",
    "float": "floating point",
    "noprediction": "fixed point without prediction",
}

# Front-end model sources whose text keys the capture cache
CHANNEL_SOURCES = ("code.py", "waveform.py", "fe_model.py", "eq_model.py", "acq_model.py",
                   "frontend.py", "top_vectors.py", "det_channel.py")

# Streams of the two-reader comparison and the models run on each
STREAMS = {
    "two": ("both readers combined", ("fixed", "float")),
    "reader0": ("primary alone", ("fixed",)),
    "reader1": ("secondary alone", ("fixed",)),
}


def descriptor(zone, sm_tail, global_iter, prediction=True):
    """Detector descriptor of one pass, keyed by the dsg_desc_t field names."""
    desc = {
        "target_g0": zone["g0"],
        "target_g1": zone["g1"],
        "target_g2": zone["g2"],
        "det_level": list(zone["det_level"]),
        "det_np_enable": int(prediction),
        "det_level_adapt": int(prediction),
        "zone_id": ZONE_ID,
        "reload": 0,
        "sm_tail": sm_tail,
        "global_iter": global_iter,
    }
    desc.update(DET_ZONE)
    return desc


def detector_set(kind):
    if kind == "float":
        return det_float.DetectorSet(ENGINES)
    return det_model.DetectorSet(ENGINES)


def decode(kind, chn):
    # Run the decoder of the model and return extrinsics, decisions and convergence
    if kind == "float":
        result = ldpc_float.decode(chn, ITER_LOCAL, OFFSET)
        return result["ext"], result["info"], result["converged"]
    result = ldpc_model.decode(np.asarray(chn).reshape(code.BLOCK_COLS, code.CIRC), ITER_LOCAL,
                               OFFSET)
    return (result["ext"].reshape(-1), result["decisions"].reshape(-1).astype(np.uint8),
            result["converged"])


# Channel


def channel_key(args):
    digest = hashlib.sha256()
    for name in CHANNEL_SOURCES:
        digest.update((HERE / "model" / name).read_bytes())
    digest.update(repr((args.pw50, args.snr, args.jitter, PREAMBLE, MARKS, SYNC_TOL,
                        args.base_seed)).encode())
    return digest.hexdigest()[:16]


def capture(job):
    # Read one sector through the front end, from the cache when it is there
    index, base_seed, pw50, snr, jitter, cache = job
    path = cache / f"sector{index:04d}.pkl" if cache else None
    if path and path.exists():
        with open(path, "rb") as handle:
            return index, pickle.load(handle)
    sector = det_channel.capture(base_seed + 7 * index, pw50, snr, jitter,
                                 preamble_len=PREAMBLE, marks=MARKS, sync_tol=SYNC_TOL)
    sector = {name: sector[name] for name in ("words", "samples", "erasures", "sm_tail", "zone")}
    if path:
        temporary = path.with_suffix(".tmp")
        with open(temporary, "wb") as handle:
            pickle.dump(sector, handle)
        temporary.replace(path)
    return index, sector


def noise_moments(sector):
    """Variance and neighbour correlation of the samples less the written bits' levels."""
    zone = sector["zone"]
    written = code.encode(code.info_bits(sector["words"]))
    clean = det_model.det_bits_to_samples(written, (zone["g0"], zone["g1"], zone["g2"]),
                                          sector["sm_tail"])
    noise = sector["samples"] - clean
    return float(noise.var()), float(np.corrcoef(noise[:-1], noise[1:])[0, 1])


# Back end


def finish(job):
    """Decode one sector after its first pass and run the later global iterations."""
    kind, index, sector, llrs, dset, slot = job
    written = code.info_bits(sector["words"])
    prediction = kind != "noprediction"
    erasures = sector["erasures"]
    global_iters = 1
    while True:
        ext, info, converged = decode(kind, llrs)
        if converged or global_iters >= max(ITER_GLOBAL, 1):
            break
        desc = descriptor(sector["zone"], sector["sm_tail"], global_iters, prediction)
        llrs, _ = dset.run_pass(sector["samples"], erasures, ext, desc, slot)
        global_iters += 1
    return {"kind": kind, "index": index, "ok": bool(np.array_equal(info, written)),
            "converged": bool(converged), "global_iters": global_iters,
            "bit_errors": int(np.count_nonzero(info != written))}


# Two readers


def capture_streams(job):
    """Read one sector on every stream of the two-reader comparison, from the cache when there."""
    index, base_seed, pw50, snr, jitter, cache, streams, combination = job
    path = cache / f"sector{index:04d}.pkl" if cache else None
    if path and path.exists():
        with open(path, "rb") as handle:
            found = pickle.load(handle)
        if all(stream in found for stream in streams):
            return index, found
    seed = base_seed + 7 * index
    found = {}
    for stream in streams:
        if stream == "two":
            sector = det_two_reader.capture_combined(seed, pw50, snr, jitter, combination,
                                                     preamble_len=PREAMBLE, marks=MARKS,
                                                     sync_tol=SYNC_TOL)
        else:
            reader = int(stream[-1])
            sector = det_two_reader.capture_alone(seed, pw50, snr, jitter, reader,
                                                  combination[3][reader], preamble_len=PREAMBLE,
                                                  marks=MARKS, sync_tol=SYNC_TOL)
        found[stream] = {name: sector[name]
                         for name in ("words", "samples", "erasures", "sm_tail", "zone")}
    if path:
        temporary = path.with_suffix(".tmp")
        with open(temporary, "wb") as handle:
            pickle.dump(found, handle)
        temporary.replace(path)
    return index, found


def two_reader_main(args):
    """Fail counts of both readers combined against each reader alone, over the same sectors."""
    streams = [stream for stream in args.streams.split(",") if stream]
    for stream in streams:
        if stream not in STREAMS:
            print(f"detection: unknown stream {stream}")
            return 1
    runs = [(stream, kind) for stream in streams for kind in STREAMS[stream][1]]
    print(f"detection: two readers, {args.sectors} sectors, PW50/T {args.pw50}, SNR {args.snr} dB "
          f"per reader, jitter {args.jitter} T RMS, crosstalk {det_two_reader.NEIGHBOUR} of one "
          f"neighbour per reader, secondary ahead by {sum(det_two_reader.LEAD)} bits, "
          f"{args.warmup} training sectors ahead, seeds from {args.base_seed}", flush=True)
    print("detection: runs " + ", ".join(f"{STREAMS[stream][0]} in {MODELS[kind]}"
                                         for stream, kind in runs), flush=True)
    # Zone taps from a training sector ahead of the first seed
    combination = det_two_reader.training(args.base_seed - 1, args.pw50, args.snr, args.jitter,
                                          preamble_len=PREAMBLE, marks=MARKS,
                                          sync_tol=SYNC_TOL)
    print(f"detection: comb_tap_pri {combination[0]}, comb_tap_sec {combination[1]}, "
          f"sec_amp_target {combination[2]}, rd_delay {det_two_reader.LEAD[0]}", flush=True)
    for reader, taps in enumerate(combination[3]):
        print(f"detection: tap_init of reader {reader} alone {taps}", flush=True)
    cache = None
    if args.cache:
        digest = hashlib.sha256(channel_key(args).encode())
        digest.update(repr(combination).encode())
        for name in ("det_two_reader.py", "two_reader_wiener.py"):
            digest.update((HERE / "model" / name).read_bytes())
        cache = pathlib.Path(args.cache) / f"two_reader_{digest.hexdigest()[:16]}"
        cache.mkdir(parents=True, exist_ok=True)
        print(f"detection: capture cache {cache}", flush=True)

    start = time.time()
    sets = {run: detector_set(run[1]) for run in runs}
    for dset in sets.values():
        dset.reset()
    results = {run: {} for run in runs}
    missed = collections.Counter()
    replaced = 0
    pending = []
    workers = max(args.jobs - 1, 1)
    seeds = SEED_LIMIT * (args.warmup + args.sectors)
    number = -args.warmup - 1
    with multiprocessing.Pool(workers) as pool:
        ahead = collections.deque()
        next_seed = 0
        while number + 1 < args.sectors:
            while len(ahead) < workers + 2 and next_seed < seeds:
                job = (next_seed, args.base_seed, args.pw50, args.snr, args.jitter, cache,
                       streams, combination)
                ahead.append(pool.apply_async(capture_streams, (job,)))
                next_seed += 1
            if not ahead:
                break
            index, found = ahead.popleft().get()

            # Replace a seed that any stream's front end did not capture, so every run sees
            # the same sectors
            lost = [stream for stream in streams if found[stream]["samples"].size == 0]
            if lost:
                missed.update(lost)
                replaced += 1
                print(f"detection: seed {index} was not captured by the front end of "
                      f"{', '.join(STREAMS[stream][0] for stream in lost)}, taking the next",
                      flush=True)
                continue
            number += 1
            slot = number % SLOTS

            # First passes in sector order on every running set
            for run in runs:
                stream, kind = run
                sector = found[stream]
                desc = descriptor(sector["zone"], sector["sm_tail"], 0)
                llrs, applied = sets[run].run_pass(sector["samples"], sector["erasures"],
                                                   np.zeros(code.CODE_BITS), desc, slot)
                if not applied:
                    print(f"detection: {STREAMS[stream][0]}, {MODELS[kind]}: sector {number} "
                          "has sums_applied 0")
                    print("TEST FAILED")
                    return 1
                if number < 0:
                    continue
                dset = pickle.loads(pickle.dumps(sets[run]))
                pending.append((run, pool.apply_async(finish, ((kind, number, sector, llrs, dset,
                                                                slot),))))

            done = [(run, p) for run, p in pending if p.ready()]
            pending = [(run, p) for run, p in pending if not p.ready()]
            for run, p in done:
                r = p.get()
                results[run][r["index"]] = r
            if number >= 0 and (number + 1) % 10 == 0:
                print(f"detection: {number + 1} sectors captured, {time.time() - start:.0f} s, "
                      + ", ".join(f"{stream} {kind} "
                                  f"{sum(not r['ok'] for r in results[(stream, kind)].values())} "
                                  f"failed of {len(results[(stream, kind)])}"
                                  for stream, kind in runs), flush=True)
        for run, p in pending:
            r = p.get()
            results[run][r["index"]] = r
    elapsed = time.time() - start

    # Report each run
    failures = {}
    for run in runs:
        rows = results[run]
        failed = sorted(i for i, r in rows.items() if not r["ok"])
        failures[run] = len(failed)
        iterations = np.mean([r["global_iters"] for r in rows.values()]) if rows else 0.0
        print(f"detection: {STREAMS[run[0]][0]}, {MODELS[run[1]]}: {len(failed)} of {len(rows)} "
              f"sectors failed, mean global iterations {iterations:.2f}, failed sectors {failed}")
    print(f"detection: {replaced} seeds replaced, not captured by "
          + (", ".join(f"{STREAMS[s][0]} {n}" for s, n in missed.items()) or "none"))
    print(f"detection: run time {elapsed:.0f} s with {args.jobs} processes")

    # Decide against both requirements
    if number + 1 < args.sectors or any(len(results[run]) != args.sectors for run in runs):
        print(f"detection: only {number + 1} of {args.sectors} sectors were captured in {seeds} "
              "seeds, so the comparison is not decided")
        print("TEST FAILED")
        return 1
    if set(runs) != {(stream, kind) for stream in STREAMS for kind in STREAMS[stream][1]}:
        print("detection: not every run of the comparison was made, so no verdict")
        print("TEST FAILED")
        return 1
    better = min(failures[("reader0", "fixed")], failures[("reader1", "fixed")])
    combined = failures[("two", "fixed")]
    floating = failures[("two", "float")]
    against_one = 2 * combined <= better
    against_float = combined <= 2 * floating
    print(f"detection: requirement: at most {better / 2:g} failed sectors with both readers "
          f"(half the better reader alone, {better}), measured {combined}, target "
          f"{'met' if against_one else 'missed'}")
    print(f"detection: requirement: at most {2 * floating} failed sectors in fixed point (twice "
          f"the floating-point {floating}), measured {combined}, target "
          f"{'met' if against_float else 'missed'}")
    verdict = against_one and against_float
    print("TEST PASSED" if verdict else "TEST FAILED")
    return 0 if verdict else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--models", default="fixed,float",
                        help="comma-separated list of fixed, float and noprediction")
    parser.add_argument("--sectors", type=int, default=200)
    parser.add_argument("--warmup", type=int, default=WARMUP_SECTORS,
                        help="sectors ahead of the measured ones that only train the running set")
    parser.add_argument("--pw50", type=float, default=PW50)
    parser.add_argument("--snr", type=float, default=SNR_DB)
    parser.add_argument("--jitter", type=float, default=JITTER)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--base-seed", type=int, default=BASE_SEED,
                        help="seed of the first sector; the sectors of another base are another set")
    parser.add_argument("--cache", default=str(ROOT / "build" / "detection"),
                        help="folder for captured sectors, or an empty string for none")
    parser.add_argument("--two-reader", action="store_true",
                        help="compare both readers combined with each reader alone")
    parser.add_argument("--streams", default="two,reader0,reader1",
                        help="with --two-reader, the comma-separated streams to run")
    args = parser.parse_args()
    if args.two_reader:
        return two_reader_main(args)
    kinds = [kind for kind in args.models.split(",") if kind]
    for kind in kinds:
        if kind not in MODELS:
            parser.error(f"unknown model {kind}")

    print(f"detection: {args.sectors} sectors, PW50/T {args.pw50}, SNR {args.snr} dB, "
          f"jitter {args.jitter} T RMS, target (8, 0, -8), {ENGINES} engines, "
          f"iter_local {ITER_LOCAL}, iter_global {ITER_GLOBAL}, offset {OFFSET}, "
          f"{args.warmup} training sectors ahead, seeds from {args.base_seed}", flush=True)
    print(f"detection: models {', '.join(MODELS[kind] for kind in kinds)}", flush=True)
    cache = None
    if args.cache:
        cache = pathlib.Path(args.cache) / channel_key(args)
        cache.mkdir(parents=True, exist_ok=True)
        print(f"detection: capture cache {cache}", flush=True)

    start = time.time()
    sets = {kind: detector_set(kind) for kind in kinds}
    for dset in sets.values():
        dset.reset()
    results = {kind: {} for kind in kinds}
    missed = []
    noise = []
    pending = []
    workers = max(args.jobs - 1, 1)
    total = args.warmup + args.sectors
    seeds = SEED_LIMIT * total
    number = -args.warmup - 1
    with multiprocessing.Pool(workers) as pool:
        # Keep a few captures in flight, in seed order
        ahead = collections.deque()
        next_seed = 0
        while number + 1 < args.sectors:
            while len(ahead) < workers + 2 and next_seed < seeds:
                job = (next_seed, args.base_seed, args.pw50, args.snr, args.jitter, cache)
                ahead.append(pool.apply_async(capture, (job,)))
                next_seed += 1
            if not ahead:
                break
            index, sector = ahead.popleft().get()

            # Run the first passes in sector order, since each applies its sums to the running set
            if sector["samples"].size == 0:
                print(f"detection: seed {index} was not captured by the front end, "
                      "taking the next", flush=True)
                missed.append(index)
                continue
            number += 1
            slot = number % SLOTS
            if number >= 0:
                noise.append(noise_moments(sector))
            for kind in kinds:
                prediction = kind != "noprediction"
                desc = descriptor(sector["zone"], sector["sm_tail"], 0, prediction)
                llrs, applied = sets[kind].run_pass(sector["samples"], sector["erasures"],
                                                    np.zeros(code.CODE_BITS), desc, slot)
                if applied != prediction:
                    print(f"detection: {MODELS[kind]}: sector {number} has sums_applied "
                          f"{int(applied)}")
                    print("TEST FAILED")
                    return 1
                if number < 0:
                    continue

                # Hand the later passes a copy, which holds the slot's pass set
                dset = pickle.loads(pickle.dumps(sets[kind]))
                pending.append(pool.apply_async(finish, ((kind, number, sector, llrs, dset,
                                                          slot),)))

            # Collect what has finished
            done = [p for p in pending if p.ready()]
            pending = [p for p in pending if not p.ready()]
            for p in done:
                r = p.get()
                results[r["kind"]][r["index"]] = r
            if number >= 0 and (number + 1) % 10 == 0:
                print(f"detection: {number + 1} sectors captured, {time.time() - start:.0f} s, "
                      + ", ".join(f"{kind} {sum(not r['ok'] for r in results[kind].values())} "
                                  f"failed of {len(results[kind])}" for kind in kinds), flush=True)
        for p in pending:
            r = p.get()
            results[r["kind"]][r["index"]] = r
    elapsed = time.time() - start

    # Report each model
    failures = {}
    for kind in kinds:
        rows = results[kind]
        failed = sorted(i for i, r in rows.items() if not r["ok"])
        failures[kind] = len(failed)
        iterations = np.mean([r["global_iters"] for r in rows.values()]) if rows else 0.0
        print(f"detection: {MODELS[kind]}: {len(failed)} of {len(rows)} sectors failed, "
              f"mean global iterations {iterations:.2f}, failed sectors {failed}")
    print(f"detection: {len(missed)} seeds not captured by the front end and replaced")
    if noise:
        variance, correlation = np.mean(noise, axis=0)
        print(f"detection: noise at the detector (samples less the target's levels): variance "
              f"{variance:.1f} square steps, correlation of neighbours {correlation:.2f}")
    print(f"detection: run time {elapsed:.0f} s with {args.jobs} processes")

    # Decide against the requirement
    if number + 1 < args.sectors or any(len(results[kind]) != args.sectors for kind in kinds):
        print(f"detection: only {number + 1} of {args.sectors} sectors were captured in {seeds} "
              "seeds, so the comparison is not decided")
        print("TEST FAILED")
        return 1
    if "float" not in kinds:
        print("detection: no floating-point figure in this run, so no verdict")
        print("TEST FAILED")
        return 1
    limit = 2 * failures["float"]
    print(f"detection: requirement: at most {limit} failed sectors in fixed point "
          f"(twice the floating-point {failures['float']})")
    verdict = True
    for kind in kinds:
        if kind == "float":
            continue
        met = failures[kind] <= limit
        print(f"detection: {MODELS[kind]}: {failures[kind]} failed, target "
              f"{'met' if met else 'missed'}")
        # The requirement binds the detector with prediction only
        if kind == "fixed":
            verdict = met
    if kinds == ["float"]:
        print("detection: floating point alone sets the limit")
    if "noprediction" in kinds:
        print("detection: the figure without prediction is a measurement, not a requirement")
    print("TEST PASSED" if verdict else "TEST FAILED")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
