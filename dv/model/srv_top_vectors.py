#!/usr/bin/env python3
"""Vectors for servo wedges through dsg_top, between and within read sectors."""

import copy
import functools
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (acq_model, asperity_vectors, code, corner, records, regmap,  # noqa: E402
                   reset_vectors, srv_model, srv_top, top_vectors, waveform, write_model,
                   zone_vectors)

SEED = 9900
TOP = (31, 400.0)
INNER = (0, -300.0)
MIDDLE = 3
SECTORS_PER_WEDGE = 8
TRACK = 0x5A5
# On an odd track burst A lies on the side of higher track numbers, so the position
# error rises as the head steps outwards
OFFSETS = [-0.5 + k / 8 for k in range(9)]
# A SAM written as symbols 0 alone
SAM_BROKEN = 0x00
# A read gate short enough to fall within the wedge's play
EDGE_READ_CLOCKS = 16
SERVO_GAIN = 144
# Clocks from a wedge's gate to the ZONE_SEL write within it
COMMIT_DELAY = 50
# Reset holds in clocks of their own domain, channel clocks per host clock, and the clocks
# from a reset's end to its register script
CHAN_HOLD = 20
HOST_HOLD = 8
HOST_CHAN = 3
SCRIPT_GAP = 8
# Channel clocks that a resend takes after a channel reset, per host access and for a
# commit, and the margin after the set is back
CHAN_RESEND = 104
HOST_ACCESS = 7
HOST_COMMIT = 80
RELOAD_MARGIN = 16
# Length of a servo gate raised before the set is loaded again
BARE_CLOCKS = 40
# Channel clocks per host clock of the testbench, clocks after the reset's release in which
# a servo gate rises, and the clocks that such a gate stays high after the model's reload
HOST_RATIO = 2.5
RISE_CLOCKS = 5
HELD_AFTER_LOAD = 80
# An asperity of four signal ranges that begins in the last bits of a sector, the pole's
# step interval after the gate's fall of 32 clocks, the wedge's lead-in and the read channel
ASPERITY = (4.0, 40, 2000)
ASPERITY_BEFORE_END = 300
ASPERITY_GAP_STEP = 3
ASPERITY_LEAD = 4
PW50 = 2.5
# Gates from three clocks before to three after a commit lands, the new zone's entry, its
# srv_step off by 300 ppm, and a short lead-in before each gate
COMMIT_SPAN = 3
COMMIT_NEW = 4
COMMIT_STEP_PPM = 300.0
COMMIT_LEAD = 8
# Precompensation codes of the written sector, the write gate's lead, the servo gate in it,
# and the window of the write-status check
WRITE_PRECOMP = [0x0, 0x3, 0x5, 0x6, 0x9, 0xA, 0xC, 0xF]
WRITE_LEAD = 40
WRITE_SERVO_AFTER = 400
WRITE_SERVO_CLOCKS = 100
WRITE_CHECK_CLOCKS = 300
ALL = 0xFFFFFFFF

# Ratios of samples per servo bit and their steps
RATE_TOP = 16.0
RATE_INNER = 4.0
RATE_THIRD = 16.0 / 3.0
RATE_TRACK = 8.0
# srv_phase_ofs of one servo bit, a quarter of the tone's period
PHASE_PER_BIT = 1 << 14


def servo_fmt(base=None):
    return dict(srv_model.DEFAULT_FMT if base is None else base, gain=SERVO_GAIN)


def with_servo(zone, glb, fmt, ratio):
    zone = dict(zone, srv_step=srv_top.step_of(ratio))
    glb = dict(glb, srv_fmt=fmt)
    return zone, glb


def build_name(cfg):
    return "large" if cfg["lanes"] == 8 else "small"


def wedge_result(sends, index):
    return sends[index][1] if index < len(sends) else None


def expect(condition, message):
    if not condition:
        raise top_vectors.VectorError(message)


def sectors(cfg, out, seed):
    """Back-to-back reads at the top zone with a wedge after every eighth."""
    lanes = cfg["lanes"]
    fmt = servo_fmt()
    zone, glb = with_servo(zone_vectors.top_zone(lanes, TOP[1]), top_vectors.default_glb(),
                           fmt, RATE_TOP)

    # Render each read once, and give each layout copies that the plan places
    reads = [top_vectors.Read(cfg, zone, glb, TOP[0], seed + index, freq_ppm=TOP[1])
             for index in range(SECTORS_PER_WEDGE + 1)]

    def layout(wedges):
        plan = srv_top.ServoPlan(cfg, zone, glb, TOP[0])
        for index, read in enumerate(reads):
            plan.read(copy.copy(read))
            if wedges and index == SECTORS_PER_WEDGE - 1:
                plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TOP, seed + 50, track=TRACK,
                                             offset=0.2, wedge_no=17, ppm=100.0))
        return plan

    plan = layout(True)
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "sectors", fmt,
                                                      {TOP[0]: zone["srv_step"]})
    name = build_name(cfg)
    expect(all(o.get("decoded") for o in outcomes), f"sectors {name}: a read fails")
    expect(len(sends) == 1 and sends[0][1]["status"] == srv_model.SRV_OK,
           f"sectors {name}: the wedge does not read")

    # The same reads without the wedge give the same records
    bare = layout(False)
    bare.run()
    _, alone = srv_top.read_outcomes(bare)
    _, with_wedge = srv_top.read_outcomes(plan)
    for a, b in zip(alone.records, with_wedge.records):
        same = a.status() == b.status() and (a.words is None) == (b.words is None)
        if same and a.words is not None:
            same = bool((a.words == b.words).all())
        expect(same, f"sectors {name}: a record changes with the wedge")
    print(f"srv_top_vectors: sectors {name}: {len(alone.records)} records as without the wedge",
          flush=True)


def rates(cfg, out, seed):
    """Wedges at 4 samples per servo bit with the shortest preamble, and at 16/3."""
    lanes = cfg["lanes"]
    name = build_name(cfg)
    fmt = servo_fmt(srv_top.inner_fmt(lanes))
    zone, glb = with_servo(zone_vectors.range_zone(lanes, INNER[1]), top_vectors.default_glb(),
                           fmt, RATE_INNER)
    plan = srv_top.ServoPlan(cfg, zone, glb, INNER[0])
    plan.read(top_vectors.Read(cfg, zone, glb, INNER[0], seed, freq_ppm=INNER[1]))
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_INNER, seed + 1, track=TRACK, offset=0.1,
                                 wedge_no=3, start=0.25, ppm=-200.0))
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_INNER, seed + 2, track=TRACK + 1, offset=0.6,
                                 wedge_no=4, start=0.9, ppm=200.0))
    plan.read(top_vectors.Read(cfg, zone, glb, INNER[0], seed + 3, freq_ppm=INNER[1]))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "inner", fmt,
                                                      {INNER[0]: zone["srv_step"]})
    expect(all(o.get("decoded") for o in outcomes), f"inner {name}: a read fails")
    expect([r["status"] for _, r in sends] == [srv_model.SRV_OK] * 2,
           f"inner {name}: a wedge does not read")

    fmt = servo_fmt()
    zone, glb = with_servo(top_vectors.corner_zone(lanes), top_vectors.default_glb(), fmt,
                           RATE_THIRD)
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_THIRD, seed + 4, track=TRACK, offset=0.3,
                                 wedge_no=200, start=0.1, ppm=200.0))
    plan.read(top_vectors.Read(cfg, zone, glb, MIDDLE, seed + 5))
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_THIRD, seed + 6, track=TRACK + 2, offset=0.8,
                                 wedge_no=201, start=0.7, ppm=-200.0))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "third", fmt,
                                                      {MIDDLE: zone["srv_step"]})
    expect(all(o.get("decoded") for o in outcomes), f"third {name}: a read fails")
    expect([r["status"] for _, r in sends] == [srv_model.SRV_OK] * 2,
           f"third {name}: a wedge does not read")


def track(cfg, out, seed):
    """The head stepped across a whole track, from the side of burst B to that of burst A."""
    assert TRACK % 2 == 1
    lanes = cfg["lanes"]
    name = build_name(cfg)
    fmt = servo_fmt()
    zone, glb = with_servo(top_vectors.corner_zone(lanes), top_vectors.default_glb(), fmt,
                           RATE_TRACK)
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    plan.pes_rising = True
    for index, offset in enumerate(OFFSETS):
        plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + index, track=TRACK,
                                     offset=offset, wedge_no=index, start=0.4))
    plan.read(top_vectors.Read(cfg, zone, glb, MIDDLE, seed + 20))
    _, sends, _ = srv_top.write_servo_scenario(out, plan, "track", fmt,
                                               {MIDDLE: zone["srv_step"]})
    pes = []
    for offset, (_, res) in zip(OFFSETS, sends):
        expect(res["status"] == srv_model.SRV_OK, f"track {name}: a wedge does not read")
        a, b = res["burst"][0], res["burst"][1]
        pes.append((a - b) / (a + b))
        print(f"srv_top_vectors: track {name}: offset {offset:+.3f}, track {res['track']}, "
              f"position error {pes[-1]:+.4f}", flush=True)
    expect(all(later > earlier for earlier, later in zip(pes, pes[1:])),
           f"track {name}: the position error does not rise in the model")


def cases(cfg, out, seed):
    """A missed SAM, a servo gate during a read, a read gate during a wedge and a gate drop."""
    lanes = cfg["lanes"]
    name = build_name(cfg)
    fmt = servo_fmt()
    zone, glb = with_servo(top_vectors.corner_zone(lanes), top_vectors.default_glb(), fmt,
                           RATE_TRACK)
    steps = {MIDDLE: zone["srv_step"]}
    lists = {}

    # Missed SAM of every symbol written 0, then a read
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 8, track=TRACK, sam=SAM_BROKEN))
    plan.read(top_vectors.Read(cfg, zone, glb, MIDDLE, seed + 1))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "sam", fmt, steps)
    expect([r["status"] for _, r in sends] == [srv_model.SRV_SAM_MISSED],
           f"sam {name}: the broken SAM is not missed")
    expect(outcomes[0].get("decoded"), f"sam {name}: the read fails")

    # Servo gate rising in a read's data field
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    read = top_vectors.Read(cfg, zone, glb, MIDDLE, seed + 2)
    plan.read(read)
    middle = (read.gate_rise + read.gate_fall) // 2
    plan.servo_gate(middle, middle + 200)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 3, track=TRACK))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "refused", fmt, steps)
    expect([r["status"] for _, r in sends] == [srv_model.SRV_REFUSED, srv_model.SRV_OK],
           f"refused {name}: the servo gate is not refused")
    expect(outcomes[0].get("decoded"), f"refused {name}: the read fails")

    # Read gate rising during a wedge, then a read
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    wedge = plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 4, track=TRACK))
    plan.bare_read(wedge.gate_rise + 100, wedge.gate_rise + 160)
    plan.read(top_vectors.Read(cfg, zone, glb, MIDDLE, seed + 5))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "read", fmt, steps)
    expect(outcomes[0].get("reason") == records.END_SERVO,
           f"read {name}: no END_SERVO record")
    expect(outcomes[1].get("decoded"), f"read {name}: the read after the wedge fails")
    expect([r["status"] for _, r in sends] == [srv_model.SRV_OK],
           f"read {name}: the wedge does not read")

    # Servo gate dropped in burst B
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    probe = srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 6, track=TRACK, snr_db=None)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 6, track=TRACK,
                                 drop_bit=probe.places["B"] + fmt["burst_len"] // 2))
    plan.read(top_vectors.Read(cfg, zone, glb, MIDDLE, seed + 7))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "drop", fmt, steps)
    expect([r["status"] for _, r in sends] == [srv_model.SRV_GATE_DROP],
           f"drop {name}: no gate drop")
    expect(outcomes[0].get("decoded"), f"drop {name}: the read fails")
    # Gates at the edges of the rules: a servo gate rising with a read gate, and read gates
    # rising in the last clock of srv_hold and in the clock after it
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    read = top_vectors.Read(cfg, zone, glb, MIDDLE, seed + 9)
    plan.read(read)
    plan.servo_gate(read.gate_rise, read.gate_rise + 100)
    for index, late in enumerate((0, 1)):
        wedge = plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 10 + index,
                                             track=TRACK, wedge_no=index))
        plan.bare_read(wedge.gate_fall + late, wedge.gate_fall + late + EDGE_READ_CLOCKS)
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "edges", fmt, steps)
    expect([r["status"] for _, r in sends] == [srv_model.SRV_REFUSED] + [srv_model.SRV_OK] * 2,
           f"edges {name}: the servo gates do not end as planned")
    expect(outcomes[0].get("decoded"), f"edges {name}: the read fails")
    expect(outcomes[1].get("reason") == records.END_SERVO,
           f"edges {name}: the read gate in the last clock of srv_hold is taken")
    expect(outcomes[2].get("reason") != records.END_SERVO,
           f"edges {name}: the read gate after srv_hold is refused")
    lists["scenarios"] = ["sam", "refused", "read", "drop", "edges"]
    return lists


def swap(cfg, out, seed):
    """A zone swap right after a wedge, to a zone of another servo step."""
    lanes = cfg["lanes"]
    name = build_name(cfg)
    fmt = servo_fmt(srv_top.inner_fmt(lanes))
    glb = dict(top_vectors.default_glb(), srv_fmt=fmt)
    first = dict(top_vectors.corner_zone(lanes), srv_step=srv_top.step_of(RATE_THIRD))
    second = dict(zone_vectors.range_zone(lanes, INNER[1]), srv_step=srv_top.step_of(RATE_INNER))
    plan = srv_top.ServoPlan(cfg, first, glb, MIDDLE)
    plan.read(top_vectors.Read(cfg, first, glb, MIDDLE, seed))
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_THIRD, seed + 1, track=TRACK, wedge_no=5))
    plan.commit(second, glb, INNER[0], epoch=2)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_INNER, seed + 2, track=TRACK, wedge_no=6))
    plan.read(top_vectors.Read(cfg, second, glb, INNER[0], seed + 3, freq_ppm=INNER[1]))
    steps = {MIDDLE: first["srv_step"], INNER[0]: second["srv_step"]}
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "swap", fmt, steps)
    expect(all(o.get("decoded") for o in outcomes), f"swap {name}: a read fails")
    expect([r["status"] for _, r in sends] == [srv_model.SRV_OK] * 2,
           f"swap {name}: a wedge does not read")


def commit(cfg, out, seed):
    """A ZONE_SEL write early in a wedge, to a zone of another servo step."""
    lanes = cfg["lanes"]
    name = build_name(cfg)
    fmt = servo_fmt(srv_top.inner_fmt(lanes))
    glb = dict(top_vectors.default_glb(), srv_fmt=fmt)
    first = dict(top_vectors.corner_zone(lanes), srv_step=srv_top.step_of(RATE_TOP))
    second = dict(zone_vectors.range_zone(lanes, INNER[1]), srv_step=srv_top.step_of(RATE_INNER))
    plan = srv_top.ServoPlan(cfg, first, glb, MIDDLE)
    wedge = plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TOP, seed, track=TRACK, offset=0.2,
                                         wedge_no=9))
    plan.commit_during(wedge, second, glb, INNER[0], 2, COMMIT_DELAY, MIDDLE, 1)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_INNER, seed + 1, track=TRACK, wedge_no=10))
    plan.read(top_vectors.Read(cfg, second, glb, INNER[0], seed + 2, freq_ppm=INNER[1]))
    steps = {MIDDLE: first["srv_step"], INNER[0]: second["srv_step"]}
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "commit", fmt, steps)
    expect(all(o.get("decoded") for o in outcomes), f"commit {name}: the read fails")
    expect([r["status"] for _, r in sends] == [srv_model.SRV_OK] * 2,
           f"commit {name}: a wedge does not read")

    # The set waits for the wedge's result, and the wedge reads as it does without the commit
    loads = plan.model.load_clocks
    expect(len(loads) == 1 and loads[0] > sends[0][0],
           f"commit {name}: the set is loaded at {loads} before the result in {sends[0][0]}")
    alone = srv_top.ServoPlan(cfg, first, glb, MIDDLE)
    alone.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TOP, seed, track=TRACK, offset=0.2, wedge_no=9))
    alone.run()
    expect(alone.model.srv_events == plan.model.srv_events[:1],
           f"commit {name}: the commit changes the wedge's result")
    print(f"srv_top_vectors: commit {name}: set loaded in clock {loads[0]}, result sent in "
          f"clock {sends[0][0]}", flush=True)


def reset_plan(cfg, seed, domain, in_crossing):
    """A wedge read whole, a wedge cut by a reset, and a wedge as soon as the set is back.

    The reset falls in mid-wedge, or LOST_CLOCKS - 2 clocks after the second
    wedge's result is sent, while that result is still in the crossing.
    """
    lanes = cfg["lanes"]
    fmt = servo_fmt()
    glb = dict(top_vectors.default_glb(), srv_fmt=fmt)
    zone = dict(top_vectors.corner_zone(lanes), srv_step=srv_top.step_of(RATE_TRACK))
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    plays = [srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + k, track=TRACK, offset=0.1 * k,
                               wedge_no=20 + k) for k in range(3)]
    plan.wedge(plays[0])
    cut = plan.wedge(plays[1])
    if in_crossing:
        probe = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
        probe.wedge(plays[0])
        probe.wedge(plays[1])
        probe.run()
        clock = probe.model.srv_events[1][0] + srv_top.LOST_CLOCKS - 2
    else:
        clock = (cut.gate_rise + cut.gate_fall) // 2
    first = probe.model.srv_events[0][1] if in_crossing else None

    # Registers after the reset, then the set loaded again
    status = regmap.STATUS_VALID | regmap.STATUS_BUSY | 0x1F | (0xF << 12)
    if domain == "chan":
        hold = CHAN_HOLD
        start = clock + hold + SCRIPT_GAP
        checks = [("R", regmap.INT_STATUS, regmap.INT_CHAN_RESET, regmap.INT_CHAN_RESET),
                  ("W", regmap.INT_STATUS, regmap.INT_CHAN_RESET),
                  ("R", regmap.SRV_COUNT, 1, ALL)]
        if first is not None:
            checks += [("R", address, value, ALL)
                       for address, value in regmap.srv_result_words(first).items()]
        checks.append(("P", regmap.ZONE_STATUS, regmap.STATUS_VALID | MIDDLE | (2 << 12),
                       status, regmap.POLL_LIMIT))
        load = clock + hold + CHAN_RESEND
        end = load + RELOAD_MARGIN
        resend, script_load = load, None
    else:
        hold = HOST_HOLD
        start = clock + HOST_CHAN * hold + SCRIPT_GAP
        reset_values = dict(regmap.srv_format_words(srv_model.DEFAULT_FMT))
        reset_values[regmap.SRV_STEP + 4 * MIDDLE] = regmap.SRV_STEP_RESET
        cleared = regmap.srv_result_words(srv_model.empty_result(0))
        checks = [("R", regmap.CTRL, 0, ALL), ("R", regmap.SM_LEN, 16, ALL),
                  ("R", regmap.ZONE_SEL, 0, ALL), ("R", regmap.ZONE_STATUS, 0, status),
                  ("R", regmap.SRV_COUNT, 0, ALL),
                  ("R", regmap.INT_STATUS, 0, regmap.INT_SRV_RESULT | regmap.INT_SRV_ERROR)]
        checks += [("R", address, value, ALL) for address, value in cleared.items()]
        checks += [("R", address, value, ALL) for address, value in reset_values.items()]
        checks += [("W", address, value) for address, value in regmap.srv_format_words(fmt).items()]
        checks.append(("W", regmap.SRV_STEP + 4 * MIDDLE, zone["srv_step"]))
        checks += corner.write_globals(glb) + [("W", regmap.ZONE_SEL, MIDDLE)]
        checks.append(("P", regmap.ZONE_STATUS, regmap.STATUS_VALID | MIDDLE | (1 << 12),
                       status, regmap.POLL_LIMIT))
        load = start + HOST_ACCESS * len(checks) + HOST_COMMIT
        end = load + RELOAD_MARGIN
        resend, script_load = None, (load, zone, glb)

    # Next wedge once the cut wedge's gate has fallen and its play ended
    rise = max(end, cut.gate_fall + srv_top.SERVO_GAP, cut.play_clock + cut.play_clocks
               + plays[2].gate_offset + 1)
    # A servo gate before the set is back, which the unit ignores, where the cut gate allows
    ratio = 1 if domain == "chan" else HOST_CHAN
    bare = max(clock + ratio * hold + SCRIPT_GAP, cut.gate_fall + srv_top.SERVO_GAP)
    if (bare + BARE_CLOCKS + 2 * SCRIPT_GAP < load
            and bare + BARE_CLOCKS + srv_top.SERVO_GAP <= rise):
        plan.servo_gate(bare, bare + BARE_CLOCKS)
    plan.reset(domain, clock, hold, rise, resend)
    plan.script(start, rise, corner.register_lines(checks), script_load)
    plan.wedge_at(plays[2], rise)
    return plan


def resets(cfg, out, seed):
    """Channel and host resets in mid-wedge and with a result in the crossing."""
    name = build_name(cfg)
    names = []
    for index, (domain, in_crossing) in enumerate(
            [("chan", False), ("chan", True), ("host", False), ("host", True)]):
        label = f"{domain}_{'crossing' if in_crossing else 'wedge'}"
        plan = reset_plan(cfg, seed + 10 * index, domain, in_crossing)
        _, sends, _ = srv_top.write_servo_scenario(out, plan, label, servo_fmt(),
                                                   {MIDDLE: plan.zone["srv_step"]})
        expect([r["status"] for _, r in sends] == [srv_model.SRV_OK] * 2,
               f"{label} {name}: the wedges around the reset do not read")
        expect(len(plan.lost) == int(in_crossing),
               f"{label} {name}: {len(plan.lost)} results lost in the crossing")
        print(f"srv_top_vectors: {label} {name}: reset in clock {plan.resets[0][0]}, "
              f"ignored gates {plan.bare_servo}, next wedge in clock "
              f"{plan.wedges[-1].gate_rise}", flush=True)
        names.append(label)
    return {"scenarios": names}


def reload_after(domain, clock, zone, glb, epoch):
    """Register script that sees the set loaded again after a reset, and the model's load.

    Returns the script's first clock, its checks, the load clock, the resend clock
    of a channel reset and the model load of a host reset.
    """
    status = regmap.STATUS_VALID | regmap.STATUS_BUSY | 0x1F | (0xF << 12)
    if domain == "chan":
        start = clock + CHAN_HOLD + SCRIPT_GAP
        checks = [("W", regmap.INT_STATUS, regmap.INT_CHAN_RESET),
                  ("P", regmap.ZONE_STATUS, regmap.STATUS_VALID | MIDDLE | (epoch % 16 << 12),
                   status, regmap.POLL_LIMIT)]
        load = clock + CHAN_HOLD + CHAN_RESEND
        return start, checks, load, load, None
    start = clock + HOST_CHAN * HOST_HOLD + SCRIPT_GAP
    checks = [("W", address, value) for address, value in regmap.srv_format_words(
        glb["srv_fmt"]).items()]
    checks.append(("W", regmap.SRV_STEP + 4 * MIDDLE, zone["srv_step"]))
    checks += corner.write_globals(glb) + [("W", regmap.ZONE_SEL, MIDDLE)]
    checks.append(("P", regmap.ZONE_STATUS, regmap.STATUS_VALID | MIDDLE | (1 << 12), status,
                   regmap.POLL_LIMIT))
    load = start + HOST_ACCESS * len(checks) + HOST_COMMIT
    return start, checks, load, None, (load, zone, glb)


def gate_reset_plan(cfg, seed, domain):
    """Servo gates high when a reset ends: each is ignored, and the wedge after it reads.

    The first gate is a wedge's, held high through the reset and the reload. The
    others rise in each of the first clocks after the reset input is released and
    stay high past the reload.
    """
    lanes = cfg["lanes"]
    fmt = servo_fmt()
    glb = dict(top_vectors.default_glb(), srv_fmt=fmt)
    zone = dict(top_vectors.corner_zone(lanes), srv_step=srv_top.step_of(RATE_TRACK))
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    hold = CHAN_HOLD if domain == "chan" else HOST_HOLD
    released = hold if domain == "chan" else math.ceil(hold * HOST_RATIO)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed, track=TRACK, wedge_no=30))
    epoch = 1
    for index, case in enumerate(["held"] + list(range(RISE_CLOCKS))):
        if case == "held":
            cut = plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 1, track=TRACK,
                                               wedge_no=31))
            clock = (cut.gate_rise + cut.gate_fall) // 2
        else:
            clock = plan.clock
        epoch = epoch + 1 if domain == "chan" else 1
        start, checks, load, resend, script_load = reload_after(domain, clock, zone, glb, epoch)

        # Gate high from before the reset's end until well after the reload
        fall = load + HELD_AFTER_LOAD
        if case == "held":
            cut.gate_fall = max(cut.gate_fall, fall)
            rise = cut.gate_rise
        else:
            rise = clock + released + case
            plan.servo_gate(rise, fall)
        after = max(fall + srv_top.SERVO_GAP, plan.clock)
        if case == "held":
            after = max(after, cut.play_clock + cut.play_clocks + srv_top.LEAD_CLOCKS + 2)
        plan.reset(domain, clock, hold, after, resend)
        plan.script(start, after, corner.register_lines(checks), script_load)
        plan.wedge_at(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 2 + index,
                                        track=TRACK + index, offset=0.1 * index,
                                        wedge_no=32 + index), after)
        print(f"srv_top_vectors: {domain} reset in clock {clock} for {hold} clocks, gate "
              f"{case} from {rise} to {fall}, set back in clock {load}, next wedge in clock "
              f"{after}", flush=True)
    return plan


def reset_gates(cfg, out, seed):
    """A servo gate high as a channel or a host reset ends is ignored until it falls."""
    name = build_name(cfg)
    names = []
    for index, domain in enumerate(("chan", "host")):
        label = f"{domain}_gates"
        plan = gate_reset_plan(cfg, seed + 20 * index, domain)
        _, sends, _ = srv_top.write_servo_scenario(out, plan, label, servo_fmt(),
                                                   {MIDDLE: plan.zone["srv_step"]})
        statuses = [r["status"] for _, r in sends]
        expect(statuses == [srv_model.SRV_OK] * (2 + RISE_CLOCKS),
               f"{label} {name}: results {statuses}, one decoded wedge per reset expected")
        expect([r["wedge"] for _, r in sends] == [30] + [32 + k for k in range(1 + RISE_CLOCKS)],
               f"{label} {name}: a result comes from an ignored gate")
        expect(not plan.lost, f"{label} {name}: a result is lost in the crossing")
        names.append(label)
    return {"scenarios": names}


def pole_steps(records, span):
    """Clocks of span in which fe_pole differs from the clock before."""
    return [t for t in span if records[t]["fe_pole"] != records[t - 1]["fe_pole"]]


def asperity(cfg, out, seed):
    """An asperity late in a sector, its pole still stepping back through the next wedge."""
    lanes = cfg["lanes"]
    name = build_name(cfg)
    fmt = servo_fmt()
    zone = dict(asperity_vectors.asperity_zone(lanes), ta_gap_step=ASPERITY_GAP_STEP,
                srv_step=srv_top.step_of(RATE_TRACK))
    glb = dict(asperity_vectors.asperity_glb(), srv_fmt=fmt)
    plan = srv_top.ServoPlan(cfg, zone, glb, asperity_vectors.ZONE_INDEX)
    height, rise, decay = ASPERITY
    probe = top_vectors.Read(cfg, zone, glb, asperity_vectors.ZONE_INDEX, seed)
    begin = probe.sector_bits - ASPERITY_BEFORE_END
    read = top_vectors.Read(cfg, zone, glb, asperity_vectors.ZONE_INDEX, seed,
                            asperities=[(begin, height, rise, decay)])
    plan.read(read)

    # Wedge play right after the read's play, carrying on the asperity's decay
    plan.clock = read.play_clock + read.play_clocks + 1
    first_bit = (read.play_clock - plan.clock) * lanes + read.lead_bits + begin
    wave_height = height * 2.0 * waveform.amplitude(PW50, zone["gain_init"])
    wedge = plan.wedge(srv_top.WedgePlay(
        cfg, fmt, RATE_TRACK, seed + 1, track=TRACK, wedge_no=40, lead_clocks=ASPERITY_LEAD,
        asperity=(first_bit - lanes * ASPERITY_LEAD, wave_height, rise, decay)))
    plan.read(top_vectors.Read(cfg, zone, glb, asperity_vectors.ZONE_INDEX, seed + 2))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "asperity", fmt,
                                                      {asperity_vectors.ZONE_INDEX:
                                                       zone["srv_step"]})

    # Asperity state and pole held through srv_hold, the pole stepping on either side
    records = plan.records
    hold = [t for t in range(wedge.gate_rise, len(records)) if records[t]["srv_hold"]]
    expect(hold and hold[-1] - hold[0] + 1 == len(hold), f"asperity {name}: no single hold")
    first, last = hold[0], hold[-1]
    expect(records[first]["fe_pole"] != zone["pole_code"],
           f"asperity {name}: the pole is back at pole_code before the wedge")
    held = {(records[t]["ta_active"], records[t]["fe_pole"]) for t in range(first, last + 2)}
    expect(len(held) == 1, f"asperity {name}: state changes under srv_hold, {sorted(held)}")
    before = pole_steps(records, range(read.gate_fall, first))
    after = pole_steps(records, range(last + 2, plan.reads[1].gate_rise))
    interval = 1 << (2 + ASPERITY_GAP_STEP)
    expect(before and after, f"asperity {name}: pole steps {before} and {after} around the hold")
    paused = after[0] - before[-1] - (last - first + 1)
    expect(paused == interval, f"asperity {name}: {paused} clocks between the steps around the "
           f"hold, {interval} expected")
    print(f"srv_top_vectors: asperity {name}: srv_hold in clocks {first} to {last}, pole "
          f"{records[first]['fe_pole']} held, steps before {before}, after {after}, wedge "
          f"result {sends[0][1] if sends else None}, next read {outcomes[1]}", flush=True)
    expect(len(sends) == 1, f"asperity {name}: {len(sends)} results")
    return {"scenarios": ["asperity"]}


def commit_gate_plan(cfg, seed, kind, delay, landing=None):
    """A commit that waits for a wedge, and a read or servo gate delay clocks from its landing.

    landing is the clock in which the model makes the new set active without the
    gate. The two sets differ in zone index and srv_step, so a record or result
    shows which set it ran on.
    """
    lanes = cfg["lanes"]
    fmt = servo_fmt()
    glb = dict(top_vectors.default_glb(), srv_fmt=fmt)
    old = dict(top_vectors.corner_zone(lanes), srv_step=srv_top.step_of(RATE_TRACK))
    new = dict(old, srv_step=srv_top.step_of(RATE_TRACK * (1.0 + COMMIT_STEP_PPM * 1e-6)))
    plan = srv_top.ServoPlan(cfg, old, glb, MIDDLE)
    first = plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed, track=TRACK, wedge_no=50))
    free = first.play_clock + first.play_clocks + 1
    end = plan.clock
    if landing is not None:
        rise = landing + delay
        if kind == "read":
            read = top_vectors.Read(cfg, new, glb, MIDDLE, seed + 1, lead_clocks=COMMIT_LEAD)
            read.play_clock = rise - read.preamble_offset
            read.gate_rise = rise
            read.gate_fall = read.play_clock + read.gate_offset
            plan.reads.append(read)
            plan.order.append(("read", read))
            last = read.play_clock + read.play_clocks
        else:
            read = srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 1, track=TRACK + 1,
                                     wedge_no=51, lead_clocks=COMMIT_LEAD)
            plan.wedge_at(read, rise)
            last = plan.clock
        expect(read.play_clock >= free, f"the {kind} play starts before the wedge's play ends")
        end = max(end, last + top_vectors.PLAY_MARGIN)
    plan.clock = end

    # ZONE_SEL write in the wedge, the codes masked until shortly before the landing
    start = first.gate_rise + COMMIT_DELAY
    mask_end = start + srv_top.BUNDLE_CLOCKS if landing is None else landing - COMMIT_SPAN - 1
    plan.commits.append((start, mask_end, new, glb, COMMIT_NEW, 2))
    plan.busy_reads.append((start, MIDDLE, 1))
    plan.extra_entries.append((COMMIT_NEW, new))
    plan.commit_polls.append((plan.clock, plan.clock + srv_top.POLL_CLOCKS, COMMIT_NEW, 2))
    plan.clock += srv_top.POLL_CLOCKS + top_vectors.PLAY_MARGIN
    return plan, old, new


def taken_clock(plan, rise):
    """First clock from rise in which the read sequencer has left idle."""
    return next(t for t in range(rise, len(plan.records))
                if plan.records[t]["state"] != acq_model.IDLE)


def take_zone(plan):
    """Give the read the zone of the set that the model's sequencer takes with its gate."""
    read = plan.reads[0]
    loads = plan.model.load_clocks
    taken = taken_clock(plan, read.gate_rise)
    read.zone_index = COMMIT_NEW if loads and taken >= loads[0] else MIDDLE


def commit_gates(cfg, out, seed):
    """Read and servo gates rising in each clock from three before to three after a commit."""
    name = build_name(cfg)
    probe, old, new = commit_gate_plan(cfg, seed, "read", 0)
    probe.run()
    expect(len(probe.model.load_clocks) == 1, f"commit {name}: the set is not loaded once")
    landing = probe.model.load_clocks[0]
    print(f"srv_top_vectors: commit gates {name}: the set lands in clock {landing} without "
          f"another gate", flush=True)
    names = []
    steps = {MIDDLE: old["srv_step"], COMMIT_NEW: new["srv_step"]}
    for kind in ("read", "servo"):
        sets = []
        for delay in range(-COMMIT_SPAN, COMMIT_SPAN + 1):
            label = f"commit_{kind}_{'m' if delay < 0 else 'p'}{abs(delay)}"
            plan, _, _ = commit_gate_plan(cfg, seed, kind, delay, landing)
            if kind == "read":
                plan.after_run = take_zone
                outcomes, sends, wedges = srv_top.write_servo_scenario(out, plan, label,
                                                                       servo_fmt(), steps)
                used = plan.reads[0].zone_index
                expect(outcomes[0].get("decoded"), f"{label} {name}: the read fails")
            else:
                outcomes, sends, wedges = srv_top.write_servo_scenario(out, plan, label,
                                                                       servo_fmt(), steps)
                # A gate that is high before the unit is idle again is never taken
                expect(len(wedges) == len(sends) and len(sends) in (1, 2),
                       f"{label} {name}: {len(wedges)} wedges taken, {len(sends)} results")
                used = None
                if len(wedges) == 2:
                    used = COMMIT_NEW if wedges[-1][1].step == new["srv_step"] else MIDDLE
                    expect(sends[-1][1]["status"] == srv_model.SRV_OK,
                           f"{label} {name}: the second wedge does not read")
            loads = plan.model.load_clocks
            print(f"srv_top_vectors: {label} {name}: gate in clock {landing + delay}, set "
                  f"loaded in clock {loads}, the {kind} runs on zone {used}", flush=True)
            if used is not None:
                sets.append(used)
            names.append(label)
        switch = sets.index(COMMIT_NEW) if COMMIT_NEW in sets else len(sets)
        expect(sets == [MIDDLE] * switch + [COMMIT_NEW] * (len(sets) - switch),
               f"commit {kind} {name}: the sets {sets} do not change once")
    return {"scenarios": names}


def write_sector(cfg, out, seed):
    """A servo gate raised while a write sector is written, then the sector read back."""
    lanes = cfg["lanes"]
    name = build_name(cfg)
    fmt = servo_fmt()
    zone, glb = with_servo(dict(top_vectors.corner_zone(lanes), precomp=WRITE_PRECOMP),
                           top_vectors.default_glb(), fmt, RATE_TRACK)
    plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed, track=TRACK, wedge_no=60))
    read = top_vectors.Read(cfg, zone, glb, MIDDLE, seed + 1)
    bits, _ = write_model.sector(read.host_words, zone, glb)
    expect(np.array_equal(bits, code.sector_bits(read.host_words, zone, glb)),
           f"write {name}: the written sector differs from the one read back")

    # Write gate with no play, the servo gate well inside the sector
    rise = plan.clock + WRITE_LEAD
    fall = plan.write(rise, read.host_words, zone, glb)
    servo = rise + WRITE_SERVO_AFTER
    plan.servo_refused(servo, servo + WRITE_SERVO_CLOCKS)
    check_end = servo + srv_top.RESULT_CLOCKS + srv_top.CHECK_DELAY + srv_top.CHECK_CLOCKS
    start = max(fall, check_end) + top_vectors.PLAY_MARGIN
    done = regmap.INT_WR_DONE | regmap.INT_WR_ERROR
    checks = [("P", reset_vectors.WR_COUNT, 1, ALL, regmap.POLL_LIMIT),
              ("R", reset_vectors.WR_STATUS, reset_vectors.WR_DONE, ALL),
              ("R", regmap.INT_STATUS, regmap.INT_WR_DONE, done),
              ("W", regmap.INT_STATUS, done)]
    plan.script(start, start + WRITE_CHECK_CLOCKS, corner.register_lines(checks))
    plan.clock = start + WRITE_CHECK_CLOCKS + top_vectors.PLAY_MARGIN

    # Read the sector back, then a wedge
    plan.read(read)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, RATE_TRACK, seed + 2, track=TRACK + 1, wedge_no=61))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, "write_sector", fmt,
                                                      {MIDDLE: zone["srv_step"]})
    statuses = [r["status"] for _, r in sends]
    expect(statuses == [srv_model.SRV_OK, srv_model.SRV_REFUSED, srv_model.SRV_OK],
           f"write {name}: results {statuses}")
    expect(outcomes[0].get("decoded"), f"write {name}: the sector read back fails")
    print(f"srv_top_vectors: write {name}: write gate {rise} to {fall}, {bits.size} bits, servo "
          f"gate in clock {servo}, refused result sent in clock {sends[1][0]}", flush=True)
    return {"scenarios": ["write_sector"]}


def gate_late(cfg, ratio, late_bits, start):
    """Clocks that place the first sample late_bits servo bits into the preamble, from start."""
    clocks = (late_bits - start) * ratio / cfg["lanes"]
    assert abs(clocks - round(clocks)) < 1e-9, "the gate does not fall on a clock"
    return int(round(clocks))


def widest_window(fmt):
    """The widest srv_sam_window that SRV_SAM takes with the format's length and tolerance."""
    return max(window for window in range(16)
               if fmt["sam_len"] >= 2 * srv_top.candidate_reach(window) + 2 * fmt["sam_tol"] + 1)


def expect_found(label, res, fmt, late_bits, track, wedge_no):
    """A wedge read whole, its SAM on a candidate place next to where the gate put it."""
    place = fmt["pre_len"] - late_bits
    expect(res is not None and res["status"] == srv_model.SRV_OK,
           f"{label}: the wedge does not read, {res}")
    offset = res["sam_pos"] - fmt["pre_len"]
    expect(offset % 4 == 0 and abs(offset) <= 4 * srv_top.candidate_reach(fmt["sam_window"])
           and abs(res["sam_pos"] - place) < 4,
           f"{label}: SAM at {res['sam_pos']}, written at {place} from the gate")
    expect(res["track"] == track and res["wedge"] == wedge_no,
           f"{label}: track {res['track']} and wedge {res['wedge']} read wrongly")


def expect_missed(label, res):
    """A wedge that ends with SRV_SAM_MISSED and only the amplitude valid."""
    expect(res is not None and res["status"] == srv_model.SRV_SAM_MISSED
           and res["valid"] == srv_model.VALID_AMP,
           f"{label}: the SAM is not missed, {res}")


def sam(cfg, out, seed):
    """SAM search: an inverted SAM, gates at the window's ends, the widest window, a wrong phase."""
    lanes = cfg["lanes"]
    name = build_name(cfg)
    base = servo_fmt()
    names = []

    def scenario(label, fmt, wedges, read=False):
        zone, glb = with_servo(top_vectors.corner_zone(lanes), top_vectors.default_glb(), fmt,
                               RATE_TRACK)
        plan = srv_top.ServoPlan(cfg, zone, glb, MIDDLE)
        for index, options in enumerate(wedges):
            plan.wedge(srv_top.WedgePlay(cfg, base, RATE_TRACK, seed + len(names) * 10 + index,
                                         **options))
        if read:
            plan.read(top_vectors.Read(cfg, zone, glb, MIDDLE, seed + len(names) * 10 + 9))
        outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, label, fmt,
                                                          {MIDDLE: zone["srv_step"]})
        expect(len(sends) == len(wedges), f"{label} {name}: {len(sends)} results sent")
        expect(all(o.get("decoded") for o in outcomes), f"{label} {name}: a read fails")
        for index, (_, res) in enumerate(sends):
            print(f"srv_top_vectors: {label} {name}: wedge {index}: status {res['status']}, "
                  f"sam_pos {res['sam_pos']}, track {res['track']}, wedge {res['wedge']}",
                  flush=True)
        names.append(label)
        return [res for _, res in sends]

    # Inverted SAM, then a wedge that reads
    inverted = base["sam"] ^ ((1 << base["sam_len"]) - 1)
    results = scenario("sam_inverted", base,
                       [dict(track=TRACK, wedge_no=1, sam=inverted),
                        dict(track=TRACK, wedge_no=2)], read=True)
    expect_missed(f"sam_inverted {name}", results[0])
    expect_found(f"sam_inverted {name}", results[1], base, 0.25, TRACK, 2)

    # Gate early and late by a quarter servo bit less than the default window, and 2.5 servo
    # bits late with window 3
    reach = base["sam_window"] - 0.25
    early = gate_late(cfg, RATE_TRACK, -reach, 0.25)
    ends = [dict(track=TRACK, wedge_no=3, start=0.25, gate_delay=early,
                 lead_clocks=srv_top.LEAD_CLOCKS - early),
            dict(track=TRACK + 2, wedge_no=4, start=0.75,
                 gate_delay=gate_late(cfg, RATE_TRACK, reach, 0.75))]
    results = scenario("sam_ends", base, ends)
    expect_found(f"sam_ends {name} early", results[0], base, -reach, TRACK, 3)
    expect_found(f"sam_ends {name} late", results[1], base, reach, TRACK + 2, 4)

    narrow = dict(base, sam_window=3)
    start = 0.5
    results = scenario("sam_late", narrow,
                       [dict(track=TRACK, wedge_no=5, start=start,
                             gate_delay=gate_late(cfg, RATE_TRACK, 2.5, start))])
    expect_found(f"sam_late {name}", results[0], narrow, 2.5, TRACK, 5)

    # Widest window that the registers take, gate on the preamble
    widest = dict(base, sam_window=widest_window(base))
    expect(widest["pre_len"] >= srv_top.shortest_preamble(widest),
           f"sam_widest {name}: the preamble is too short for window {widest['sam_window']}")
    results = scenario("sam_widest", widest, [dict(track=TRACK, wedge_no=6),
                                              dict(track=TRACK + 1, offset=0.3, wedge_no=7)])
    expect_found(f"sam_widest {name}", results[0], widest, 0.25, TRACK, 6)
    expect(results[1]["status"] == srv_model.SRV_OK and results[1]["wedge"] == 7,
           f"sam_widest {name}: the second wedge does not read")

    # srv_phase_ofs wrong by one and by two servo bits
    for bits in (1, 2):
        wrong = dict(base, phase_ofs=(base["phase_ofs"] + bits * PHASE_PER_BIT) % (1 << 16))
        results = scenario(f"sam_phase_{bits}", wrong,
                           [dict(track=TRACK, wedge_no=8), dict(track=TRACK + 1, wedge_no=9)])
        for res in results:
            expect_missed(f"sam_phase_{bits} {name}", res)
    return {"scenarios": names}


GROUPS = {
    "sectors": (sectors, ["sectors"]),
    "rates": (rates, ["inner", "third"]),
    "track": (track, ["track"]),
    "cases": (cases, None),
    "swap": (swap, ["swap"]),
    "commit": (commit, ["commit"]),
    "resets": (resets, None),
    "sam": (sam, None),
    "reset_gates": (reset_gates, None),
    "asperity": (asperity, None),
    "commit_gates": (commit_gates, None),
    "write_sector": (write_sector, None),
}


def build(args, group):
    out, cfg = args
    writer, names = GROUPS[group]
    lists = writer(cfg, out, SEED + 100 * cfg["lanes"])
    if lists is None:
        lists = {"scenarios": names}
    return build_name(cfg), lists


def main(group):
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, functools.partial(build, group=group), [],
                           f"srv_top_vectors {group}")


if __name__ == "__main__":
    main(sys.argv[2])
