#!/usr/bin/env python3
"""Vectors for the thermal asperities through dsg_top."""

import functools
import multiprocessing
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import eq_model, top_vectors  # noqa: E402

SEED = 9400
ZONE_INDEX = 5
GAP_LEN = 512

# Asperities as (height in signal ranges, rise bits, decay bits): fast and moderate, the
# same rates at twice the height, the first height with half the rise rate and a tenth of
# the decay rate, and the fast rates at the low end of the height range
FAST = (4.0, 20, 200)
TALL = (8.0, 20, 200)
SLOW = (4.0, 40, 2000)
LOW = (2.0, 20, 200)

# Detector and highpass settings: a release at half the detection level after 256 quiet
# samples, and a pole code high enough that the slow decay left after the release stays
# below ta_level
DETECTOR = {"ta_level": 16, "ta_clip_count": 8, "ta_release": 8, "ta_hold": 4,
            "pole_code": 10, "pole_ta": 12}


def asperity_zone(lanes):
    zone = top_vectors.corner_zone(lanes)
    zone.update(DETECTOR, gap_len=GAP_LEN)
    return zone


def asperity_glb():
    glb = top_vectors.default_glb()
    glb["ta_enable"] = 1
    return glb


def pole_changes(records, span):
    return [t for t in span if records[t]["fe_pole"] != records[t - 1]["fe_pole"]]


def erased_runs(flags):
    """(first, last) sample index of each run of erased samples."""
    runs = []
    for index, flag in enumerate(flags):
        if flag and (not runs or runs[-1][1] != index - 1):
            runs.append([index, index])
        elif flag:
            runs[-1][1] = index
    return [tuple(run) for run in runs]


def build(args, snr_db=top_vectors.SECTOR_SNR_DB, zone_extra=None, settle_clocks=0):
    out, cfg = args
    lanes = cfg["lanes"]
    zone, glb = asperity_zone(lanes), asperity_glb()
    if zone_extra is not None:
        zone.update(zone_extra(lanes))
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    sm1_at = zone["preamble_len"]
    gap_at = sm1_at + glb["sm_len"]
    data_at = gap_at + zone["gap_len"] + glb["sm_len"]
    cases = (("data", data_at + 12000, SLOW), ("gap", gap_at + 40, FAST),
             ("sm1", sm1_at - 8, TALL), ("preamble", 48, FAST), ("data", data_at + 4000, LOW))
    for index, (where, start, (ratio, rise, decay)) in enumerate(cases):
        print(f"asperity_vectors: {where}: {ratio} ranges at bit {start}, rise {rise}, "
              f"decay {decay}, {snr_db} dB", flush=True)
        plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, SEED + 10 * index + lanes,
                                   snr_db=snr_db, asperities=[(start, ratio, rise, decay)]))
        if index + 1 < len(cases):
            plan.clock += settle_clocks
    outcomes = top_vectors.write_plan_scenario(out, plan, "asperity")

    # Check each read: one rise and one fall of the pole code, the loops held, the sector decoded
    records = plan.records
    build_name = "large" if lanes == 8 else "small"
    failures = []
    for index, read in enumerate(plan.reads):
        name = f"{build_name} read {index}"
        end = plan.reads[index + 1].play_clock if index + 1 < len(plan.reads) else len(records)
        span = range(max(read.play_clock, 1), end)
        active = [t for t in span if records[t]["ta_active"]]
        changes = pole_changes(records, span)
        if not active:
            failures.append(f"{name}: the asperity was not seen")
            continue
        if len(changes) != 2:
            failures.append(f"{name}: {len(changes)} pole-code changes in clocks {changes[:8]}, "
                            f"2 expected")
        if active != list(range(active[0], active[-1] + 1)):
            failures.append(f"{name}: ta_active falls inside the asperity")

        # An error clock with ta_active high moves neither the taps nor the gain
        moved = [t for t in active
                 if records[t + 5]["eq"]["acc"] != records[t + 4]["eq"]["acc"]
                 or records[t + 3]["fe_gain"] != records[t + 2]["fe_gain"]]
        if moved:
            failures.append(f"{name}: a loop moved during the asperity in clocks {moved[:8]}")

        # Every sample from the detection to the release is erased
        erased = [t for t in range(active[0] + 1, active[-1] + 2)
                  if not all(records[t]["dfe_erasure"])]
        if erased:
            failures.append(f"{name}: samples left unerased in clocks {erased[:8]}")
        outcome = outcomes[index]
        if not outcome.get("decoded"):
            failures.append(f"{name}: the sector does not decode ({outcome})")
        if cases[index][0] == "sm1" and outcome["sm2_framed"] != 1:
            failures.append(f"{name}: the read with the asperity on SM1 is not framed by SM2")
        beats, _ = top_vectors.read_capture(plan, read)
        runs = erased_runs(top_vectors.beat_samples(beats)[1]) if beats else []
        print(f"asperity_vectors: {name}: ta_active in clocks {active[0]} to {active[-1]}, "
              f"pole code changes in {changes[:8]}, erased runs in the slot {runs[:4]}",
              flush=True)
    if not any(outcome.get("erasures", 0) for outcome in outcomes):
        failures.append(f"{build_name}: no erasure reached the capture")

    return build_name, failures


def main(snr_db=top_vectors.SECTOR_SNR_DB, zone_extra=None, settle_clocks=0,
         tag="asperity_vectors"):
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    job = functools.partial(build, snr_db=snr_db, zone_extra=zone_extra,
                            settle_clocks=settle_clocks)

    # Check both builds in full, and list the scenario only for a build that passes, so that
    # the other build's test fails on the missing list and this log names every failure
    with multiprocessing.Pool(2) as pool:
        for build_name, failures in pool.imap_unordered(job, [(out, eq_model.LARGE),
                                                              (out, eq_model.SMALL)]):
            listing = out / f"scenarios_{build_name}.txt"
            listing.unlink(missing_ok=True)
            for failure in failures:
                print(f"{tag}: FAILED {failure}", flush=True)
            if failures:
                print(f"{tag}: {build_name}: {len(failures)} checks failed in the model, "
                      f"{listing.name} left out", flush=True)
            else:
                top_vectors.write_list(out, build_name, ["asperity"])
    print(f"{tag}: wrote {out}")


if __name__ == "__main__":
    main()
