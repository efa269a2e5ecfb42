#!/usr/bin/env python3
"""Vectors for a write gate that rises while the rest of an underrun sector is discarded."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (corner, dry_vectors, regmap, reset_vectors, top_vectors,  # noqa: E402
                   write_model)

SEED = 5270
UNDERRUN_WORD = 300
CLOCK_HALF_PS = 1111
HOST_HALF_PS = 2777
OVERLAP_HOST_CLOCKS = 100
ALL = 0xFFFFFFFF


def build_plan(out, build, lanes):
    plan = corner.Plan(out, build, lanes, SEED)
    rng = np.random.default_rng(SEED)
    zone, _ = reset_vectors.zones(lanes)
    glb = top_vectors.default_glb()
    zone_index = reset_vectors.ZONE
    words = corner.host_words(rng, 3)

    # Hold the stream until shortly before the underrun sector leaves the port, so that the
    # rest of its words are still being discarded when the next gate rises
    bits, _ = write_model.sector(words[0], zone, glb)
    missing_at = write_model.data_start(zone, glb) + 32 * UNDERRUN_WORD
    port_clocks = (bits.size - missing_at) // lanes
    stall = port_clocks * CLOCK_HALF_PS // HOST_HALF_PS - OVERLAP_HOST_CLOCKS
    plan.sector(words[0], zone, glb, underrun_at=UNDERRUN_WORD, stall_at=UNDERRUN_WORD,
                stall_len=stall)
    plan.sector(words[1], zone, glb, underrun_at=0)
    plan.sector(words[2], zone, glb)
    plan.apb(corner.write_globals(glb) + corner.write_entry(zone_index, zone)
             + [("W", regmap.ZONE_SEL, zone_index)] + corner.poll_zone(zone_index, 1))

    # The next sector starts after the discarded words, so it finds none and runs dry too
    plan.step("write", 0)
    plan.step("write_dry", 1)
    plan.apb(dry_vectors.status(2, dry_vectors.WR_UNDERRUN | reset_vectors.WR_DONE))
    plan.step("write", 2)
    plan.apb(dry_vectors.status(3, reset_vectors.WR_DONE))
    plan.finish()


def main():
    corner.write_builds("dry_overlap_vectors", build_plan)


if __name__ == "__main__":
    main()
