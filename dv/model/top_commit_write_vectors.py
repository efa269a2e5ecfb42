#!/usr/bin/env python3
"""Write gates around a zone commit"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (code, corner, regmap, reset_vectors, srv_model, srv_top,  # noqa: E402
                   top_vectors, write_model)

SEED = 9700
OLD_INDEX = 3
NEW_INDEX = 4
OLD_EPOCH = 1
NEW_EPOCH = 2
SPAN = 3
# The two sets differ in every field that the write path uses
OLD_PRECOMP = [0x0, 0x3, 0x5, 0x6, 0x9, 0xA, 0xC, 0xF]
NEW_PRECOMP = [0xF, 0x1, 0xE, 0x2, 0xD, 0x4, 0xB, 0x7]
NEW_PREAMBLE = 264
NEW_GAP = 128
WRITE_LEAD = 40
COMMIT_AFTER = 500
STATUS_CLOCKS = 300
ALL = 0xFFFFFFFF
# Clocks from a gate at the pin to the gate register, and from there to the first bit
GATE_CLOCKS = 3
FIRST_BIT_CLOCKS = 3
# Clocks the gate stays high after the last bit before the framer's end is taken as settled
FRAMER_MARGIN = 8


class CommitRule:
    """Zone commits and write gates as the interface chapter lays them down.

    Clocks are those of the plan. Nothing else raises a gate, so chan_idle
    follows the write path alone.
    """

    def __init__(self, lanes, clocks):
        self.lanes = lanes
        self.pin = np.zeros(clocks + GATE_CLOCKS + 1, dtype=bool)
        self.busy = np.zeros(clocks + GATE_CLOCKS + 1, dtype=bool)

    def gate_register(self, t):
        return t >= GATE_CLOCKS and bool(self.pin[t - GATE_CLOCKS])

    def chan_idle(self, t):
        """The framer is idle from the clock after the first clock with its gate register low."""
        return (not self.gate_register(t) and not self.gate_register(t - 1) and not self.busy[t]
                and not self.busy[t - 1])

    def landing(self, sent):
        """Clock of set_load for a ZONE_SEL write in clock sent.

        The set is pending by sent + BUNDLE_CLOCKS at the latest, and becomes
        active in the clock after the first clock with chan_idle high. The
        channel must stay busy while the set crosses, or the landing would be
        the crossing's choice.
        """
        arrived = sent + srv_top.BUNDLE_CLOCKS
        if any(self.chan_idle(t) for t in range(sent, arrived + 1)):
            raise top_vectors.VectorError(f"chan_idle high while the set of clock {sent} crosses")
        t = arrived + 1
        while not self.chan_idle(t - 1):
            t += 1
        return t

    def take(self, rise):
        """Clock in which the framer takes a gate that rises at the pin in clock rise."""
        return rise + GATE_CLOCKS

    def write(self, rise, fall, bits):
        """Raise a gate for a sector of bits, marking the framer busy to its last bit."""
        self.pin[rise:fall] = True
        take = self.take(rise)
        last = take + FIRST_BIT_CLOCKS + -(-bits // self.lanes) - 1
        if fall + GATE_CLOCKS < last + FRAMER_MARGIN:
            raise top_vectors.VectorError(f"write gate falls in clock {fall}, too close to the "
                                          f"last bit in clock {last}")
        self.busy[take:last + 1] = True

    def outcome(self, rise, sent, landed):
        """The set a gate writes with ("old" or "new"), or "refused".

        The set crosses at a clock of the crossing's choosing after the
        ZONE_SEL write in clock sent, so no gate may be taken in that span.
        zone_busy is taken as low in the clock of set_load, in which set
        already holds the new set.
        """
        take = self.take(rise)
        if sent <= take < sent + srv_top.BUNDLE_CLOCKS:
            raise top_vectors.VectorError(f"gate taken in clock {take} while the set crosses")
        if take < sent:
            return "old"
        return "new" if take >= landed else "refused"


def zones(lanes):
    old = dict(top_vectors.corner_zone(lanes), precomp=OLD_PRECOMP)
    new = dict(top_vectors.corner_zone(lanes, NEW_PREAMBLE), gap_len=NEW_GAP,
               precomp=NEW_PRECOMP)
    return old, new


def build_name(cfg):
    return "large" if cfg["lanes"] == 8 else "small"


def scenario(cfg, out, seed, delay):
    """A commit that waits for a write sector, and the next gate delay clocks from its landing."""
    lanes = cfg["lanes"]
    name = build_name(cfg)
    label = f"commit_write_{'m' if delay < 0 else 'p'}{abs(delay)}"
    glb = top_vectors.default_glb()
    old, new = zones(lanes)
    # Draw the first sector's words as a read of that seed does, without its waveform
    words_first = code.random_host_words(np.random.default_rng(seed))
    read = top_vectors.Read(cfg, new, glb, NEW_INDEX, seed + 1)

    # Check that the second sector tells the two sets apart
    bits_old, _ = write_model.sector(read.host_words, old, glb)
    bits_new, _ = write_model.sector(read.host_words, new, glb)
    if bits_old.size == bits_new.size:
        raise top_vectors.VectorError(f"{label} {name}: both sets write sectors of one length")
    if any(a == b for a, b in zip(OLD_PRECOMP, NEW_PRECOMP)):
        raise top_vectors.VectorError(f"{label} {name}: a precompensation code is shared")

    # Write the first sector on the old set with the commit inside it
    plan = srv_top.ServoPlan(cfg, old, glb, OLD_INDEX)
    first_rise = WRITE_LEAD
    first_fall = plan.write(first_rise, words_first, old, glb)
    bits_first = plan.writes[-1][3].size
    rule = CommitRule(lanes, first_fall + 2 * -(-bits_new.size // lanes))
    rule.write(first_rise, first_fall, bits_first)
    sent = first_rise + COMMIT_AFTER
    if rule.outcome(first_rise, sent, None) != "old":
        raise top_vectors.VectorError(f"{label} {name}: the first sector is not on the old set")
    landed = rule.landing(sent)

    # Raise the second gate and write what the rule gives
    rise = landed + delay
    if rise <= first_fall:
        raise top_vectors.VectorError(f"{label} {name}: gate in clock {rise} before the first "
                                      f"falls in clock {first_fall}")
    used = rule.outcome(rise, sent, landed)
    if used == "refused":
        raise top_vectors.VectorError(f"{label} {name}: the rule refuses the gate")
    zone = new if used == "new" else old
    fall = plan.write(rise, read.host_words, zone, glb)
    rule.write(rise, fall, plan.writes[-1][3].size)
    print(f"top_commit_write_vectors: {label} {name}: first sector {first_rise} to {first_fall}, "
          f"ZONE_SEL in clock {sent}, set lands in clock {landed}, gate in clock {rise} taken "
          f"in clock {rule.take(rise)} on the {used} set, {plan.writes[-1][3].size} bits",
          flush=True)

    # Commit busy in the first sector, with the codes compared again before the landing
    plan.commits.append((sent, landed - SPAN - 1, new, glb, NEW_INDEX, NEW_EPOCH))
    plan.busy_reads.append((sent, OLD_INDEX, OLD_EPOCH))
    plan.extra_entries.append((NEW_INDEX, new))

    # Poll the new set, then check the write status of the second sector
    plan.clock = fall + top_vectors.PLAY_MARGIN
    plan.commit_polls.append((plan.clock, plan.clock + srv_top.POLL_CLOCKS, NEW_INDEX,
                              NEW_EPOCH))
    plan.clock += srv_top.POLL_CLOCKS + top_vectors.PLAY_MARGIN
    done = regmap.INT_WR_DONE | regmap.INT_WR_ERROR
    checks = [("P", reset_vectors.WR_COUNT, 2, ALL, regmap.POLL_LIMIT),
              ("R", reset_vectors.WR_STATUS, reset_vectors.WR_DONE, ALL),
              ("R", regmap.INT_STATUS, regmap.INT_WR_DONE, done),
              ("W", regmap.INT_STATUS, done)]
    plan.script(plan.clock, plan.clock + STATUS_CLOCKS, corner.register_lines(checks))
    plan.clock += STATUS_CLOCKS + top_vectors.PLAY_MARGIN

    # Read the second sector back on the new set
    plan.read(read)
    outcomes, _, _ = srv_top.write_servo_scenario(out, plan, label, srv_model.DEFAULT_FMT,
                                                  {OLD_INDEX: 0x1000, NEW_INDEX: 0x1000})
    if not outcomes[0].get("decoded"):
        raise top_vectors.VectorError(f"{label} {name}: the sector read back fails")
    return label, used


def build(args):
    out, cfg = args
    name = build_name(cfg)
    labels, sets = [], []
    for delay in range(-SPAN, SPAN + 1):
        label, used = scenario(cfg, out, SEED + 100 * cfg["lanes"] + delay, delay)
        labels.append(label)
        sets.append(used)
    print(f"top_commit_write_vectors: {name}: sets {sets}", flush=True)
    return name, {"scenarios": labels}


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, build, [], "top_commit_write_vectors")


if __name__ == "__main__":
    main()
