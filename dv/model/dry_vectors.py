#!/usr/bin/env python3
"""Vectors for write sectors that find the write stream empty, both builds."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import corner, regmap, reset_vectors, top_vectors  # noqa: E402

SEED = 5230
LATE_WORDS_CLOCKS = 8000
ALL = 0xFFFFFFFF
WR_UNDERRUN = 0x08


def status(count, value):
    return [("P", reset_vectors.WR_COUNT, count, ALL, regmap.POLL_LIMIT),
            ("R", reset_vectors.WR_STATUS, value, ALL)]


def build_plan(out, build, lanes):
    plan = corner.Plan(out, build, lanes, SEED)
    rng = np.random.default_rng(SEED)
    zone, _ = reset_vectors.zones(lanes)
    glb = top_vectors.default_glb()
    zone_index = reset_vectors.ZONE
    words = corner.host_words(rng, 5)

    # Sector 0 reaches the stream only after its gate, sector 3 is the first after a reset
    plan.sector(words[0], zone, glb, underrun_at=0, stall_at=0, stall_len=LATE_WORDS_CLOCKS)
    plan.sector(words[1], zone, glb)
    plan.sector(words[2], zone, glb)
    plan.sector(words[3], zone, glb, underrun_at=0)
    plan.sector(words[4], zone, glb)
    plan.apb(corner.write_globals(glb) + corner.write_entry(zone_index, zone)
             + [("W", regmap.ZONE_SEL, zone_index)] + corner.poll_zone(zone_index, 1))

    # Gate before any word: zeros from the data field on, and the late sector is discarded
    plan.step("write_dry", 0)
    plan.apb(status(1, WR_UNDERRUN | reset_vectors.WR_DONE))
    plan.step("write", 1)
    plan.apb(status(2, reset_vectors.WR_DONE))

    # Gate while the host side still discards the sector that a channel reset cut
    plan.step("chan_reset", 200, "none", f"{reset_vectors.WR_COUNT:03x}", f"{2:08x}",
              f"{ALL:08x}")
    plan.apb(corner.poll_zone(zone_index, 2))
    plan.step("write_dry", 3)
    plan.apb(status(3, WR_UNDERRUN | reset_vectors.WR_DONE))
    plan.step("write", 4)
    plan.apb(status(4, reset_vectors.WR_DONE))
    plan.finish()


def main():
    corner.write_builds("dry_vectors", build_plan)


if __name__ == "__main__":
    main()
