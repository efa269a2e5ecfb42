#!/usr/bin/env python3
"""Vectors for channel resets dropped at many phases of the host clock period."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import corner, records, regmap, reset_vectors, top_vectors, write_model  # noqa: E402

SEED = 5310
ZONE = reset_vectors.ZONE
OTHER_ZONE = reset_vectors.OTHER_ZONE
SPARE_SECTORS = 2
ALL = 0xFFFFFFFF

# One row per reset: kind, the zone that a commit selects, a count (the channel clocks of the
# sector on the write port for write, the beats from the end of the sector of the beat that the
# next host clock edge takes for tlast, the host clocks of the ZONE_SEL access for commit), the
# phase in thousandths of the host period, the length, the beats of the packet out on the read
# stream, and the register read in the first host clock after the reset. The lengths from 150 ps
# to 2,000 ps are shorter than the fastest host clock (2,222 ps).
RESETS = [
    ("read", None, 0, 3, "150ps", 200, "status"),
    ("write", None, 1500, 125, "3000c", 100, "status"),
    ("tlast", None, 1, 250, "400ps", 300, "wr_count"),
    ("commit", OTHER_ZONE, 2, 333, "17h", 150, "status"),
    ("read", None, 0, 417, "2000ps", 600, "sm1"),
    ("write", None, 400, 500, "1200ps", 800, "status"),
    ("tlast", None, 2, 583, "3h", 50, "status"),
    ("commit", ZONE, 12, 667, "150ps", 400, "status"),
    ("read", None, 0, 750, "200c", 1000, "zone_sel"),
    ("write", None, 3000, 833, "400ps", 250, "wr_count"),
    ("tlast", None, 1, 917, "3000c", 700, "status"),
    ("commit", OTHER_ZONE, 30, 958, "2000ps", 10, "zone_sel"),
    ("write", None, 2200, 997, "17h", 500, "status"),
    ("tlast", None, 2, 41, "1200ps", 900, "sm1"),
    ("commit", ZONE, 0, 708, "3h", 350, "status"),
    ("read", None, 0, 999, "400ps", 1, "status"),
]


def first_access(name, selected, epoch, wr_count, glb):
    """Register of the read in the first host clock after a reset, with its value and mask, and
    the value and mask of a read that starts before the third host clock edge after the fall,
    which finds ZONE_STATUS as it was before the reset."""
    if name == "status":
        value, _ = corner.zone_status(selected, 0, valid=False, busy=True)
        early, early_mask = corner.zone_status(selected, epoch)
        return regmap.ZONE_STATUS, value, 0x300, early, early_mask
    if name == "wr_count":
        return reset_vectors.WR_COUNT, wr_count, ALL, wr_count, ALL
    if name == "sm1":
        return regmap.SM1, glb["sm1"], ALL, glb["sm1"], ALL
    return regmap.ZONE_SEL, selected, ALL, selected, ALL


class Stream:
    """Write sectors in stream order, each modelled in the zone it is written in."""

    def __init__(self, plan, rng, glb):
        self.plan = plan
        self.rng = rng
        self.glb = glb

    def upto(self, index, zone):
        while len(self.plan.source) <= index:
            self.plan.sector(code_words(self.rng), zone, self.glb)


def code_words(rng):
    return corner.host_words(rng, 1)[0]


def build_plan(out, build, lanes):
    plan = corner.Plan(out, build, lanes, SEED)
    rng = np.random.default_rng(SEED)
    zone, other = reset_vectors.zones(lanes)
    zones = {ZONE: zone, OTHER_ZONE: other}
    glb = top_vectors.default_glb()
    stream = Stream(plan, rng, glb)

    # Model one read-back sector in each zone
    waves = {}
    read_words = {}
    for index, entry in zones.items():
        read_words[index] = code_words(rng)
        bits, _ = write_model.sector(read_words[index], entry, glb)
        waves[index] = plan.wave(bits, entry, read_words[index])

    # Program both zones and commit the first
    plan.apb(corner.write_globals(glb) + corner.write_entry(ZONE, zone)
             + corner.write_entry(OTHER_ZONE, other)
             + [("W", regmap.ZONE_SEL, ZONE)] + corner.poll_zone(ZONE, 1))
    active = ZONE
    epoch = 1
    sector = 0
    records_sent = 0
    wr_count = 0
    wr_status = 0

    for number, (kind, commit_zone, clocks, phase, hold, beats, access) in enumerate(RESETS):
        stream.upto(sector, zones[active])

        # Read a sector and hold its record part-way out on the read stream
        plan.records(f"cut{number}", [records.aborted_packet(0)])
        plan.step("stall", 1)
        plan.step("read", waves[active])
        plan.step("filler", waves[active])
        if kind == "read":
            plan.step("stall", 0)
            plan.step("wait_beats", beats)
        else:
            plan.step("hold_beats", beats)

        # Drop the reset. The sector that the write stream is receiving, the one on the write
        # port or the next one, is discarded up to its TLAST.
        selected = commit_zone if kind == "commit" else active
        addr, value, mask, early, early_mask = first_access(access, selected, epoch, wr_count, glb)

        # A commit in flight leaves ZONE_STATUS before the reset open, so a commit's ZONE_STATUS
        # is read only after resets long enough that the read starts at E3 or later
        if kind == "commit":
            early, early_mask = value, mask
        target = {"commit": commit_zone, "read": 0}.get(kind, sector)
        plan.step("phase_reset", kind, target, clocks, phase, hold, f"{addr:03x}", f"{value:08x}",
                  f"{mask:08x}", f"{early:08x}", f"{early_mask:08x}")
        if kind == "commit":
            active = commit_zone
            epoch += 2
        else:
            epoch += 1
        sector += 1

        # Let the filled packet out and wait for the zone set to be sent again
        plan.step("stall", 0)
        plan.step("drain")
        records_sent += 1
        last = records.aborted_packet(0)
        plan.apb(corner.poll_zone(active, epoch)
                 + [("R", reset_vectors.INT_STATUS, regmap.INT_CHAN_RESET, regmap.INT_CHAN_RESET),
                    ("W", reset_vectors.INT_STATUS, regmap.INT_CHAN_RESET),
                    ("R", reset_vectors.INT_STATUS, 0, regmap.INT_CHAN_RESET),
                    ("R", regmap.ZONE_SEL, active, ALL)]
                 + reset_vectors.counters(records_sent, records_sent, wr_count, wr_status)
                 + [("R", reset_vectors.LAST_STATUS, last.status(), last.mask())])

        # Write the next sector whole
        stream.upto(sector, zones[active])
        plan.step("write", sector)
        sector += 1
        wr_count += 1
        wr_status = write_model.DONE
        plan.apb([("P", reset_vectors.WR_COUNT, wr_count, ALL, regmap.POLL_LIMIT),
                  ("R", reset_vectors.WR_STATUS, wr_status, ALL)])

    # Read a sector whole after the last reset
    stream.upto(sector + SPARE_SECTORS - 1, zones[active])
    final = corner.decoded(0, active, read_words[active])
    plan.records("final", [final])
    plan.step("read", waves[active])
    plan.step("drain")
    plan.apb(reset_vectors.counters(records_sent + 1, records_sent, wr_count, wr_status)
             + [("R", reset_vectors.LAST_STATUS, final.status(), final.mask())])
    plan.finish()


def main():
    corner.write_builds("host_phase_vectors", build_plan)


if __name__ == "__main__":
    main()
