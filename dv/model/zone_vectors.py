#!/usr/bin/env python3
"""Vectors for reads across the zone range and a zone swap between two reads."""

import functools
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import det_model, top_21db_vectors, top_vectors  # noqa: E402

SEED = 9700
# Zones as (index, frequency offset in ppm)
INNER = (0, -300.0)
MIDDLE = (12, 250.0)
SWAP_FROM = 3
TOP = (31, 400.0)
TOP_TARGET = 10

# Detector prediction and level adaptation for the second swap, with the seeds
# and shifts of the 21 dB closed-loop test and levels seeded from each target
DETECTOR_ON = top_21db_vectors.DETECTOR


def range_zone(lanes, ppm):
    zone = top_vectors.corner_zone(lanes)
    zone["tim_freq"] = top_vectors.freq_code(ppm, lanes)
    return zone


def top_zone(lanes, ppm):
    """A zone that differs from the default in every read-side value."""
    zone = top_vectors.corner_zone(lanes, 256)
    scale = TOP_TARGET / 8
    zone.update({
        "g0": TOP_TARGET, "g1": 0, "g2": -TOP_TARGET,
        "tap_init": [int(round(v * scale)) for v in zone["tap_init"]],
        "gap_len": 96, "sync_tol": 1, "lock_timeout": 300,
        "sync_margin": int(round(zone["sync_margin"] * scale)),
        "eq_mu_acq": 9, "eq_mu_trk": 11, "eq_gear": 300, "eq_err_thresh": 12,
        "eq_err_limit": 200, "tone_window": 40, "tone_miss": 18, "tone_hyst": 10,
        "gain_init": 136, "agc_acq": 5, "agc_trk": 8, "agc_gear": 240,
        "tim_kp_acq": 5, "tim_kp_trk": 7, "tim_ki_acq": 11, "tim_ki_trk": 13, "tim_gear": 240,
        "tim_freq": top_vectors.freq_code(ppm, lanes), "dfe_acq": 5, "dfe_trk": 8,
        "ta_level": 20, "ta_clip_count": 16, "ta_release": 12, "ta_hold": 6,
        "pole_code": 5, "pole_ta": 11,
        "iter_local": 5, "iter_global": 3,
    })
    return zone


def detector_on(zone):
    """The zone with prediction and level adaptation on, the levels seeded from its target."""
    levels = det_model.levels((zone["g0"], zone["g1"], zone["g2"]))
    return dict(zone, **DETECTOR_ON, det_level=[int(v) for v in levels])


def swap_zones(lanes):
    """Global settings and the two zones of a swap, the asperity detector idle in the first."""
    glb = top_vectors.default_glb()
    glb["ta_enable"] = 1
    first = top_vectors.corner_zone(lanes)
    first.update(ta_level=255, ta_clip_count=0)
    return glb, first, top_zone(lanes, TOP[1])


def check(outcomes, name, build_name, framing=0):
    """Stop unless every read decodes, framed as given (any framing if framing is None)."""
    for index, outcome in enumerate(outcomes):
        if not outcome.get("decoded") or framing not in (None, outcome["sm2_framed"]):
            raise top_vectors.VectorError(f"{name} {build_name}: read {index} fails in the model")


def single(cfg, out, name, zone_index, ppm, seed, snr_db=top_vectors.SECTOR_SNR_DB,
           detector=False):
    zone = range_zone(cfg["lanes"], ppm)
    if detector:
        zone = detector_on(zone)
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, zone_index)
    plan.read(top_vectors.Read(cfg, zone, glb, zone_index, seed, snr_db=snr_db, freq_ppm=ppm))
    return top_vectors.write_plan_scenario(out, plan, name)


def build(args, snr_db=top_vectors.SECTOR_SNR_DB, detector=False, framing=0, top_seed=SEED + 3):
    out, cfg = args
    lanes = cfg["lanes"]
    build_name = "large" if lanes == 8 else "small"
    lists = {}
    check(single(cfg, out, "inner", *INNER, SEED + lanes, snr_db, detector), "inner",
          build_name, framing)
    lists["inner"] = ["inner"]
    if not detector:
        check(single(cfg, out, "middle", *MIDDLE, SEED + 1 + lanes), "middle", build_name)
        lists["middle"] = ["middle"]

    # Swap from the default zone to the top zone between two reads
    def swap(name, first, second):
        plan = top_vectors.Plan(cfg, first, glb, SWAP_FROM)
        plan.read(top_vectors.Read(cfg, first, glb, SWAP_FROM, SEED + 2 + lanes, snr_db=snr_db))
        plan.commit(second, glb, TOP[0], epoch=2)
        plan.read(top_vectors.Read(cfg, second, glb, TOP[0], top_seed + lanes, snr_db=snr_db,
                                   freq_ppm=TOP[1]))
        check(top_vectors.write_plan_scenario(out, plan, name), name, build_name, framing)
        lists[name] = [name]

    # Swap with the detector's fields zero and with prediction and level adaptation on in both
    # zones, the latter alone when every zone adapts
    glb, first, second = swap_zones(lanes)
    if detector:
        swap("swap", detector_on(first), detector_on(second))
    else:
        swap("swap", first, second)
        swap("swap_np", detector_on(first), detector_on(second))
    return build_name, lists


def main(tag="zone_vectors", **point):
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, functools.partial(build, **point), [], tag)


if __name__ == "__main__":
    main()
