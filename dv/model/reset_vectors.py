#!/usr/bin/env python3
"""Vectors for the top-level reset test of both builds."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import corner, records, regmap, top_vectors, write_model  # noqa: E402

SEED = 5150
ZONE = 3
OTHER_ZONE = 5
PRECOMP = [0x0, 0x3, 0x5, 0x6, 0x9, 0xA, 0xC, 0xF]
OTHER_PRECOMP = [0x8, 0x1, 0x2, 0xB, 0x4, 0xD, 0xE, 0x7]
CUT_BEATS = 300
CUT_WRITE_CLOCKS = 1500
CHAN_RESET_CLOCKS = 3000
HOST_RESET_CLOCKS = 12
COMMIT_ACCESS_CLOCKS = 4
WRITE_SECTORS = 19
UNDERRUN_SECTOR = 17
UNDERRUN_WORD = 300
UNDERRUN_STALL = 800
OPEN_CUT_BEATS = 100
OPEN_RESET_CLOCKS = 200
WR_UNDERRUN = 0x08
LATE_CUT_CLOCKS = 200
COMMIT_IN_RESET_CLOCKS = 40
PULSE_READ_CLOCK = 400

INT_CHAN_RESET = 1 << 6
INT_COMMIT = 1 << 5
WR_REFUSED = 0x01
WR_DONE = 0x10
ALL = 0xFFFFFFFF
RESET_GLB = {"sm1": 0, "sm2": 0, "sm_len": 16, "eq_freeze": 0, "loop_freeze": 0,
             "ta_enable": 0}
WR_COUNT = 0x03C
WR_STATUS = 0x038
INT_STATUS = 0x020
RECORD_COUNT = 0x02C
ERROR_COUNT = 0x030
LAST_STATUS = 0x028


def zones(lanes):
    zone = top_vectors.default_zone(lanes)
    zone["precomp"] = list(PRECOMP)
    other = top_vectors.default_zone(lanes, preamble_len=128)
    other["gap_len"] = 96
    other["precomp"] = list(OTHER_PRECOMP)
    return zone, other


def counters(records_sent, errors_sent, wr_count, wr_status):
    return [("R", RECORD_COUNT, records_sent, ALL), ("R", ERROR_COUNT, errors_sent, ALL),
            ("P", WR_COUNT, wr_count, ALL, regmap.POLL_LIMIT), ("R", WR_STATUS, wr_status, ALL)]


def build_plan(out, build, lanes):
    plan = corner.Plan(out, build, lanes, SEED)
    rng = np.random.default_rng(SEED)
    zone, other = zones(lanes)
    glb = top_vectors.default_glb()

    # Model the write sectors in stream order and the sector read back
    words = corner.host_words(rng, WRITE_SECTORS + 1)
    for index in range(WRITE_SECTORS):
        after_commit = index == 7
        dry = index == UNDERRUN_SECTOR
        plan.sector(words[index], other if after_commit else zone,
                    RESET_GLB if after_commit else glb,
                    underrun_at=UNDERRUN_WORD if dry else None,
                    stall_at=UNDERRUN_WORD if dry else -1, stall_len=UNDERRUN_STALL if dry else 0)
    read_bits, _ = write_model.sector(words[WRITE_SECTORS], zone, glb)
    read = plan.wave(read_bits, zone, words[WRITE_SECTORS])
    read_words = words[WRITE_SECTORS]

    # Program both zones and commit the first
    plan.apb(corner.write_globals(glb) + corner.write_entry(ZONE, zone)
             + corner.write_entry(OTHER_ZONE, other)
             + [("W", regmap.ZONE_SEL, ZONE)] + corner.poll_zone(ZONE, 1))

    # Channel reset while the first record streams and a write sector is half received
    plan.records("chan_read", [records.aborted_packet(0), corner.no_zone(0),
                               corner.decoded(1, ZONE, read_words)])
    plan.step("stall", 1)
    plan.step("read", read)
    plan.step("read", read)
    plan.step("filler", read)
    plan.step("stall", 0)
    plan.step("wait_beats", CUT_BEATS)
    value, _ = corner.zone_status(ZONE, 0, valid=False, busy=True)
    plan.step("chan_reset", CHAN_RESET_CLOCKS, "read", f"{regmap.ZONE_STATUS:03x}",
              f"{value:08x}", f"{0x300:08x}")
    plan.apb(corner.poll_zone(ZONE, 2)
             + [("R", INT_STATUS, INT_CHAN_RESET | INT_COMMIT, INT_CHAN_RESET | INT_COMMIT),
                ("R", regmap.SM1, glb["sm1"], ALL), ("R", regmap.ZONE_SEL, ZONE, ALL)])
    plan.step("read", read)
    plan.step("drain")
    plan.step("write", 1)
    last = corner.decoded(1, ZONE, read_words)
    plan.apb(counters(3, 2, 1, WR_DONE) + [("R", LAST_STATUS, last.status(), last.mask())])

    # Channel reset while a sector is on the write port
    plan.records("chan_write", [corner.no_zone(0)])
    plan.step("write_cut", 2, CUT_WRITE_CLOCKS, "chan", CHAN_RESET_CLOCKS, "read_write",
              f"{WR_COUNT:03x}", f"{1:08x}", f"{ALL:08x}")
    plan.apb([("P", WR_COUNT, 2, ALL, regmap.POLL_LIMIT), ("R", WR_STATUS, WR_REFUSED, ALL)]
             + corner.poll_zone(ZONE, 3))
    plan.step("write", 3)
    plan.step("drain")
    plan.apb(counters(4, 3, 3, WR_DONE))

    # Host reset while a record streams
    plan.records("host_read", [corner.no_zone(0), corner.decoded(1, ZONE, read_words)])
    plan.step("stall", 1)
    plan.step("read", read)
    plan.step("stall", 0)
    plan.step("wait_beats", CUT_BEATS)
    plan.step("host_reset", HOST_RESET_CLOCKS, "read", f"{regmap.SM1:03x}", f"{0:08x}",
              f"{ALL:08x}")
    plan.apb([("R", regmap.CTRL, 0, ALL), ("R", regmap.SM_LEN, 16, ALL),
              ("R", regmap.ZONE_SEL, 0, ALL), ("R", regmap.ZONE_STATUS, 0, 0x100),
              ("R", WR_COUNT, 0, ALL)]
             + corner.write_globals(glb) + [("W", regmap.ZONE_SEL, ZONE)]
             + corner.poll_zone(ZONE, 1))
    plan.step("write", 5)
    plan.step("read", read)
    plan.step("drain")
    plan.apb(counters(2, 1, 1, WR_DONE))

    # Host reset while a ZONE_SEL write waits for the channel
    plan.records("host_commit", [corner.no_zone(0)])
    plan.step("host_commit", OTHER_ZONE, COMMIT_ACCESS_CLOCKS, HOST_RESET_CLOCKS, "read")
    plan.apb(corner.poll_zone(OTHER_ZONE, 1)
             + [("R", regmap.ZONE_SEL, OTHER_ZONE, ALL), ("R", regmap.SM1, 0, ALL),
                ("R", regmap.SM_LEN, 16, ALL)])
    plan.step("write", 7)
    plan.step("drain")
    plan.apb(counters(1, 1, 1, WR_DONE))

    # Channel reset pulse shorter than a clock while a sector is captured, with the read gate
    # still high after it
    plan.apb(corner.write_globals(glb) + [("W", regmap.ZONE_SEL, ZONE)] + corner.poll_zone(ZONE, 2))
    plan.records("chan_pulse", [corner.no_zone(0), corner.decoded(1, ZONE, read_words)])
    plan.step("read_pulse", read, read_gate_clock(plan, read) + PULSE_READ_CLOCK)
    plan.apb(corner.poll_zone(ZONE, 3)
             + [("R", INT_STATUS, INT_CHAN_RESET, INT_CHAN_RESET)])
    plan.step("read", read)
    plan.step("write", 9)
    plan.step("drain")
    plan.apb(counters(3, 2, 2, WR_DONE))

    # Host reset pulse while a record streams
    plan.records("host_pulse", [corner.no_zone(0), corner.decoded(1, ZONE, read_words)])
    plan.step("stall", 1)
    plan.step("read", read)
    plan.step("stall", 0)
    plan.step("wait_beats", CUT_BEATS)
    plan.step("host_reset", 0, "read", f"{regmap.SM1:03x}", f"{0:08x}", f"{ALL:08x}")
    plan.apb([("R", regmap.ZONE_STATUS, 0, 0x100), ("R", WR_COUNT, 0, ALL)]
             + corner.write_globals(glb) + [("W", regmap.ZONE_SEL, ZONE)]
             + corner.poll_zone(ZONE, 1))
    plan.step("write", 11)
    plan.step("read", read)
    plan.step("drain")
    plan.apb(counters(2, 1, 1, WR_DONE))

    # Channel reset after the sector on the port has passed its TLAST and before the next
    # sector starts on the stream, which must then be taken whole
    late = bits_of(plan, 12) // lanes - LATE_CUT_CLOCKS
    plan.step("enable", 0)
    plan.step("write_cut", 12, late, "chan", CHAN_RESET_CLOCKS, "none", f"{WR_COUNT:03x}",
              f"{1:08x}", f"{ALL:08x}")
    plan.step("enable", 1)
    plan.apb(corner.poll_zone(ZONE, 2))
    plan.step("write", 13)
    plan.apb(counters(2, 1, 2, WR_DONE))

    # Host reset while a sector is on the write port
    plan.records("host_write", [corner.no_zone(0)])
    plan.step("write_cut", 14, CUT_WRITE_CLOCKS, "host", HOST_RESET_CLOCKS, "read_write",
              f"{regmap.SM1:03x}", f"{0:08x}", f"{ALL:08x}")
    plan.apb([("R", regmap.ZONE_STATUS, 0, 0x100), ("P", WR_COUNT, 1, ALL, regmap.POLL_LIMIT),
              ("R", WR_STATUS, WR_REFUSED, ALL)]
             + corner.write_globals(glb) + [("W", regmap.ZONE_SEL, ZONE)]
             + corner.poll_zone(ZONE, 1))
    plan.step("write", 15)
    plan.step("drain")
    plan.apb(counters(1, 1, 2, WR_DONE))

    # ZONE_SEL write while the channel is in reset, delivered as one commit after it
    plan.step("chan_reset_apb", CHAN_RESET_CLOCKS,
              plan.script([("W", regmap.ZONE_SEL, OTHER_ZONE)]), COMMIT_IN_RESET_CLOCKS)
    plan.apb(corner.poll_zone(OTHER_ZONE, 2) + [("R", regmap.ZONE_SEL, OTHER_ZONE, ALL)])

    # Write stream run dry in mid-sector, then a whole sector; sector 16 went with the reset
    plan.apb([("W", regmap.ZONE_SEL, ZONE)] + corner.poll_zone(ZONE, 3))
    plan.step("write", 17)
    plan.apb([("P", WR_COUNT, 3, ALL, regmap.POLL_LIMIT),
              ("R", WR_STATUS, WR_UNDERRUN | WR_DONE, ALL)])
    plan.step("write", 18)
    plan.apb([("P", WR_COUNT, 4, ALL, regmap.POLL_LIMIT), ("R", WR_STATUS, WR_DONE, ALL)])

    # Channel reset short enough that the filled packet is still open after it
    plan.records("chan_open", [records.aborted_packet(0), corner.no_zone(0),
                               corner.decoded(1, ZONE, read_words)])
    plan.step("stall", 1)
    plan.step("read", read)
    plan.step("filler", read)
    plan.step("stall", 0)
    plan.step("wait_beats", OPEN_CUT_BEATS)
    plan.step("chan_reset", OPEN_RESET_CLOCKS, "read", f"{WR_COUNT:03x}", f"{4:08x}",
              f"{ALL:08x}")
    plan.apb(corner.poll_zone(ZONE, 4))
    plan.step("read", read)
    plan.step("drain")
    plan.apb(counters(4, 3, 4, WR_DONE))
    plan.finish()


def bits_of(plan, sector):
    return plan.source[sector][1]


def read_gate_clock(plan, wave):
    return plan.waves[wave][3]


def main():
    corner.write_builds("reset_vectors", build_plan)


if __name__ == "__main__":
    main()
