#!/usr/bin/env python3
"""Vectors for a missed SM1, a sync timeout and MR asymmetry through dsg_top."""

import functools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import records, top_vectors, waveform, zone_vectors  # noqa: E402

SEED = 9600
ZONE_INDEX = 9
PW50 = 2.5
# Positive peaks 10 % above the negative ones
ASYMMETRY = 0.10


def asym_code(zone):
    """asym_a that cancels the waveform's asymmetry at the zone's initial gain."""
    peak_lsb = waveform.amplitude(PW50, zone["gain_init"]) / waveform.WAVE_PER_LSB
    return int(round(ASYMMETRY * 4096 / peak_lsb))


def data_mse(plan, read):
    """Mean squared slicer error over the second half of a read's data field."""
    data = [r for r in plan.records[read.gate_rise:read.gate_fall] if r["ctl"].data_field]
    errors = np.array([r["eq"]["eq_err"] for r in data[len(data) // 2:]], dtype=np.float64)
    return float(np.mean(errors ** 2))


def corner_zone(lanes, detector):
    zone = top_vectors.corner_zone(lanes)
    return zone_vectors.detector_on(zone) if detector else zone


def sync_plan(cfg, snr_db=top_vectors.SECTOR_SNR_DB, detector=False, seed=SEED):
    lanes = cfg["lanes"]
    zone = corner_zone(lanes, detector)
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, seed + lanes, snr_db=snr_db,
                               marks_flipped=(1,)))
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, seed + 1 + lanes, snr_db=snr_db,
                               marks_flipped=(1, 2)))
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, seed + 2 + lanes, snr_db=snr_db))
    return plan


def check_sync(plan, outcomes, build_name, framing=0):
    """Stop unless the reads show their cases, the last one framed as given (None for any)."""
    missed, timeout, normal = outcomes
    if not (missed.get("sm2_framed") and missed.get("decoded")):
        raise top_vectors.VectorError(f"sync {build_name}: SM2 does not frame the sector")
    if timeout["reason"] != records.END_SYNC_TIMEOUT:
        raise top_vectors.VectorError(f"sync {build_name}: no sync timeout")
    restores = [t for t in range(plan.reads[1].gate_rise, plan.reads[1].gate_fall)
                if plan.records[t]["ctl"].restore]
    print(f"sync_vectors: {build_name}: restore in clocks {restores}", flush=True)
    if not normal.get("decoded") or framing not in (None, normal["sm2_framed"]):
        raise top_vectors.VectorError(f"sync {build_name}: the read after the timeout fails")


def asym_plan(cfg, corrected, snr_db=top_vectors.SECTOR_SNR_DB, detector=False, seed=SEED):
    lanes = cfg["lanes"]
    zone = corner_zone(lanes, detector)
    zone["asym_a"] = asym_code(zone) if corrected else 0
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, seed + 3 + lanes, pw50=PW50,
                               snr_db=snr_db, asymmetry=ASYMMETRY))
    return plan


def build(args, snr_db=top_vectors.SECTOR_SNR_DB, detector=False, seeds=None, framing=0):
    out, cfg = args
    build_name = "large" if cfg["lanes"] == 8 else "small"
    seed = SEED if seeds is None else seeds[build_name]
    plan = sync_plan(cfg, snr_db, detector, seed)
    check_sync(plan, top_vectors.write_plan_scenario(out, plan, "sync"), build_name, framing)

    # Asymmetry with its correction, against the same read uncorrected
    plan = asym_plan(cfg, True, snr_db, detector, seed)
    outcome = top_vectors.write_plan_scenario(out, plan, "asymmetry")[0]
    bare = asym_plan(cfg, False, snr_db, detector, seed)
    bare.run()
    corrected_mse = data_mse(plan, plan.reads[0])
    bare_mse = data_mse(bare, bare.reads[0])
    print(f"sync_vectors: asymmetry {build_name}: asym_a {plan.zone['asym_a']}, slicer MSE "
          f"{corrected_mse:.2f} corrected and {bare_mse:.2f} uncorrected", flush=True)
    if not outcome.get("decoded") or corrected_mse >= bare_mse:
        raise top_vectors.VectorError(f"asymmetry {build_name}: the correction does not help")
    return build_name


def main(tag="sync_vectors", partial=False, **point):
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, functools.partial(build, **point), ["sync", "asymmetry"], tag,
                           partial=partial)


if __name__ == "__main__":
    main()
