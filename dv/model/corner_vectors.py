#!/usr/bin/env python3
"""Vectors for the decision-directed corner cases through dsg_top: tones and damaged taps."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, eq_model, top_21db_vectors, top_vectors  # noqa: E402

SEED = 9500
ZONE_INDEX = 6
TONE_WINDOW = 32
# A fast tracking step, so that the taps would visibly drift on the tones without the guard
TONE_MU = 8
TONE_PREAMBLE = 512
# Drift is measured in 1/64 of a tap unit, from the clock after the guard first holds
DRIFT_SHIFT = eq_model.ACC_FRAC - 6
GUARD_LATENCY = 8
# NRZ patterns of one period: 0.125, 0.375 and 0.25 of the bit rate
TONES = ((1, 1, 1, 1, 0, 0, 0, 0), (1, 0, 1, 1, 0, 1, 0, 0), (1, 1, 0, 0))
# At the operating SNR the tones fill three quarters of the data field and the
# sector's own data follows, so that the guard must also release
TONE_SNR_DB = 21.0
TONE_21DB_BITS = code.CODE_BITS * 3 // 4
TONE_21DB_SEED = SEED + 20
# Largest move of an adapted tap over the tones at 21 dB, in 1/64 of a tap unit
TONE_DRIFT_LIMIT = 128
RUNAWAY_LIMIT = 60
RUNAWAY_MU = 8
# A noise burst in the data field: start bit, length in bits and RMS over the isolated peak
BURST = (8000, 1500, 0.5)


def tone_field(bits=code.CODE_BITS):
    third = bits // 3
    return np.concatenate([top_vectors.tone_bits(third, p) for p in TONES])


def tap_drift(records, first, last, fixed, shift=eq_model.ACC_FRAC):
    """Largest change of an adapting tap between two clocks, in tap units >> (ACC_FRAC - shift)."""
    before = [a >> shift for a in records[first]["eq"]["acc"]]
    after = [a >> shift for a in records[last]["eq"]["acc"]]
    return max(abs(x - y) for i, (x, y) in enumerate(zip(before, after)) if i not in fixed)


def tone_plan(cfg, tone_window):
    lanes = cfg["lanes"]
    zone = top_vectors.corner_zone(lanes, TONE_PREAMBLE)
    zone.update(tone_window=tone_window, eq_mu_acq=TONE_MU, eq_mu_trk=TONE_MU)
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, SEED + lanes, data_bits=tone_field()))
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, SEED + 1 + lanes))
    return plan


def tone_21db_plan(cfg, tone_window=TONE_WINDOW):
    """A tone read and a random read at 21 dB, with the detector adapting."""
    lanes = cfg["lanes"]
    zone = top_vectors.default_zone(lanes, TONE_PREAMBLE)
    zone.update(top_21db_vectors.DETECTOR)
    zone.update(tone_window=tone_window, eq_mu_acq=TONE_MU, eq_mu_trk=TONE_MU)
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, TONE_21DB_SEED + lanes,
                               snr_db=TONE_SNR_DB, data_bits=tone_field(TONE_21DB_BITS)))
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, TONE_21DB_SEED + 1 + lanes,
                               snr_db=TONE_SNR_DB))
    return plan


def check_tones_21db(plan, outcomes, build_name):
    """Hold through each tone, release on the data after them, bounded drift, next read decodes."""
    records = plan.records
    read = plan.reads[0]
    lanes = plan.cfg["lanes"]
    window = plan.zone["tone_window"]
    late = 2 * window + eq_model.TONE_LATENCY
    data = [t for t in range(read.gate_rise, read.gate_fall) if records[t]["ctl"].data_field]
    part = TONE_21DB_BITS // 3 // lanes
    spans = [data[k * part:(k + 1) * part] for k in range(len(TONES))]
    tail = data[len(TONES) * part:]
    held = [[records[t]["eq"]["tone"] for t in span] for span in spans]
    fractions = [sum(h) / len(h) for h in held]
    print(f"corner_vectors: tones_21db {build_name}: guard high in "
          + ", ".join(f"{sum(h)} of {len(h)}" for h in held)
          + " clocks of the 0.125, 0.375 and 0.25 tones ("
          + ", ".join(f"{100 * f:.1f} %" for f in fractions) + ")", flush=True)
    first_held = next((k for k, h in enumerate(held[0]) if h), None)
    if first_held is None or first_held > late or not all(held[0][late:]) \
            or not all(all(h) for h in held[1:]):
        raise top_vectors.VectorError(f"tones_21db {build_name}: the guard does not hold "
                                      f"through the tones")

    # Release on the data after the tones
    tail_held = [records[t]["eq"]["tone"] for t in tail]
    released = next((k for k, h in enumerate(tail_held) if not h), None)
    print(f"corner_vectors: tones_21db {build_name}: guard released {released} clocks into "
          f"the data after the tones, high in {sum(tail_held)} of {len(tail_held)} clocks "
          f"there", flush=True)
    if released is None or released > late or any(tail_held[released:]):
        raise top_vectors.VectorError(f"tones_21db {build_name}: the guard does not release")

    # Preamble and the taps
    preamble = [t for t in range(read.gate_rise, read.gate_fall) if any(records[t]["ref_valid"])]
    if any(records[t]["eq"]["tone"] for t in preamble):
        raise top_vectors.VectorError(f"tones_21db {build_name}: the guard holds on the preamble")
    fixed = plan.model.eq.fixed
    drift = tap_drift(records, data[0], spans[-1][-1], fixed, DRIFT_SHIFT)
    frozen_from = data[first_held] + eq_model.TAP_LATENCY + 1
    held_drift = tap_drift(records, frozen_from, spans[-1][-1], fixed, 0)
    print(f"corner_vectors: tones_21db {build_name}: taps moved at most {drift}/64 over the "
          f"tones (limit {TONE_DRIFT_LIMIT}/64), by {held_drift} accumulator steps while held",
          flush=True)
    if drift > TONE_DRIFT_LIMIT or held_drift != 0:
        raise top_vectors.VectorError(f"tones_21db {build_name}: the taps drift by {drift}/64")
    if not outcomes[1].get("decoded"):
        raise top_vectors.VectorError(f"tones_21db {build_name}: the random read after the "
                                      f"tones does not decode in the model")


def check_tones(plan, outcomes, build_name):
    records = plan.records
    read = plan.reads[0]
    data = [t for t in range(read.gate_rise, read.gate_fall) if records[t]["ctl"].data_field]
    frozen = sum(records[t]["eq"]["tone"] for t in data)
    preamble = [t for t in range(read.gate_rise, read.gate_fall) if any(records[t]["ref_valid"])]
    preamble_tone = sum(records[t]["eq"]["tone"] for t in preamble)
    preamble_adapt = sum(records[t]["eq"]["lms_enable"] for t in preamble)
    fixed = plan.model.eq.fixed
    held = next(t for t in data if records[t]["eq"]["tone"]) + GUARD_LATENCY
    drift = tap_drift(records, held, data[-1], fixed, DRIFT_SHIFT)
    print(f"corner_vectors: tones {build_name}: tone guard high in {frozen} of {len(data)} "
          f"data clocks, adapting in {preamble_adapt} of {len(preamble)} known-level clocks",
          flush=True)
    if frozen < len(data) * 9 // 10 or preamble_tone or preamble_adapt < len(preamble) // 2:
        raise top_vectors.VectorError(f"tones {build_name}: the tone guard does not act "
                                      f"as specified")
    if not outcomes[1].get("decoded"):
        raise top_vectors.VectorError(f"tones {build_name}: the ordinary sector after the "
                                      f"tones does not decode in the model")

    # Show the drift that the guard prevents
    open_plan = tone_plan(plan.cfg, 0)
    open_plan.run()
    open_drift = tap_drift(open_plan.records, held, data[-1], fixed, DRIFT_SHIFT)
    print(f"corner_vectors: tones {build_name}: tap drift over the tones {drift}/64 with the "
          f"guard and {open_drift}/64 without it", flush=True)
    if drift * 2 > open_drift:
        raise top_vectors.VectorError(f"tones {build_name}: the guard leaves a drift of {drift}")


def runaway_plan(cfg):
    lanes = cfg["lanes"]
    zone = top_vectors.corner_zone(lanes)
    zone.update(eq_err_limit=RUNAWAY_LIMIT, eq_mu_trk=RUNAWAY_MU)
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    burst_at = zone["preamble_len"] + 2 * glb["sm_len"] + zone["gap_len"] + BURST[0]
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, SEED + 2 + lanes,
                               burst=(burst_at, BURST[1], BURST[2])))
    plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, SEED + 3 + lanes))
    return plan


def check_runaway(plan, outcomes, build_name):
    records = plan.records
    read = plan.reads[0]
    span = range(read.gate_rise, read.gate_fall + 2)
    runaway = [t for t in span if records[t]["eq"]["runaway"]]
    if not runaway:
        raise top_vectors.VectorError(f"runaway {build_name}: the defect set no runaway")
    fixed = plan.model.eq.fixed
    damage = tap_drift(records, runaway[0] - 200, runaway[0] + 10, fixed, DRIFT_SHIFT)
    restored = tap_drift(records, read.gate_rise, read.gate_fall + 2, fixed, 0)
    print(f"corner_vectors: runaway {build_name}: runaway from clock {runaway[0]}, taps moved "
          f"{damage}/64 in the 200 clocks before it and differ by {restored} accumulator steps "
          f"from the saved taps after the revert", flush=True)
    if restored != 0 or damage == 0:
        raise top_vectors.VectorError(f"runaway {build_name}: the taps were not restored")
    if not outcomes[1].get("decoded"):
        raise top_vectors.VectorError(f"runaway {build_name}: the next sector does not decode")


def build(args):
    out, cfg = args
    build_name = "large" if cfg["lanes"] == 8 else "small"
    plan = tone_plan(cfg, TONE_WINDOW)
    check_tones(plan, top_vectors.write_plan_scenario(out, plan, "tones"), build_name)
    plan = runaway_plan(cfg)
    check_runaway(plan, top_vectors.write_plan_scenario(out, plan, "runaway"), build_name)
    return build_name


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, build, ["tones", "runaway"], "corner_vectors")


if __name__ == "__main__":
    main()
