#!/usr/bin/env python3
"""Write the detector unit-test vectors (e16 and e8 subfolders) into the folder given."""

import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, det_model, ldpc_model, vecio  # noqa: E402

SEED = 4400
RUN_SEED = 4410
BUILDS = {"e16": (16, 4), "e8": (8, 3)}
SYMMETRIC = (8, 16, 8)
ASYMMETRIC = (6, 18, 10)
MID_PASS = 1200
LATE_PASS = 2000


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


# Single passes of the fixed detector

def fixed_cases(rng):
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
    return cases


def write_fixed(target_dir, engines, cases):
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
        print(f"det vectors: {target_dir.name} {name}: {wrong} hard-decision errors, "
              f"mean |LLR| {np.abs(llr).mean():.1f}", flush=True)
    vecio.write_lines(target_dir / "cases.txt", names)


# Sectors with distorted levels and data-dependent, correlated noise

def distorted_sector(rng, target, erasures=False):
    """Levels stretched on the positive side and moved by a pattern-dependent offset.

    The noise is larger on transitions and correlated from bit to bit, so
    that both the predictor and the level adaptation have something to find.
    """
    cw, tail, clean = sector(rng, target)
    bits = np.concatenate([[(tail >> 1) & 1, tail & 1], cw, det_model.postamble_bits()])
    transition = bits[2:] != bits[1:-1]
    level = np.where(clean > 0, 1.2 * clean, 0.9 * clean) + np.where(transition, 2.0, -1.0)
    white = rng.standard_normal(clean.size + 2)
    colored = white[2:] + 0.6 * white[1:-1] - 0.2 * white[:-2]
    sigma = np.where(transition, 4.5, 3.0)
    samples = np.clip(np.round(level + sigma * colored), -64, 63).astype(np.int64)
    er = erasure_map(rng) if erasures else np.zeros(clean.size, dtype=bool)
    samples[er] = rng.integers(-64, 64, size=int(er.sum()))
    return {"cw": cw, "tail": tail, "samples": samples, "er": er}


def zone(zone_id, target, **fields):
    desc = {"zone_id": zone_id, "target_g0": target[0],
            "target_g1": target[1], "target_g2": target[2],
            "det_level": list(det_model.levels(target)), "det_var_init": 0, "det_mu_coef": 0,
            "det_mu_level": 0, "det_mu_var": 0, "det_llr_scale": 0, "det_np_enable": 0,
            "det_level_adapt": 0}
    desc.update(fields)
    return desc


def run_plans(rng):
    """Each run as a list of passes (sector, zone, global_iter, cancel_at)."""
    adapt = zone(3, SYMMETRIC, det_var_init=240, det_mu_coef=3, det_mu_level=5,
                 det_mu_var=11, det_llr_scale=4, det_np_enable=1, det_level_adapt=1)
    other = zone(7, ASYMMETRIC, det_var_init=400, det_mu_coef=2, det_mu_level=4,
                 det_mu_var=10, det_llr_scale=3, det_np_enable=1, det_level_adapt=0)
    recommit = zone(7, ASYMMETRIC, det_level=[-30, -14, 4, 20, -20, -4, 14, 34],
                    det_var_init=300, det_mu_coef=4, det_mu_level=5, det_mu_var=11,
                    det_llr_scale=5, det_np_enable=0, det_level_adapt=1)
    skipped = zone(12, SYMMETRIC, det_level=[-36, -18, 2, 20, -20, -2, 18, 38],
                   det_var_init=200, det_mu_coef=3, det_mu_level=5, det_mu_var=11,
                   det_llr_scale=4, det_np_enable=1, det_level_adapt=1)

    sectors = {}

    def new(name, target, erasures=False):
        sectors[name] = distorted_sector(rng, target, erasures)
        return name

    # Several sectors of one zone, one of them with erasures
    runs = {}
    runs["adapt"] = [(new(f"a{n}", SYMMETRIC, erasures=(n == 2)), adapt, 0, 0) for n in range(5)]

    # Zone change, a recommit of that zone, and a zone whose first sector was never detected
    runs["zones"] = [
        (new("z0", SYMMETRIC), adapt, 0, 0),
        (new("z1", SYMMETRIC), adapt, 0, 0),
        (new("z2", ASYMMETRIC), other, 0, 0),
        (new("z3", ASYMMETRIC), other, 0, 0),
        (new("z4", ASYMMETRIC), recommit, 0, 0),
        (new("z5", ASYMMETRIC), recommit, 0, 0),
        (new("z6", SYMMETRIC), skipped, 0, 0),
        (new("z7", SYMMETRIC), skipped, 0, 0),
    ]

    # Cancelled first passes, with the same tag and with a new one
    runs["cancel"] = [
        (new("c0", SYMMETRIC), adapt, 0, 0),
        (new("c1", SYMMETRIC), adapt, 0, MID_PASS),
        (new("c2", SYMMETRIC), adapt, 0, 0),
        (new("c3", SYMMETRIC), adapt, 0, LATE_PASS),
        (new("c4", SYMMETRIC), adapt, 0, 0),
        (new("c5", ASYMMETRIC), other, 0, 1),
        (new("c6", ASYMMETRIC), other, 0, 0),
    ]

    # Later passes of a sector that use its first pass's set after the set has moved on
    runs["global"] = [
        (new("g0", SYMMETRIC), adapt, 0, 0),
        (new("g1", SYMMETRIC), adapt, 0, 0),
        ("g0", adapt, 1, 0),
        (new("g2", SYMMETRIC), adapt, 0, 0),
        ("g1", adapt, 1, 0),
        ("g0", adapt, 2, 0),
        ("g1", adapt, 2, MID_PASS),
        (new("g3", SYMMETRIC), adapt, 0, 0),
        ("g2", adapt, 1, 0),
    ]

    # A recommit of the zone after sixteen others, which a 4-bit commit count would
    # not tell apart from the running set: its mark reloads the new values
    wrapped = dict(adapt, det_var_init=600, det_llr_scale=6, det_level_adapt=0,
                   det_level=[-20, -10, 0, 10, -10, 0, 10, 20])
    runs["epoch_wrap"] = [
        (new("w0", SYMMETRIC), adapt, 0, 0),
        (new("w1", SYMMETRIC), adapt, 0, 0),
        (new("w2", SYMMETRIC), wrapped, 0, 0),
        (new("w3", SYMMETRIC), wrapped, 0, 0),
    ]

    # Unshifted sums drive every running value to its limits
    extreme = zone(20, ASYMMETRIC, det_level=[-64, -40, -10, 20, -20, 10, 40, 63],
                   det_var_init=0, det_mu_coef=0, det_mu_level=0, det_mu_var=0,
                   det_llr_scale=15, det_np_enable=1, det_level_adapt=1)
    runs["limits"] = [(new(f"l{n}", ASYMMETRIC), extreme, 0, 0) for n in range(3)]
    return runs, sectors


def limits_missed(used, running, llr_scale):
    """Pass-set and running limits that the passes of the limits run never reach."""
    # Expect logvar to span what the variance limits give at this scale. Even scale 15
    # stops at 125, two below the 7-bit limit of 127.
    ivar, logvar = det_model.inverse_variance(np.array(det_model.VAR_LIMITS), llr_scale)
    wanted = [
        (used, "level", (-512, 511)),
        (used, "c1", (-32, 31)),
        (used, "c2", (-32, 31)),
        (used, "bias", (-1024, 1023)),
        (used, "ivar", (int(ivar[1]), int(ivar[0]))),
        (used, "logvar", (int(logvar[0]), int(logvar[1]))),
        (running, "level", det_model.LEVEL_LIMITS),
        (running, "coef1", det_model.COEF_LIMITS),
        (running, "coef2", det_model.COEF_LIMITS),
        (running, "offset", det_model.COEF_LIMITS),
        (running, "var", det_model.VAR_LIMITS),
    ]
    missed = []
    for sets, name, (low, high) in wanted:
        reached = (min(int(v[name].min()) for v in sets), max(int(v[name].max()) for v in sets))
        kind = "pass-set" if sets is used else "running"
        print(f"det vectors: limits run, {kind} {name} from {reached[0]} to {reached[1]}, "
              f"limits {low} and {high}", flush=True)
        if reached != (low, high):
            missed.append(f"{kind} {name}")
    return missed


def reload_marks(plan):
    """The buffer's mark of each pass: the first first pass of each commit."""
    marks = []
    loaded = None
    for _, desc, global_iter, _ in plan:
        marks.append(global_iter == 0 and desc is not loaded)
        if global_iter == 0:
            loaded = desc
    return marks


def first_llrs(engines, slots, plan, sectors, marks):
    """Channel LLRs of the first passes of a run, with the given marks."""
    dset = det_model.DetectorSet(engines)
    slot_of = {}
    out = []
    for (name, desc, global_iter, cancel_at), mark in zip(plan, marks):
        if global_iter:
            raise ValueError("first_llrs takes first passes only")
        slot = slot_of.setdefault(name, len(slot_of) % slots)
        sec = sectors[name]
        pass_desc = dict(desc, sm_tail=sec["tail"], global_iter=0, reload=int(mark))
        llr, _ = dset.run_pass(sec["samples"], sec["er"], np.zeros(code.CODE_BITS, np.int64),
                               pass_desc, slot, cancel=bool(cancel_at))
        out.append(llr)
    return out


def write_runs(target_dir, engines, slots, runs, sectors):
    names = []
    missed = []
    for run, plan in runs.items():
        dset = det_model.DetectorSet(engines)
        slot_of = {}
        prior_of = {}
        lines = []
        used = []
        running = []
        marks = reload_marks(plan)
        for n, (name, desc, global_iter, cancel_at) in enumerate(plan):
            sec = sectors[name]
            if global_iter == 0:
                slot_of[name] = len(slot_of) % slots
                prior_of[name] = np.zeros(code.CODE_BITS, dtype=np.int64)
            slot = slot_of[name]
            pass_desc = dict(desc, sm_tail=sec["tail"], global_iter=global_iter,
                             reload=int(marks[n]))
            prior = prior_of[name]
            llr, applied = dset.run_pass(sec["samples"], sec["er"], prior, pass_desc, slot,
                                         cancel=bool(cancel_at))

            fields = [slot, cancel_at, desc["target_g0"], desc["target_g1"], desc["target_g2"],
                      sec["tail"], global_iter, desc["zone_id"], int(marks[n])]
            fields += list(desc["det_level"])
            fields += [desc[f] for f in ("det_var_init", "det_mu_coef", "det_mu_level",
                                         "det_mu_var", "det_llr_scale", "det_np_enable",
                                         "det_level_adapt")]
            fields.append(int(applied))
            lines.append(" ".join(str(int(v)) for v in fields))

            words = det_model.sample_words(sec["samples"], sec["er"])
            vecio.write_lines(target_dir / f"{run}.{n}.smp",
                              [vecio.pack_hex(w, 8, 64) for w in words])
            vecio.write_llr_words(target_dir / f"{run}.{n}.pri",
                                  prior if global_iter else np.zeros(code.CODE_BITS, int))
            if cancel_at:
                print(f"det vectors: {target_dir.name} {run}.{n}: sector {name} slot {slot}, "
                      f"cancelled {cancel_at} clocks after the start", flush=True)
                continue
            vecio.write_llr_words(target_dir / f"{run}.{n}.llr", llr)

            # Feed the next pass of this sector with the decoder's extrinsics
            prior_of[name] = ldpc_model.decode(llr.reshape(code.BLOCK_COLS, code.CIRC), 2,
                                               1)["ext"].reshape(-1)
            wrong = int(((llr < 0) != sec["cw"]).sum())
            state = dset.state()
            used.append(state["copies"][slot])
            running.append(state)
            print(f"det vectors: {target_dir.name} {run}.{n}: sector {name} slot {slot} "
                  f"zone {desc['zone_id']} reload {int(marks[n])} global {global_iter}, "
                  f"{wrong} hard-decision errors, mean |LLR| {np.abs(llr).mean():.1f}, "
                  f"sums applied {int(applied)}, levels {(state['level'] >> 8).tolist()}",
                  flush=True)
        vecio.write_lines(target_dir / f"{run}.run", lines)
        names.append(run)

        # Check that the recommit's reload changes what the detector gives
        if run == "epoch_wrap":
            dropped = [m and n < 2 for n, m in enumerate(marks)]
            with_mark = first_llrs(engines, slots, plan, sectors, marks)
            without = first_llrs(engines, slots, plan, sectors, dropped)
            moved = [n for n, (a, b) in enumerate(zip(with_mark, without))
                     if not np.array_equal(a, b)]
            print(f"det vectors: {target_dir.name} epoch_wrap: without the recommit's reload "
                  f"the LLRs of passes {moved} would change", flush=True)
            if not moved:
                missed.append(f"{target_dir.name} epoch_wrap reload")

        # Check that the limits run still drives every value to both ends
        if run == "limits":
            missed += [f"{target_dir.name} {m}" for m in
                       limits_missed(used, running, plan[0][1]["det_llr_scale"])]
    vecio.write_lines(target_dir / "runs.txt", names)
    return missed


def main(builds=None):
    out = pathlib.Path(sys.argv[1])
    start = time.time()

    # Build the case inputs once for both builds
    cases = fixed_cases(np.random.default_rng(SEED))
    runs, sectors = run_plans(np.random.default_rng(RUN_SEED))

    missed = []
    for folder, (engines, slots) in (builds or BUILDS).items():
        target_dir = out / folder
        target_dir.mkdir(parents=True, exist_ok=True)
        write_fixed(target_dir, engines, cases)
        missed += write_runs(target_dir, engines, slots, runs, sectors)
    print(f"det vectors: done in {time.time() - start:.0f} s")
    if missed:
        print(f"det vectors: not reached: {', '.join(missed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
