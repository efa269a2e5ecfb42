#!/usr/bin/env python3
"""Vectors for the thermal asperities through dsg_top."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import top_vectors  # noqa: E402

SEED = 9400
ZONE_INDEX = 5
GAP_LEN = 512

# Asperities as (height in signal ranges, rise bits, decay bits): fast and moderate, the
# same rates at twice the height, and the first height with half the rise rate and a
# tenth of the decay rate
FAST = (4.0, 20, 200)
TALL = (8.0, 20, 200)
SLOW = (4.0, 40, 2000)


def asperity_zone(lanes):
    zone = top_vectors.corner_zone(lanes)
    zone.update(gap_len=GAP_LEN, ta_level=6, ta_clip_count=8, pole_code=4, pole_ta=12)
    return zone


def asperity_glb():
    glb = top_vectors.default_glb()
    glb["ta_enable"] = 1
    return glb


def build(args):
    out, cfg = args
    lanes = cfg["lanes"]
    zone, glb = asperity_zone(lanes), asperity_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    sm1_at = zone["preamble_len"]
    gap_at = sm1_at + glb["sm_len"]
    data_at = gap_at + zone["gap_len"] + glb["sm_len"]
    cases = (("data", data_at + 12000, SLOW), ("gap", gap_at + 40, FAST),
             ("sm1", sm1_at - 8, TALL), ("preamble", 48, FAST))
    for index, (where, start, (ratio, rise, decay)) in enumerate(cases):
        print(f"asperity_vectors: {where}: {ratio} ranges at bit {start}, rise {rise}, "
              f"decay {decay}", flush=True)
        plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, SEED + 10 * index + lanes,
                                   asperities=[(start, ratio, rise, decay)]))
    outcomes = top_vectors.write_plan_scenario(out, plan, "asperity")

    # Show where the pole code moved and the loops held
    records = plan.records
    build_name = "large" if lanes == 8 else "small"
    for index, read in enumerate(plan.reads):
        span = range(read.play_clock, read.gate_fall)
        active = [t for t in span if records[t]["ta_active"]]
        poles = [t for t in span if records[t]["fe_pole"] == zone["pole_ta"]]
        if not active or not poles:
            raise top_vectors.VectorError(f"{build_name} read {index}: the asperity was not "
                                          f"seen")
        # An error clock with ta_active high moves neither the taps nor the gain
        moved = [t for t in active
                 if records[t + 5]["eq"]["acc"] != records[t + 4]["eq"]["acc"]
                 or records[t + 3]["fe_gain"] != records[t + 2]["fe_gain"]]
        if moved:
            raise top_vectors.VectorError(f"{build_name} read {index}: a loop moved during the "
                                          f"asperity in clocks {moved[:8]}")
        print(f"asperity_vectors: {build_name} read {index}: ta_active in {len(active)} clocks "
              f"from {active[0]} to {active[-1]}, pole_ta in {len(poles)} clocks from "
              f"{poles[0]} to {poles[-1]}", flush=True)
    if outcomes[0].get("erasures", 0) == 0:
        raise top_vectors.VectorError(f"{build_name}: no erasure reached the capture")
    return build_name


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, build, ["asperity"], "asperity_vectors")


if __name__ == "__main__":
    main()
