#!/usr/bin/env python3
"""Two-reader servo and reset vectors."""

import argparse
import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (corner, eq_model, records, regmap, srv_model, srv_top,  # noqa: E402
                   srv_top_vectors, top_vectors, two_reader_vectors, waveform)

SEED = 9600
RATE = srv_top_vectors.RATE_TRACK
TRACK = srv_top_vectors.TRACK
# Cross-track offsets of the two readers over a wedge, far enough apart that the bursts show
# which reader was read
READER_OFFSETS = (0.1, -0.2)
# A bare read gate in the first clock after a reset
BARE_READ = 16
# Idle clocks after the held read, so that its record has left the detector and waits at the
# stalled sink before the reset
RECORD_WAIT = 24000
# The sink is released this many clocks before the reset, so that the reset cuts the held
# record a few dozen words in, far short of its 1,024 words
RELEASE_LEAD = 200
# A write-stream word offered a few clocks into each reset, held until the port takes it
OFFER_DELAY = 4
OFFER_WORD = 0x5A5A0001
ALL = 0xFFFFFFFF
STATUS_MASK = regmap.STATUS_VALID | regmap.STATUS_BUSY | 0x1F | (0xF << 12)


class TwoWedge:
    """One servo wedge seen by both readers, each at its own cross-track offset."""

    def __init__(self, cfg, fmt, seed, wedge_no, offsets=READER_OFFSETS):
        plays = [srv_top.WedgePlay(cfg, fmt, RATE, seed + reader, track=TRACK, offset=offset,
                                   wedge_no=wedge_no)
                 for reader, offset in enumerate(offsets)]
        first = plays[0]
        self.wave = [p.wave for p in plays]
        self.phase_offset = first.phase_offset
        self.preamble_offset = first.preamble_offset
        self.gate_offset = first.gate_offset
        self.fall_offset = first.fall_offset
        self.play_clocks = first.play_clocks
        self.wedge_no = wedge_no


def servo_zone(cfg, rd_delay, lead):
    fmt = srv_top_vectors.servo_fmt()
    glb = dict(top_vectors.default_glb(), srv_fmt=fmt)
    zone = dict(two_reader_vectors.two_zone(cfg, rd_delay, lead), srv_step=srv_top.step_of(RATE))
    return zone, glb, fmt


def packed(res):
    """dsg_srv_result_t with the reader bit above the fields of srv_model.pack_result."""
    return srv_model.pack_result(res) | int(res.get("reader", 0)) << srv_model.RESULT_W


def expected_records(plan, groups):
    """Records of each group of reads, numbered afresh after every reset.

    groups lists (filled packets, bare gates, reads) in stream order. A
    group's first read takes the buffer's reload mark, and the detector starts
    afresh with it.
    """
    expected = records.Scenario()
    outcomes = []
    for filled, bare, reads in groups:
        expected.seq = 0
        for _ in range(filled):
            expected.records.append(records.aborted_packet(expected._next()))
        for _ in bare:
            expected.missed(0, records.END_NO_ZONE)
        shim = top_vectors.Plan(plan.cfg, plan.zone, plan.glb, plan.zone_index)
        shim.reads, shim.records = reads, plan.records
        got, captured = top_vectors.sector_outcomes(shim)
        for rec in captured.records:
            rec.seq = expected._next()
            expected.records.append(rec)
        outcomes += got
    return outcomes, expected


def write_scenario(out, plan, name, fmt, steps, groups=None):
    """Run a plan with wedges in the model and write its scenario folder."""
    build = "large"
    folder = out / name
    folder.mkdir(parents=True, exist_ok=True)
    plan.run()
    if groups is None:
        outcomes, expected = srv_top.read_outcomes(plan)
    else:
        outcomes, expected = expected_records(plan, groups)
    for index, outcome in enumerate(outcomes):
        print(f"two_reader_servo_vectors: {name}: read {index}: {outcome}", flush=True)
    sends, _ = srv_top.servo_results(plan)
    kept, lost = srv_top.presented(plan, sends)
    for clock, res, count in kept:
        print(f"two_reader_servo_vectors: {name}: servo result in clock {clock}, count {count}: "
              f"{res}", flush=True)
    for clock, _ in lost:
        print(f"two_reader_servo_vectors: {name}: result of clock {clock} lost in the crossing",
              flush=True)

    # Both readers' waveforms, gates, commits, scripts and resets
    lines = [f"L {two_reader_vectors.EXTRA_FIELDS}"]
    plays = [("wave", r, "G") for r in plan.reads] + [("servo", w, "V") for w in plan.wedges]
    for index, (kind, play, gate) in enumerate(plays):
        names = []
        for reader, wave in enumerate(play.wave):
            names.append(f"{kind}_{build}_{index}_{reader}.hex")
            waveform.write_hex(folder / names[-1], wave)
        lines.append(f"P {play.play_clock} {names[0]} {play.wave[0].size} {play.phase_offset}")
        lines.append(f"Q {play.play_clock} {names[1]} {play.wave[1].size} {play.phase_offset} 0")
        lines.append(f"{gate} {play.gate_rise} {play.gate_fall}")
    for rise, fall in plan.bare_reads:
        lines.append(f"G {rise} {fall}")
    for index, (start, end, zone, glb, zone_index, epoch) in enumerate(plan.commits):
        script = f"commit_{build}_{index}.txt"
        status = regmap.STATUS_VALID | zone_index | (epoch << 12)
        (folder / script).write_text(
            f"W {regmap.ZONE_SEL:03x} {zone_index:08x}\n"
            f"P {regmap.ZONE_STATUS:03x} {status:08x} {STATUS_MASK:08x} {regmap.POLL_LIMIT}\n")
        lines.append(f"A {start} {end} {script}")
    for index, (start, end, script_lines) in enumerate(plan.scripts):
        script = f"script_{build}_{index}.txt"
        (folder / script).write_text("\n".join(script_lines) + "\n")
        lines.append(f"A {start} {end} {script}")
    for clock, domain, hold, quiet_end, _ in plan.resets:
        lines.append(f"X {clock} {domain} {hold} {quiet_end}")
    lines += getattr(plan, "stream_lines", [])
    for index, (clock, res, count) in enumerate(kept):
        script = f"servo_check_{build}_{index}.txt"
        (folder / script).write_text(srv_top.check_script(res, count))
        start = clock + srv_top.CHECK_DELAY
        lines.append(f"B {start} {start + srv_top.CHECK_CLOCKS} {script}")
    (folder / f"plan_{build}.txt").write_text("\n".join(lines) + "\n")
    (folder / f"servo_{build}.txt").write_text(
        "".join(f"{clock} {packed(res):x}\n" for clock, res, _ in kept))

    two_reader_vectors.write_loop(folder / f"loop_{build}.txt", plan.records)
    expected.write(folder / f"records_{build}.txt")

    # Servo format and steps, every other entry whole, then the first commit
    script = regmap.srv_program(fmt, steps)
    for zone_index, zone in plan.extra_entries:
        script += two_reader_vectors.entry_script(zone_index, zone)
    script += regmap.commit_zone(plan.zone_index, plan.zone, plan.glb, plan.cfg["lanes"])
    (folder / f"apb_{build}.txt").write_text("\n".join(script) + "\n")
    first = plays[0][1]
    with open(folder / f"meta_{build}.txt", "w") as handle:
        handle.write(f"{first.wave[0].size} {first.phase_offset} {plan.clocks} "
                     f"{first.gate_rise} {first.gate_rise + 1} 400000 1 {first.gate_rise}\n")
    return outcomes, kept


def expect(plan, condition, message):
    """Keep a failed model check for the testbench to count, so that the row fails."""
    if not condition:
        plan.failures.append(message)


def close_checks(out, plan, name):
    """Report the failed model checks and hand their count to the testbench."""
    for failure in plan.failures:
        print(f"two_reader_servo_vectors: {name}: check failed in the model: {failure}",
              flush=True)
    if plan.failures:
        with open(out / name / "plan_large.txt", "a") as handle:
            handle.write(f"F {len(plan.failures)}\n")


def wedges(out, cfg):
    """Wedges before and after commits that swap the primary, the readers 4.25 bits apart,
    each followed by a two-reader read."""
    lead = (4, 0.25)
    first, glb, fmt = servo_zone(cfg, 4, lead)
    second = dict(first, primary=1)
    plan = srv_top.ServoPlan(cfg, first, glb, two_reader_vectors.ZONE_INDEX)
    plan.failures = []
    plan.wedge(TwoWedge(cfg, fmt, SEED, 40))
    plan.read(two_reader_vectors.TwoRead(cfg, first, glb, two_reader_vectors.ZONE_INDEX,
                                         SEED + 10, lead=lead))
    plan.commit(second, glb, two_reader_vectors.OTHER_INDEX, 2)
    plan.wedge(TwoWedge(cfg, fmt, SEED + 20, 41))
    plan.read(two_reader_vectors.TwoRead(cfg, second, glb, two_reader_vectors.OTHER_INDEX,
                                         SEED + 30, lead=lead))
    plan.commit(first, glb, two_reader_vectors.ZONE_INDEX, 3)
    plan.wedge(TwoWedge(cfg, fmt, SEED + 40, 42))
    plan.read(two_reader_vectors.TwoRead(cfg, first, glb, two_reader_vectors.ZONE_INDEX,
                                         SEED + 50, lead=lead))
    steps = {two_reader_vectors.ZONE_INDEX: first["srv_step"],
             two_reader_vectors.OTHER_INDEX: second["srv_step"]}
    outcomes, kept = write_scenario(out, plan, "wedges", fmt, steps)

    # Each wedge reads its primary, and the readers' bursts differ
    readers = [res.get("reader") for _, res, _ in kept]
    expect(plan, readers == [0, 1, 0], f"wedge results name readers {readers}")
    expect(plan, all(res["status"] == srv_model.SRV_OK for _, res, _ in kept),
           "a wedge does not read")
    expect(plan, len(kept) == 3 and kept[0][1]["burst"] != kept[1][1]["burst"],
           "the wedges after the swap read the same bursts")
    expect(plan, all(o.get("decoded") for o in outcomes), "a two-reader read does not decode")
    close_checks(out, plan, "wedges")
    return ["wedges"]


def reset_plan(cfg, seed, domain):
    """A wedge, a held read whose record is part-way out on the read stream when a reset falls
    in mid-capture of the next two-reader read, a read gate, an APB access and a write-stream
    word in the first clock after the reset, and a two-reader read once the set is back."""
    lead = (3, 0.25)
    zone, glb, fmt = servo_zone(cfg, 3, lead)
    index = two_reader_vectors.ZONE_INDEX
    plan = srv_top.ServoPlan(cfg, zone, glb, index)
    plan.failures = []
    plan.wedge(TwoWedge(cfg, fmt, seed, 50))
    held = two_reader_vectors.TwoRead(cfg, zone, glb, index, seed + 5, lead=lead)
    plan.read(held)
    plan.clock += RECORD_WAIT
    cut = two_reader_vectors.TwoRead(cfg, zone, glb, index, seed + 10, lead=lead)
    plan.read(cut)
    clock = (cut.gate_rise + cut.gate_fall) // 2
    cut.gate_fall = clock

    # Hold the held read's record at the sink, then let part of it out before the reset
    plan.stream_lines = ["K 0 1", f"K {clock - RELEASE_LEAD} 0", f"C {clock}",
                         f"O {clock + OFFER_DELAY} {OFFER_WORD:08x}"]

    if domain == "chan":
        hold = srv_top_vectors.CHAN_HOLD
        released = hold
        start = clock + released
        checks = [("R", regmap.INT_STATUS, regmap.INT_CHAN_RESET, regmap.INT_CHAN_RESET),
                  ("W", regmap.INT_STATUS, regmap.INT_CHAN_RESET),
                  ("R", regmap.SRV_COUNT, 1, ALL),
                  ("P", regmap.ZONE_STATUS, regmap.STATUS_VALID | index | (2 << 12),
                   STATUS_MASK, regmap.POLL_LIMIT)]
        load = start + srv_top_vectors.CHAN_RESEND
        resend, script_load = load, None
    else:
        hold = srv_top_vectors.HOST_HOLD
        released = math.ceil(hold * srv_top_vectors.HOST_RATIO)
        # Start the script inside the reset, so that its first access completes in the first
        # host clock after the release
        start = clock + 1
        cleared = regmap.srv_result_words(srv_model.empty_result(0))
        checks = [("R", regmap.CTRL, 0, ALL), ("R", regmap.SM_LEN, 16, ALL),
                  ("R", regmap.ZONE_SEL, 0, ALL), ("R", regmap.ZONE_STATUS, 0, STATUS_MASK),
                  ("R", regmap.SRV_COUNT, 0, ALL)]
        checks += [("R", address, value, ALL) for address, value in cleared.items()]
        checks += [("W", address, value)
                   for address, value in regmap.srv_format_words(fmt).items()]
        checks.append(("W", regmap.SRV_STEP + 4 * index, zone["srv_step"]))
        checks += corner.write_globals(glb) + [("W", regmap.ZONE_SEL, index)]
        checks.append(("P", regmap.ZONE_STATUS, regmap.STATUS_VALID | index | (1 << 12),
                       STATUS_MASK, regmap.POLL_LIMIT))
        load = (clock + released + srv_top_vectors.SCRIPT_GAP
                + srv_top_vectors.HOST_ACCESS * len(checks) + srv_top_vectors.HOST_COMMIT)
        resend, script_load = None, (load, zone, glb)

    # Read gate in the first channel clock after the release, refused for want of a set
    bare = clock + released
    plan.bare_read(bare, bare + BARE_READ)

    # Next read once the set is back and the cut play has ended
    after = max(load + srv_top_vectors.RELOAD_MARGIN, cut.play_clock + cut.play_clocks
                + top_vectors.PLAY_MARGIN)
    plan.reset(domain, clock, hold, after, resend)
    plan.script(start, after, corner.register_lines(checks), script_load)
    plan.clock = after
    last = two_reader_vectors.TwoRead(cfg, zone, glb, index, seed + 20, lead=lead)
    plan.read(last)
    plan.wedge(TwoWedge(cfg, fmt, seed + 30, 51))
    print(f"two_reader_servo_vectors: {domain} reset in clock {clock} for {hold} clocks, "
          f"read gate from clock {bare}, set back in clock {load}, next read in clock {after}",
          flush=True)
    # A channel reset completes the cut record with filler, a host reset drops it
    filled = 1 if domain == "chan" else 0
    return plan, fmt, [(filled, (), []), (0, (bare,), [last])]


def resets(out, cfg):
    """A channel reset and a host reset, each alone in mid-capture of a two-reader sector."""
    names = []
    for number, domain in enumerate(("chan", "host")):
        name = f"{domain}_reset"
        plan, fmt, groups = reset_plan(cfg, SEED + 100 + 50 * number, domain)
        steps = {two_reader_vectors.ZONE_INDEX: plan.zone["srv_step"]}
        outcomes, kept = write_scenario(out, plan, name, fmt, steps, groups)
        expect(plan, [o.get("decoded") for o in outcomes] == [True],
               "the read after the reload does not decode")
        expect(plan, [res["status"] for _, res, _ in kept] == [srv_model.SRV_OK] * 2,
               "the wedges around the reset do not read")
        close_checks(out, plan, name)
        names.append(name)
    return names


SCENARIOS = {"wedges": wedges, "resets": resets}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    args = parser.parse_args()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    everything = []
    for name, writer in SCENARIOS.items():
        print(f"two_reader_servo_vectors: running scenario {name} in the closed-loop model",
              flush=True)
        names = writer(out, eq_model.LARGE)
        (out / f"{name}_large.txt").write_text("\n".join(names) + "\n")
        everything += names
    top_vectors.write_list(out, "large", everything)
    print(f"two_reader_servo_vectors: wrote {out}")


if __name__ == "__main__":
    main()
