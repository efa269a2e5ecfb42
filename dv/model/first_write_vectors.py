#!/usr/bin/env python3
"""Vectors for the write gate and the write-stream word in the first clock after each reset."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import corner, regmap, reset_vectors, top_vectors  # noqa: E402

SEED = 5190
RESET_CLOCKS = 100
STATUS_WAIT_CLOCKS = 400
INT_WRITE = 0x18
ALL = 0xFFFFFFFF


def refused(count):
    """The refused gate has ended with its status in the registers."""
    return [("R", reset_vectors.WR_COUNT, count, ALL),
            ("R", reset_vectors.WR_STATUS, reset_vectors.WR_REFUSED, ALL),
            ("R", reset_vectors.INT_STATUS, INT_WRITE, INT_WRITE)]


def written(count):
    """The last sector was written whole."""
    return [("R", reset_vectors.WR_COUNT, count, ALL),
            ("R", reset_vectors.WR_STATUS, reset_vectors.WR_DONE, ALL)]


def build_plan(out, build, lanes):
    plan = corner.Plan(out, build, lanes, SEED)
    rng = np.random.default_rng(SEED)
    zone, _ = reset_vectors.zones(lanes)
    glb = top_vectors.default_glb()
    zone_index = reset_vectors.ZONE
    commit = (corner.write_globals(glb) + corner.write_entry(zone_index, zone)
              + [("W", regmap.ZONE_SEL, zone_index)])
    for words in corner.host_words(rng, 5):
        plan.sector(words, zone, glb)
    plan.apb(commit + corner.poll_zone(zone_index, 1))

    # Channel reset, write gate in the first clock after it; sector 0 is discarded
    plan.step("chan_reset", RESET_CLOCKS, "write", f"{reset_vectors.WR_COUNT:03x}", f"{0:08x}",
              f"{ALL:08x}")
    plan.step("wait", STATUS_WAIT_CLOCKS)
    plan.apb(refused(1) + corner.poll_zone(zone_index, 2))
    plan.step("write", 1)

    # Host reset, write gate in the first clock after it; sector 2 is dropped
    plan.step("host_reset", reset_vectors.HOST_RESET_CLOCKS, "write", f"{regmap.SM1:03x}",
              f"{0:08x}", f"{ALL:08x}")
    plan.step("wait", STATUS_WAIT_CLOCKS)
    plan.apb(refused(1) + commit + corner.poll_zone(zone_index, 1))

    # Stop the source after sector 3, so that sector 4 waits at its first word
    plan.step("enable", 0)
    plan.step("write", 3)
    plan.step("wait", STATUS_WAIT_CLOCKS)
    plan.apb(written(2))

    # Host reset with the source out of it, offering the first word of sector 4 through the
    # reset; the word waits for the stream to open and sector 4 is written whole
    plan.step("host_reset_offer", reset_vectors.HOST_RESET_CLOCKS)
    plan.step("wait", STATUS_WAIT_CLOCKS)
    plan.apb([("R", reset_vectors.WR_COUNT, 0, ALL)] + commit
             + corner.poll_zone(zone_index, 1))
    plan.step("write", 4)
    plan.step("wait", STATUS_WAIT_CLOCKS)
    plan.apb(written(1))
    plan.finish()


def main():
    corner.write_builds("first_write_vectors", build_plan)


if __name__ == "__main__":
    main()
