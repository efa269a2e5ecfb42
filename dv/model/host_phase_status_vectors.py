#!/usr/bin/env python3
"""Vectors for ZONE_STATUS read in the first host clock after short channel resets."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import corner, regmap, reset_vectors, top_vectors  # noqa: E402

SEED = 5330
ZONE = reset_vectors.ZONE

# Phase in thousandths of the host period and length of each reset. At the 180 MHz host clock
# the first two end before the first host clock edge after the fall (E1) and the next two
# between E1 and E2, so their reads start before E3 and find ZONE_STATUS as it was before the
# reset. The last ends after E3, and its read finds the set not valid and busy.
RESETS = [(3, "150ps"), (500, "1200ps"), (958, "2000ps"), (999, "400ps"), (250, "3h")]


def build_plan(out, build, lanes):
    plan = corner.Plan(out, build, lanes, SEED)
    rng = np.random.default_rng(SEED)
    zone, _ = reset_vectors.zones(lanes)
    glb = top_vectors.default_glb()

    # Give the source one sector for each reset to discard, and one more
    for words in corner.host_words(rng, len(RESETS) + 1):
        plan.sector(words, zone, glb)
    plan.apb(corner.write_globals(glb) + corner.write_entry(ZONE, zone)
             + [("W", regmap.ZONE_SEL, ZONE)] + corner.poll_zone(ZONE, 1))

    # Read ZONE_STATUS in the first host clock after each reset, then wait for the set
    value, _ = corner.zone_status(ZONE, 0, valid=False, busy=True)
    for number, (phase, hold) in enumerate(RESETS):
        early, early_mask = corner.zone_status(ZONE, number + 1)
        plan.step("phase_reset", "read", 0, 0, phase, hold, f"{regmap.ZONE_STATUS:03x}",
                  f"{value:08x}", f"{0x300:08x}", f"{early:08x}", f"{early_mask:08x}")
        plan.apb(corner.poll_zone(ZONE, number + 2))
    plan.finish()


def main():
    corner.write_builds("host_phase_status_vectors", build_plan)


if __name__ == "__main__":
    main()
