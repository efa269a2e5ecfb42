#!/usr/bin/env python3
"""Vectors for the host reset under a read gate and a write gate held high through it."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import corner, records, regmap, reset_vectors, top_vectors, write_model  # noqa: E402

SEED = 5270
READ_RESET_CLOCKS = 1000
WRITE_RESET_CLOCKS = 1500
HELD_CLOCKS = 200
WRITE_SECTORS = 3
ALL = 0xFFFFFFFF


def reset_values():
    """Registers that the host reset returns to their reset values."""
    return [("R", regmap.CTRL, 0, ALL), ("R", regmap.SM_LEN, 16, ALL),
            ("R", regmap.ZONE_SEL, 0, ALL), ("R", regmap.ZONE_STATUS, 0, 0x100)]


def build_plan(out, build, lanes):
    plan = corner.Plan(out, build, lanes, SEED)
    rng = np.random.default_rng(SEED)
    zone, _ = reset_vectors.zones(lanes)
    glb = top_vectors.default_glb()
    zone_index = reset_vectors.ZONE
    recommit = (corner.write_globals(glb) + [("W", regmap.ZONE_SEL, zone_index)]
                + corner.poll_zone(zone_index, 1))

    # Model the write sectors and the sector read back
    words = corner.host_words(rng, WRITE_SECTORS + 1)
    for index in range(WRITE_SECTORS):
        plan.sector(words[index], zone, glb)
    read_bits, _ = write_model.sector(words[WRITE_SECTORS], zone, glb)
    read_words = words[WRITE_SECTORS]
    read = plan.wave(read_bits, zone, read_words)
    read_rise = plan.waves[read][3]

    # Program the zone and commit it
    plan.apb(corner.write_globals(glb) + corner.write_entry(zone_index, zone)
             + [("W", regmap.ZONE_SEL, zone_index)] + corner.poll_zone(zone_index, 1))

    # Host reset in mid-capture with the read gate high through it; the reset also drops
    # write sector 0, which the source is sending
    scenario = records.Scenario()
    refused = scenario.gate_through_reset()
    last = corner.decoded(refused.seq + 1, zone_index, read_words)
    plan.records("host_gate_read", [refused, last])
    plan.step("read_host_reset", read, read_rise + READ_RESET_CLOCKS,
              reset_vectors.HOST_RESET_CLOCKS, f"{regmap.SM1:03x}", f"{0:08x}", f"{ALL:08x}")
    count, status = write_model.host_reset_status(gate_held=False)
    plan.apb(reset_values() + [("R", reset_vectors.WR_COUNT, count, ALL),
                               ("R", reset_vectors.WR_STATUS, status, ALL)] + recommit)
    plan.step("read", read)
    plan.step("drain")
    plan.apb([("R", reset_vectors.RECORD_COUNT, 2, ALL), ("R", reset_vectors.ERROR_COUNT, 1, ALL),
              ("R", reset_vectors.LAST_STATUS, last.status(), last.mask())])

    # Host reset in mid-sector with the write gate high through it and after it
    plan.step("write_host_reset", 1, WRITE_RESET_CLOCKS, reset_vectors.HOST_RESET_CLOCKS,
              HELD_CLOCKS, f"{regmap.SM1:03x}", f"{0:08x}", f"{ALL:08x}")
    count, status = write_model.host_reset_status(gate_held=True)
    plan.apb(reset_values() + [("P", reset_vectors.WR_COUNT, count, ALL, regmap.POLL_LIMIT),
                               ("R", reset_vectors.WR_STATUS, status, ALL),
                               ("R", reset_vectors.RECORD_COUNT, 0, ALL)] + recommit)

    # Sector 1 went with the reset, so sector 2 is written whole
    plan.step("write", 2)
    plan.apb([("P", reset_vectors.WR_COUNT, count + 1, ALL, regmap.POLL_LIMIT),
              ("R", reset_vectors.WR_STATUS, write_model.DONE, ALL)])
    plan.finish()


def main():
    corner.write_builds("host_gate_vectors", build_plan)


if __name__ == "__main__":
    main()
