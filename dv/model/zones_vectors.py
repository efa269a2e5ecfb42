#!/usr/bin/env python3
"""Vectors for the top-level zone tests: write then read in three zones, and zone swaps."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import corner, eq_model, frontend, regmap, top_vectors, write_model  # noqa: E402

SEED = 6620
FREQ_UNIT_PPM = 1e6 / (4096 * 128)
FRAMING_CLOCKS = 64
WR_COUNT = 0x03C
WR_STATUS = 0x038
RECORD_COUNT = 0x02C
WR_DONE = 0x10
ALL = 0xFFFFFFFF

# Zone, channel clock half period, frequency offset and the values that differ per zone
ZONES = (
    {"index": 0, "half_ps": 4444, "ppm": -40.0, "preamble_len": 256, "gap_len": 128,
     "precomp": [0x0, 0x2, 0x4, 0x6, 0x8, 0xA, 0xC, 0xE],
     "glb": {"sm1": 0x5AC3, "sm2": 0x3C5A, "sm_len": 16}},
    {"index": 14, "half_ps": 2222, "ppm": 30.0, "preamble_len": 224, "gap_len": 64,
     "precomp": [0x1, 0x3, 0x5, 0x7, 0x9, 0xB, 0xD, 0xF],
     "glb": {"sm1": 0xB38E5C, "sm2": 0x4C71A3, "sm_len": 24}},
    {"index": 31, "half_ps": 1111, "ppm": 60.0, "preamble_len": 200, "gap_len": 48,
     "precomp": [0xF, 0x1, 0xE, 0x2, 0xD, 0x3, 0xC, 0x4],
     "glb": {"sm1": 0xE13A96C5, "sm2": 0x2B74D0F9, "sm_len": 32}},
)

# Zones of the swap test, with a target that the write path must not use
SWAP_TARGETS = ((8, 0, -8), (6, 0, -6), (10, 0, -10))


def zone_values(lanes, spec):
    zone = top_vectors.default_zone(lanes, preamble_len=spec["preamble_len"])
    zone["gap_len"] = spec["gap_len"]
    zone["precomp"] = list(spec["precomp"])
    zone["tim_freq"] = int(round(spec["ppm"] / FREQ_UNIT_PPM * lanes))
    glb = top_vectors.default_glb()
    glb.update(spec["glb"])
    return zone, glb


def commit(spec, zone, glb, epoch):
    return (corner.write_globals(glb) + corner.write_entry(spec["index"], zone)
            + [("W", regmap.ZONE_SEL, spec["index"])] + corner.poll_zone(spec["index"], epoch))


def check_framing(cfg, zone, glb, plan, wave_index, freq_ppm):
    """Run the closed-loop model over a read and require SM1 to frame the data field."""
    _, offset, _, rise, fall = plan.waves[wave_index]

    # Stop the model soon after the marks, where the framing is decided
    marks = zone["preamble_len"] + 2 * write_model.written_sm_len(glb["sm_len"]) + zone["gap_len"]
    clocks = rise + marks // cfg["lanes"] + FRAMING_CLOCKS
    _, model = frontend.run(cfg, zone, glb, plan.wave_data[wave_index], offset, rise, fall, clocks)
    events = model.events
    print(f"zones_vectors: {plan.build} read {wave_index} at {freq_ppm:+.0f} ppm, "
          f"tim_freq {zone['tim_freq']}: events {events}")
    if events.get("mark") != 1:
        sys.exit(f"zones_vectors: the model does not frame read {wave_index} by SM1")


def zones_plan(out, build, cfg):
    lanes = cfg["lanes"]
    plan = corner.Plan(out, build, lanes, SEED)
    rng = np.random.default_rng(SEED)
    expected = []
    reads = []
    for i, spec in enumerate(ZONES):
        zone, glb = zone_values(lanes, spec)
        words = code_words(rng)
        sector, bits = plan.sector(words, zone, glb)
        wave = plan.wave(bits, zone, words, freq_ppm=spec["ppm"])
        check_framing(cfg, zone, glb, plan, wave, spec["ppm"])
        expected.append(corner.decoded(i, spec["index"], words))
        reads.append((spec, zone, glb, sector, wave))

    # Write and read back in each zone at its own channel clock
    for i, (spec, zone, glb, sector, wave) in enumerate(reads):
        plan.records(f"zone{i}", [expected[i]])
        plan.step("clock", spec["half_ps"])
        plan.apb(commit(spec, zone, glb, i + 1))
        plan.step("write", sector)
        plan.step("read", wave)
        plan.step("drain")
        plan.apb([("P", WR_COUNT, i + 1, ALL, regmap.POLL_LIMIT), ("R", WR_STATUS, WR_DONE, ALL),
                  ("R", RECORD_COUNT, i + 1, ALL)])
    plan.finish()


def swap_plan(out, build, cfg):
    lanes = cfg["lanes"]
    plan = corner.Plan(out, build, lanes, SEED + 1)
    rng = np.random.default_rng(SEED + 1)
    sets = []
    for spec, target in zip(ZONES, SWAP_TARGETS):
        zone, glb = zone_values(lanes, spec)
        g0, g1, g2 = target
        zone.update({"g0": g0, "g1": g1, "g2": g2})
        zone["det_level"] = [eq_model.target_level(g0, g1, g2, (b & 1, (b >> 1) & 1, (b >> 2) & 1))
                             for b in range(8)]
        sets.append((spec, zone, glb))

    # Program the first zone, then commit each next zone while the sector before it is written
    plan.apb(commit(*sets[0], 1))
    for i, (spec, zone, glb) in enumerate(sets):
        sector, _ = plan.sector(code_words(rng), zone, glb)
        if i + 1 < len(sets):
            plan.step("write_swap", sector, plan.script(commit(*sets[i + 1], i + 2)))
        else:
            plan.step("write", sector)
        plan.apb([("P", WR_COUNT, i + 1, ALL, regmap.POLL_LIMIT), ("R", WR_STATUS, WR_DONE, ALL)])
    plan.finish()


def code_words(rng):
    return corner.host_words(rng, 1)[0]


def main():
    run(zones_plan)


def run(make_plan):
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        print(f"zones_vectors: modelling the {build} build", flush=True)
        make_plan(out, build, cfg)
    print(f"zones_vectors: wrote {out}")


if __name__ == "__main__":
    main()
