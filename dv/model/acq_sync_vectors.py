#!/usr/bin/env python3
"""Vector cases of the sync search for acq_sync, both builds, from the model of dsg_acq.

Usage: acq_sync_vectors.py VEC_DIR
Writes sync_large.txt and sync_small.txt in the format of the Acquisition chapter,
section Unit tests. Each case is four header lines and one line a clock:

  case <name> <clocks>
  zone <g0> <g1> <g2> <preamble_len> <gap_len> <sync_tol> <sync_margin> <lock_timeout>
       <sync_window> <eq_err_thresh>
  marks <sm1> <sm2> <sm_len>
  expect <mark> <lock> <found> <s1> <s2> <start> <sm2_framed> <close> <reason>
         <tap_hold>
  <gate> <tone> <eq_sample> <eq_level> <eq_erasure>

The zone line and the expect line are each one line in the file. sm1, sm2, eq_sample, eq_level and
eq_erasure are hexadecimal, the rest decimal. eq_sample and eq_level hold L
signed 7-bit values, lane l at bits 7l+6..7l, and eq_erasure holds L flags,
lane l at bit l. Clock 0 is the first stimulus line and sample
c L + l is lane l of clock c. The testbench
resets the unit before a case, drives the set valid with every other field 0,
eq_valid high, eq_err as eq_sample - eq_level, eq_erasure from the line,
write_gate low,
accepts every open, and holds the gate low for 8 clocks after the last line.
Every case ends with the gate low for at least four lines, so nothing of the
sector happens after them. Expected values are the model's: mark taken in
SEARCH (0, 1 or 2), first clock with locked, clock in which the mark is taken,
the sample indices of the chosen ends of SM1 and SM2 and of codeword bit 0,
sm2_framed of beat 0, the clock and reason of a close and the first clock of
tap_hold; -1 where one does not occur, and reason 0 without a close. The gate
rises in clock GATE_ON and the sequencer takes it through its gate register in clock
TAKE, so sample index i stands at gate position i - TAKE L - A of the sync windows.
The plain search of
the model is run on every case from its lock clock and must agree with the
sequencer, and every case checks what its construction implies.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_model, code, eq_model, sync_defaults  # noqa: E402

BUILDS = (("large", eq_model.LARGE), ("small", eq_model.SMALL))
# Late enough that the preamble can start 63 bits before gate position 0
GATE_ON = 12
TAKE = GATE_ON + acq_model.GATE_REGISTER
TAIL = 4
# Clocks the gate stays high after SM2's place, or after the timeout's close
GATE_AFTER_SM2 = 18
GATE_AFTER_CLOSE = 3
SAMPLE_MIN, SAMPLE_MAX = -64, 63
# Attempts when a case searches noise seeds for a property
SEED_TRIES = 400

BASE_ZONE = {"g0": 8, "g1": 0, "g2": -8, "preamble_len": 200, "gap_len": 64, "sync_tol": 0,
             "sync_margin": 4, "lock_timeout": 400, "sync_window": 12, "eq_err_thresh": 10}
BASE_MARKS = {"sm1": sync_defaults.SM1, "sm2": sync_defaults.SM2, "sm_len": 16}
WIDE_MARKS = {24: (0xB38E5C, 0x4C71A3), 32: (0xE13A96C5, 0x2B74D0F9)}
# Marks whose first bits continue the preamble, so that an eq clock holding them still locks
LOCK_MARKS = {8: 0xCC73, 4: 0xCCC5}
# Marks with long runs, whose windows one and two bits off their place have few errors
RUN_MARKS = (0xFF00, 0xF0F0, 0xFFF0, 0xFC03, 0xE01F)
# Further marks tried, in a fixed random order, when none of those shows a case
MARK_SEED = 600
MARK_TRIES = 4000


def origin(cfg):
    """Sample index of gate position 0."""
    return TAKE * cfg["lanes"] + acq_model.sync_latency(cfg)


class Case:
    """One sector: lead-in, preamble, SM1, gap, SM2 and data, as samples of the zone target.

    offset is the gate position of the preamble's first bit, so both marks stand offset
    bits from their places, and gap_shift adds bits to the gap (removes them when
    negative) to move SM2 alone. gap_tone replaces the gap's first bits by the preamble
    pattern, and lock_free adds noise to the preamble so that it never locks.
    """

    def __init__(self, cfg, name, zone=None, marks=None, offset=0, sigma=0.0, seed=1,
                 tone_lag=-10, gap_shift=0, gap_tone=0):
        self.cfg, self.name = cfg, name
        self.lanes = cfg["lanes"]
        self.zone = dict(BASE_ZONE, **(zone or {}))
        self.glb = dict(BASE_MARKS, **(marks or {}))
        self.glb["loop_freeze"] = 0
        rng = np.random.default_rng(seed)
        n = self.glb["sm_len"]
        lead_bits = origin(cfg) + offset
        mark1 = code.mark_bits(self.glb["sm1"], n)
        mark2 = code.mark_bits(self.glb["sm2"], n)
        gap = code.prbs7(self.zone["gap_len"])
        if gap_tone:
            gap[:gap_tone] = code.tone(gap_tone)
        if gap_shift >= 0:
            gap = np.concatenate([rng.integers(0, 2, gap_shift), gap])
        else:
            gap = gap[-gap_shift:]
        self.bits = np.concatenate([rng.integers(0, 2, lead_bits),
                                    code.tone(self.zone["preamble_len"]), mark1, gap, mark2,
                                    rng.integers(0, 2, 64 * self.lanes)]).astype(np.int64)
        self.sm1_end = lead_bits + self.zone["preamble_len"] + n - 1
        self.sm2_end = self.sm1_end + gap.size + n
        g = (self.zone["g0"], self.zone["g1"], self.zone["g2"])
        self.true = np.array([0, 0] + [eq_model.target_level(*g, tuple(self.bits[k - 2:k + 1]))
                                       for k in range(2, self.bits.size)], dtype=np.int64)
        noise = np.rint(rng.normal(0.0, sigma, self.bits.size)).astype(np.int64) if sigma else 0
        self.samples = self.true + noise
        self.marked = np.zeros(self.bits.size, dtype=np.int64)

        # Gate through SM2 and a few beats, and past the close when SM2's window closes
        self.windows = acq_model.Windows(self.zone, self.glb, cfg, TAKE)
        self.gate_off = max(self.sm2_end // self.lanes + GATE_AFTER_SM2,
                            self.timeout_close() + GATE_AFTER_CLOSE)
        self.clocks = self.gate_off + TAIL
        self.tone_from = GATE_ON + tone_lag

    def timeout_close(self):
        """Clock of the close when SM2's window closes in SEARCH without a mark."""
        return self.windows.c2 + acq_model.DECISION_DELAY + 1

    def tap_hold_clock(self):
        """First clock of tap_hold after SM1's window closed without a hit."""
        return self.windows.c1 + acq_model.DECISION_DELAY + 1

    def position(self, index):
        """Gate position of a sample index."""
        return index - origin(self.cfg)

    def index(self, position):
        return position + origin(self.cfg)

    def mark_index(self, which, j):
        """Sample index of the mark bit j bits before the mark's last one."""
        return (self.sm1_end if which == 1 else self.sm2_end) - j

    def expected_sample(self, which, j):
        exp = acq_model.mark_expectation(self.zone, self.glb, which)
        return exp[j]

    def set_sample(self, index, value):
        self.samples[index] = value

    def offset_mark(self, which, j, offset):
        """Put the sample of mark bit j offset codes from its expected value."""
        self.samples[self.mark_index(which, j)] = self.expected_sample(which, j) + offset

    def mark_erased(self, which, positions, values=None):
        """Mark mark bits as erasures, at their expected values or at the given ones."""
        for k, j in enumerate(positions):
            index = self.mark_index(which, j)
            self.marked[index] = 1
            self.samples[index] = self.expected_sample(which, j) if values is None else values[k]

    def damage(self, which, count, offset=None):
        """Make count positions of a mark errors, spread over it."""
        n = self.glb["sm_len"]
        offset = self.zone["sync_margin"] + 1 if offset is None else offset
        for e in range(count):
            j = (e * 5 + 1) % n
            self.offset_mark(which, j, offset if e % 2 == 0 else -offset)

    def unlockable(self, first=0):
        """Move every sample from index first on by one code, so no eq clock locks at
        eq_err_thresh 0."""
        self.samples[first:] += np.where(self.true[first:] >= 0, 1, -1)

    def run(self):
        """Run the model over the case; returns the stimulus lines and the expect line."""
        L = self.lanes
        g = (self.zone["g0"], self.zone["g1"], self.zone["g2"])
        samples = np.clip(self.samples, SAMPLE_MIN, SAMPLE_MAX)
        count = self.clocks * L
        if samples.size < count:
            samples = np.concatenate([samples, np.zeros(count - samples.size, np.int64)])
        samples = samples[:count].reshape(self.clocks, L)
        marked = self.marked[:count]
        if marked.size < count:
            marked = np.concatenate([marked, np.zeros(count - marked.size, np.int64)])
        marked = marked.reshape(self.clocks, L)
        levels = np.vectorize(lambda e: eq_model.slice_level(int(e), *g))(samples)
        acq = acq_model.Acq(self.cfg)
        lock = close = tap_hold = -1
        reason = 0
        sm2_framed = 0
        lines = []
        for c in range(self.clocks):
            gate = int(GATE_ON <= c < self.gate_off)
            tone = int(self.tone_from <= c < self.gate_off)
            out = acq.outputs_reg
            ctl = acq.loop_ctl()
            if ctl.locked and lock < 0:
                lock = c
            if ctl.tap_hold and tap_hold < 0:
                tap_hold = c
            if out["close"] and close < 0:
                close, reason = c, out["reason"]
            if out["first"]:
                sm2_framed = out["sm2_framed"]
            sample = [int(v) for v in samples[c]]
            level = [int(v) for v in levels[c]]
            erasure = [int(v) for v in marked[c]]
            eq = {"eq_valid": 1, "eq_sample": sample, "eq_level": level,
                  "eq_err": [s - v for s, v in zip(sample, level)], "eq_erasure": erasure}
            corr = {"valid": 1, "tone": tone, "whole": tone, "in_phase": 0, "quadrature": 0}
            acq.step(self.zone, self.glb, gate, 0, 0, 1, corr, eq)
            lines.append(f"{gate} {tone} {pack(sample)} {pack(level)} {flags(erasure)}")
        if acq.state != acq_model.IDLE:
            raise ValueError(f"{self.name}: the sector is still open after the last line")

        found = acq.sync_record or {}
        record = {"mark": found.get("mark", 0), "lock": lock,
                  "found": found.get("found_clock", -1), "s1": found.get("sm1"),
                  "s2": found.get("sm2"), "start": found.get("start"), "first": found.get("first"),
                  "sm2_framed": sm2_framed, "close": close, "reason": reason,
                  "tap_hold": tap_hold}
        for key in ("s1", "s2", "start", "first"):
            record[key] = -1 if record[key] is None else record[key]

        # The plain search from the lock clock must agree with the sequencer
        if lock >= 0:
            plain = acq_model.search_stream(self.zone, self.glb, self.cfg, samples.tolist(),
                                            TAKE,
                                            search_from=lock, marks=marked.tolist())
            want = (record["mark"], record["s1"] if record["mark"] == 1 else record["s2"],
                    record["s2"], record["start"])
            got = tuple(-1 if v is None else v
                        for v in (plain["mark"], plain["position"], plain["sm2"], plain["start"]))
            if want != got:
                raise ValueError(f"{self.name}: plain search {got} against the sequencer {want}")
        self.record = record
        self.lines = lines
        return self

    def text(self):
        z, m, r = self.zone, self.glb, self.record
        head = [f"case {self.name} {self.clocks}",
                f"zone {z['g0']} {z['g1']} {z['g2']} {z['preamble_len']} {z['gap_len']} "
                f"{z['sync_tol']} {z['sync_margin']} {z['lock_timeout']} {z['sync_window']} "
                f"{z['eq_err_thresh']}",
                f"marks {m['sm1']:x} {m['sm2']:x} {m['sm_len']}",
                f"expect {r['mark']} {r['lock']} {r['found']} {r['s1']} {r['s2']} {r['start']} "
                f"{r['sm2_framed']} {r['close']} {r['reason']} {r['tap_hold']}"]
        return "\n".join(head + self.lines) + "\n"


def pack(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & 0x7F) << (7 * lane)
    return f"{word:x}"


def flags(values):
    return f"{sum(int(v) << lane for lane, v in enumerate(values)):x}"


def require(case, condition, what):
    if not condition:
        raise ValueError(f"{case.name}: {what}: {case.record}")
    return case


def true_start(case):
    return case.sm2_end + 1


def counts_around(case, which, shifts):
    """Error count of the mark's window at each shift from its place."""
    exp = np.array(acq_model.mark_expectation(case.zone, case.glb, which))
    end = case.sm1_end if which == 1 else case.sm2_end
    samples = np.clip(case.samples, SAMPLE_MIN, SAMPLE_MAX)
    out = {}
    for s in shifts:
        index = end + s - np.arange(exp.size)
        out[s] = int(np.sum((case.marked[index] != 0)
                            | (np.abs(samples[index] - exp) > case.zone["sync_margin"])))
    return out


def search_seed(cfg, name, make, accept):
    """First noise seed whose case, built by make(seed), shows the property accept(case)."""
    for seed in range(1, SEED_TRIES + 1):
        case = make(seed).run()
        if accept(case):
            case.name = name
            return case
    raise ValueError(f"{name}: no seed out of {SEED_TRIES} shows the case")


def base_cases(cfg):
    L = cfg["lanes"]
    out = []

    # Each mark at every lane offset, clean samples, tolerance 0
    for offset in range(L):
        case = Case(cfg, "sm1_lane", offset=offset, seed=10 + offset).run()
        case.name = f"sm1_lane_{case.sm1_end % L}"
        out.append(require(case, case.record["mark"] == 1 and case.record["s2"] == case.sm2_end
                           and case.record["start"] == true_start(case)
                           and case.record["tap_hold"] == -1, "SM1 and SM2 at place"))
        case = Case(cfg, "sm2_lane", offset=offset, seed=20 + offset)
        case.damage(1, 1)
        case.run()
        case.name = f"sm2_lane_{case.sm2_end % L}"
        out.append(require(case, case.record["mark"] == 2 and case.record["sm2_framed"] == 1
                           and case.record["start"] == true_start(case)
                           and case.record["tap_hold"] == case.tap_hold_clock(),
                           "SM2 in its window"))

    # Samples exactly at the margin and one code beyond it, on SM1 and in SM2's window
    for margin in (0, 6, 15):
        for sign in (1, -1):
            tag = f"m{margin}_{'plus' if sign > 0 else 'minus'}"
            case = Case(cfg, f"sm1_at_margin_{tag}", zone={"sync_margin": margin}, seed=30)
            case.offset_mark(1, 3, sign * margin)
            out.append(require(case.run(), case.record["mark"] == 1, "SM1 taken"))
            case = Case(cfg, f"sm1_beyond_margin_{tag}", zone={"sync_margin": margin}, seed=31)
            case.offset_mark(1, 3, sign * (margin + 1))
            out.append(require(case.run(), case.record["mark"] == 2, "SM1 missed"))
            case = Case(cfg, f"sm2_window_at_margin_{tag}", zone={"sync_margin": margin},
                        seed=32)
            case.offset_mark(2, 9, sign * margin)
            out.append(require(case.run(), case.record["s2"] == case.sm2_end, "SM2 in window"))
            case = Case(cfg, f"sm2_window_beyond_margin_{tag}", zone={"sync_margin": margin},
                        seed=33)
            case.offset_mark(2, 9, sign * (margin + 1))
            out.append(require(case.run(), case.record["mark"] == 1 and case.record["s2"] == -1
                               and case.record["start"] == true_start(case),
                               "SM2 missed in its window, SM1 places the data"))

    # Tolerance 0 and above: exactly sync_tol errors hit, one more misses
    for tol in (0, 1, 2, 3):
        zone = {"sync_tol": tol, "sync_margin": 8}
        case = Case(cfg, f"tol{tol}_sm1_at_tol", zone=zone, seed=40 + tol)
        case.damage(1, tol)
        out.append(require(case.run(), case.record["mark"] == 1, "SM1 taken"))
        case = Case(cfg, f"tol{tol}_sm1_over_tol", zone=zone, seed=50 + tol)
        case.damage(1, tol + 1)
        out.append(require(case.run(), case.record["mark"] == 2, "SM1 missed"))
        case = Case(cfg, f"tol{tol}_sm2_window_over_tol", zone=zone, seed=60 + tol)
        case.damage(2, tol + 1)
        out.append(require(case.run(), case.record["s2"] == -1, "SM2 missed in its window"))

    # Every mark length under noise, the asymmetric target and the target (8, 16, 8)
    for n, target in ((16, (6, 16, 10)), (24, (8, 16, 8)), (32, (6, 16, 10))):
        marks = wide_marks(n)
        zone = {"g0": target[0], "g1": target[1], "g2": target[2], "sync_tol": 2,
                "sync_margin": 10}
        case = Case(cfg, f"len{n}_noise", zone=zone, marks=marks, sigma=3.0, seed=70 + n)
        out.append(require(case.run(), case.record["mark"] == 1, "SM1 taken"))
        case = Case(cfg, f"len{n}_sm1_missed", zone=zone, marks=marks, sigma=3.0, seed=71 + n)
        case.damage(1, 3, 20)
        out.append(require(case.run(), case.record["mark"] == 2, "SM2 in its window"))
        case = Case(cfg, f"len{n}_both_missed", zone=zone, marks=marks, sigma=3.0, seed=72 + n)
        case.damage(1, 3, 20)
        case.damage(2, 3, 20)
        out.append(require(case.run(), case.record["mark"] == 0
                           and case.record["reason"] == acq_model.END_SYNC_TIMEOUT
                           and case.record["close"] == case.timeout_close(),
                           "timeout when SM2's window closes"))

    # A window one bit early and one late under noise. The mark's runs make its shifted
    # windows close, so the first hit may lie before the place, and a hit at the place may
    # have a late neighbour that also hits
    noisy = {"sync_tol": 3, "sync_margin": 14}
    runs = {"sm1": 0xFF0F, "sm2": 0x71D9}
    early = search_seed(
        cfg, "early_window_under_noise",
        lambda seed: Case(cfg, "early", zone=noisy, marks=runs, sigma=4.0, seed=seed),
        lambda c: c.record["first"] == c.sm1_end - 1 and c.record["s1"] == c.sm1_end)
    out.append(early)
    late = search_seed(
        cfg, "late_window_under_noise",
        lambda seed: Case(cfg, "late", zone=noisy, marks=runs, sigma=4.0, seed=seed),
        lambda c: (c.record["first"] == c.sm1_end and c.record["s1"] == c.sm1_end
                   and counts_around(c, 1, (1,))[1] <= 3))
    out.append(late)

    # An SM1 taken off its place and corrected by SM2 in its window
    def off_place(seed):
        case = Case(cfg, "corrected", zone=noisy, marks={"sm1": 0x0FF0, "sm2": 0x71D9},
                    sigma=4.0, seed=seed)
        case.damage(1, 2, 20)
        return case

    corrected = search_seed(
        cfg, "sm1_off_corrected_by_sm2", off_place,
        lambda c: (c.record["mark"] == 1 and c.record["s1"] != c.sm1_end
                   and c.record["s2"] == c.sm2_end and c.record["start"] == true_start(c)))
    out.append(corrected)

    # Best windows two bits after the first hit and in the eq clock after it
    def shifted(marks):
        return lambda seed: Case(cfg, "best", zone=noisy, marks=marks, sigma=4.0, seed=seed,
                                 offset=seed % L)

    out.append(search_seed(cfg, "best_window_two_bits_on",
                           shifted({"sm1": 0x0FF0, "sm2": 0x71D9}),
                           lambda c: c.record["mark"] == 1
                           and c.record["s1"] - c.record["first"] == 2))
    out.append(search_seed(cfg, "best_window_next_clock",
                           shifted({"sm1": 0xFF0F, "sm2": 0x71D9}),
                           lambda c: c.record["mark"] == 1 and c.record["first"] % L
                           + c.record["s1"] - c.record["first"] >= L))

    # The preamble's 1100 pattern running into SM1 for eight bits, and a mark whose first
    # twelve bits continue it, which the search takes inside the preamble
    zone = {"sync_tol": 2, "sync_margin": 10}
    case = Case(cfg, "preamble_into_sm1", zone=zone, marks={"sm1": 0xCC73}, sigma=3.0, seed=90)
    out.append(require(case.run(), case.record["s1"] == case.sm1_end, "SM1 at its place"))
    out.append(search_seed(
        cfg, "preamble_like_sm1",
        lambda seed: Case(cfg, "preamble_like", zone=zone, marks={"sm1": 0xCCC5}, sigma=3.0,
                          seed=89 + seed),
        lambda c: c.record["mark"] == 1 and c.record["s1"] < c.sm1_end))

    # Marked samples at their expected values: tol of them hit, one more misses, on SM1
    # and in SM2's window
    for tol in (0, 1, 2, 3):
        zone = {"sync_tol": tol, "sync_margin": 8}
        spread = [(e * 5 + 1) % 16 for e in range(tol + 1)]
        case = Case(cfg, f"tol{tol}_sm1_marked_at_tol", zone=zone, seed=100 + tol)
        case.mark_erased(1, spread[:tol])
        out.append(require(case.run(), case.record["mark"] == 1
                           and case.record["s1"] == case.sm1_end, "SM1 taken"))
        case = Case(cfg, f"tol{tol}_sm1_marked_over_tol", zone=zone, seed=110 + tol)
        case.mark_erased(1, spread)
        out.append(require(case.run(), case.record["mark"] == 2
                           and case.record["start"] == true_start(case), "SM1 missed"))
        case = Case(cfg, f"tol{tol}_sm2_window_marked_over_tol", zone=zone, seed=120 + tol)
        case.mark_erased(2, spread)
        out.append(require(case.run(), case.record["mark"] == 1 and case.record["s2"] == -1,
                           "SM2 missed in its window"))
        if tol:
            case = Case(cfg, f"tol{tol}_sm1_marked_under_tol", zone=zone, seed=130 + tol)
            case.mark_erased(1, spread[:tol - 1])
            out.append(require(case.run(), case.record["mark"] == 1
                               and case.record["s1"] == case.sm1_end, "SM1 taken"))

    # A marked run over SM1 whose samples swing through every level, SM2 in its window
    swing = [(-1) ** k * (8 + 8 * k) for k in range(8)]
    for tol, run_from in ((0, 4), (2, 0), (2, 8)):
        case = Case(cfg, f"sm1_marked_run_{run_from}_tol{tol}",
                    zone={"sync_tol": tol, "sync_margin": 8}, seed=140 + run_from)
        case.mark_erased(1, range(run_from, run_from + 8), swing)
        out.append(require(case.run(), case.record["mark"] == 2
                           and case.record["s2"] == case.sm2_end
                           and case.record["start"] == true_start(case), "SM2 in its window"))

    # A marked run that matches SM2 exactly, inside SM2's window after a missed SM1;
    # without the flags the search takes it
    for tol in (0, 2):
        case = Case(cfg, f"sm2_copy_marked_in_window_tol{tol}",
                    zone={"sync_tol": tol, "sync_margin": 8, "sync_window": 40}, seed=150 + tol)
        case.damage(1, tol + 1)
        copy_end = case.sm2_end - 20
        copy_mark(case, 2, copy_end, marked=True)
        flagged = case.marked.copy()
        case.marked[:] = 0
        case.run()
        require(case, case.record["mark"] == 2 and case.record["s2"] == copy_end,
                "copy taken without the flags")
        case.marked = flagged
        out.append(require(case.run(), case.record["mark"] == 2
                           and case.record["s2"] == case.sm2_end
                           and case.record["start"] == true_start(case), "SM2 at its place"))

    # Copies of SM2 inside SM2's window are never looked at after SM1
    case = Case(cfg, "sm2_copies_after_sm1", zone={"sync_window": 40}, seed=95)
    for at in (case.sm2_end - 20, case.sm2_end - 37):
        copy_mark(case, 2, at)
    low2, high2 = case.windows.span[2]
    if case.position(case.sm2_end - 37) < low2:
        raise ValueError(f"{case.name}: a copy ends before SM2's window")
    out.append(require(case.run(), case.record["mark"] == 1
                       and case.record["start"] == true_start(case), "SM1 places the data"))
    return out


def wide_marks(n):
    return {"sm_len": n} if n == 16 else {"sm1": WIDE_MARKS[n][0], "sm2": WIDE_MARKS[n][1],
                                          "sm_len": n}


def copy_mark(case, which, end, marked=False):
    """Write the expected samples of a mark to end at sample index end."""
    exp = acq_model.mark_expectation(case.zone, case.glb, which)
    for j, value in enumerate(exp):
        case.samples[end - j] = value
        if marked:
            case.marked[end - j] = 1


def edge_cases(cfg, n, widths):
    """Each mark at the first and last position of its window and one bit beyond each.

    Returns the cases and the lanes at which each edge was placed.
    """
    L = cfg["lanes"]
    marks = wide_marks(n)
    out = []
    lanes = {"sm1_first": set(), "sm1_last": set(), "sm2_first": set(), "sm2_last": set()}
    for w in widths:
        # A wide window needs a gap that keeps SM2 whole when SM1 moves past the window
        zone = {"sync_window": w, "gap_len": 64 if w < 32 else 256}
        tag = f"w{w}_len{n}"
        probe = Case(cfg, "probe", zone=zone, marks=marks)
        frame = probe.windows
        low1, high1 = frame.span[1]
        low2, high2 = frame.span[2]
        seed = 200 + w + n

        # SM1 at both edges of its window, SM2 kept at its place when SM1 is outside
        for edge, position in (("first", low1), ("last", high1)):
            if edge == "last" and w == 0:
                continue
            offset = position - frame.q1
            case = Case(cfg, f"{tag}_sm1_{edge}", zone=zone, marks=marks, offset=offset,
                        seed=seed).run()
            lanes[f"sm1_{edge}"].add(case.sm1_end % L)
            out.append(require(case, case.record["mark"] == 1
                               and case.record["s1"] == case.sm1_end
                               and case.position(case.sm1_end) == position
                               and case.record["start"] == true_start(case)
                               and case.record["tap_hold"] == -1, "SM1 at the window's edge"))
            beyond = offset - 1 if edge == "first" else offset + 1
            case = Case(cfg, f"{tag}_sm1_{'before' if edge == 'first' else 'after'}",
                        zone=zone, marks=marks, offset=beyond, gap_shift=-beyond,
                        seed=seed + 1).run()
            out.append(require(case, case.record["mark"] == 2 and case.record["s1"] == -1
                               and case.record["s2"] == case.sm2_end
                               and case.position(case.sm2_end) == frame.q2
                               and case.record["sm2_framed"] == 1
                               and case.record["tap_hold"] == case.tap_hold_clock(),
                               "SM1 one bit outside, SM2 frames"))

        # SM2 alone at both edges of its window after a missed SM1
        for edge, position in (("first", low2), ("last", high2)):
            if edge == "last" and w == 0:
                continue
            shift = position - frame.q2
            case = Case(cfg, f"{tag}_sm2_{edge}", zone=zone, marks=marks, gap_shift=shift,
                        seed=seed + 2)
            case.damage(1, 1)
            case.run()
            lanes[f"sm2_{edge}"].add(case.sm2_end % L)
            out.append(require(case, case.record["mark"] == 2
                               and case.record["s2"] == case.sm2_end
                               and case.position(case.sm2_end) == position
                               and case.record["sm2_framed"] == 1
                               and case.record["start"] == true_start(case)
                               and case.record["tap_hold"] == case.tap_hold_clock(),
                               "SM2 at the window's edge"))
            beyond = shift - 1 if edge == "first" else shift + 1
            case = Case(cfg, f"{tag}_sm2_{'before' if edge == 'first' else 'after'}",
                        zone=zone, marks=marks, gap_shift=beyond, seed=seed + 3)
            case.damage(1, 1)
            case.run()
            out.append(require(case, case.record["mark"] == 0
                               and case.record["close"] == case.timeout_close()
                               and case.record["reason"] == acq_model.END_SYNC_TIMEOUT
                               and case.record["tap_hold"] == case.tap_hold_clock(),
                               "SM2 one bit outside, timeout"))

        # Both marks one bit late at a zero width
        if w == 0:
            case = Case(cfg, f"{tag}_both_late", zone=zone, marks=marks, offset=1,
                        seed=seed + 4).run()
            out.append(require(case, case.record["mark"] == 0
                               and case.record["close"] == case.timeout_close()
                               and case.record["tap_hold"] == case.tap_hold_clock(),
                               "both marks outside, timeout"))
    return out, lanes


def lock_cases(cfg):
    """Lock in the middle of SM1's window and after it, lock_timeout, and no lock at all."""
    L = cfg["lanes"]
    W = 32 // L
    out = []

    def tone_lag_for(lock_clock):
        # Start in the clock after the tone has held W/2 + 1 clocks, lock 12 clocks later
        return lock_clock - 12 - 1 - W // 2 - GATE_ON

    # Lock two clocks after SM1's window opens, SM1 ending in the lock clock and before it.
    # The mark's first bits continue the preamble, so the eq clock that locks holds them
    zone = {"sync_window": 24}
    marks = {"sm1": LOCK_MARKS[L]}
    frame = Case(cfg, "probe", zone=zone, marks=marks).windows
    lock_clock = frame.clock_of(frame.span[1][0]) + 2
    first = frame.position(lock_clock, 0)
    for name, position, want in (("late_lock_sm1_in_lock_clock", first, 1),
                                 ("late_lock_sm1_before_lock_clock", first - 1, 2)):
        case = Case(cfg, name, zone=zone, marks=marks, offset=position - frame.q1,
                    tone_lag=tone_lag_for(lock_clock), seed=300 + want).run()
        low1, high1 = frame.span[1]
        require(case, low1 <= position <= high1 and lock_clock < frame.c1
                and frame.clock_of(position) == lock_clock - (want == 2),
                "SM1 inside its window, lock before it closes")
        out.append(require(case, case.record["lock"] == lock_clock
                           and case.record["mark"] == want
                           and case.record["start"] == true_start(case),
                           "SM1 searched from lock"))

    # Lock after SM1's window has closed, on a gap whose first half repeats the preamble
    zone = {"sync_window": 4, "gap_len": 128}
    probe = Case(cfg, "probe", zone=zone)
    lock_clock = probe.windows.c1 + acq_model.DECISION_DELAY + 3
    for name, damaged in (("lock_after_sm1_window", False),
                          ("lock_after_sm1_window_sm2_missed", True)):
        case = Case(cfg, name, zone=zone, gap_tone=64, tone_lag=tone_lag_for(lock_clock),
                    seed=310 + int(damaged))
        if damaged:
            case.damage(2, 1)
        case.run()
        want_mark = 0 if damaged else 2
        out.append(require(case, case.record["lock"] == lock_clock
                           and case.record["mark"] == want_mark
                           and case.record["tap_hold"] == case.tap_hold_clock()
                           and (damaged or case.record["s2"] == case.sm2_end)
                           and (not damaged or case.record["close"] == case.timeout_close()),
                           "SM2's window alone after a late lock"))

    # A gate that falls in the clock in which SM2's window closes wins over the timeout
    case = Case(cfg, "gate_drop_as_sm2_window_closes", seed=330)
    case.damage(1, 1)
    case.damage(2, 1)
    case.gate_off = case.windows.c2 + acq_model.DECISION_DELAY - acq_model.GATE_REGISTER
    case.clocks = case.gate_off + TAIL
    out.append(require(case.run(), case.record["mark"] == 0
                       and case.record["close"] == case.timeout_close()
                       and case.record["reason"] == acq_model.END_GATE_DROP, "gate drop wins"))

    # A tone held only after SM2's window has closed ends the read in the first SETTLE
    # clock. The tone limit allows that only with a short gap and a narrow window, which
    # the large build alone reaches
    zone = {"sync_window": 4, "gap_len": 32}
    probe = Case(cfg, "probe", zone=zone)
    held = probe.windows.c2 + acq_model.DECISION_DELAY - 1
    last_tone = TAKE + 3 + (probe.zone["preamble_len"] >> (L.bit_length() - 1)) + 16
    if held <= last_tone:
        case = Case(cfg, "tone_after_sm2_window", zone=zone, tone_lag=held - W // 2 - GATE_ON,
                    seed=340).run()
        out.append(require(case, case.record["lock"] == -1 and case.record["mark"] == 0
                           and case.record["close"] == held + 2
                           and case.record["reason"] == acq_model.END_SYNC_TIMEOUT,
                           "timeout in the first SETTLE clock"))
    else:
        print(f"acq_sync_vectors: {L} lanes: the tone limit ends a read before SM2's window "
              f"can close in TONE, so tone_after_sm2_window is not written", flush=True)

    # No lock: SM2's window closes in SETTLE, and lock_timeout ends the read before it
    for name, timeout in (("never_locks_sm2_window_closes", 1023), ("lock_timeout_20", 20),
                          ("lock_timeout_0", 0)):
        case = Case(cfg, name, zone={"eq_err_thresh": 0, "lock_timeout": timeout}, seed=320)
        case.unlockable()
        case.run()
        start = TAKE + 3 + 1
        want = case.timeout_close() if timeout == 1023 else start + timeout + 1
        out.append(require(case, case.record["lock"] == -1 and case.record["mark"] == 0
                           and case.record["close"] == want
                           and case.record["reason"] == acq_model.END_SYNC_TIMEOUT,
                           "timeout in SETTLE"))
    return out


def best_edge_cases(cfg, widths):
    """The best window when p+1 or p+2 lies beyond the window's last position."""
    out = []
    for which in (1, 2):
        for w in widths[which]:
            for p_back in (1, 2):
                case = best_edge_case(cfg, which, w, p_back)
                out.append(case)
    return out


def best_edge_case(cfg, which, w, p_back):
    """A mark one bit after its window's last position, whose windows p_back and p_back - 1
    bits earlier hit with the last of them the best one left.

    The mark itself, at p + p_back + 1, has fewer errors but takes no part.
    """
    zone = {"sync_window": w, "sync_margin": 4}
    name = f"best_at_edge_sm{which}_w{w}_p{'last' if p_back == 1 else 'before_last'}"
    order = np.random.default_rng(MARK_SEED + w).permutation(1 << 16)
    for mark in list(RUN_MARKS) + [int(m) for m in order[:MARK_TRIES]]:
        marks = {"sm1": mark} if which == 1 else {"sm2": mark}
        probe = Case(cfg, "probe", zone=zone, marks=marks)
        low, high = probe.windows.span[which]
        place = probe.windows.q1 if which == 1 else probe.windows.q2
        beyond = high + 1 - place
        if which == 1:
            case = Case(cfg, name, zone=zone, marks=marks, offset=beyond, seed=400 + w)
        else:
            case = Case(cfg, name, zone=zone, marks=marks, gap_shift=beyond, seed=400 + w)
        counts = counts_around(case, which, range(low - high - 1, 0))
        tol = counts[-p_back]
        earlier = [c for s, c in counts.items() if s < -p_back]
        if tol > 15 or min(earlier) <= tol or (p_back == 2 and counts[-1] >= tol):
            continue
        case.zone["sync_tol"] = tol
        if which == 2:
            # SM1 misses every window of its own
            case.damage(1, tol + 4, 20)
        case.run()
        end = case.sm1_end if which == 1 else case.sm2_end
        got = case.record["s1"] if which == 1 else case.record["s2"]
        return require(case, case.record["mark"] == which and got == end - 1
                       and case.record["first"] == end - p_back,
                       "the window's last position chosen")
    raise ValueError(f"{name}: no mark out of {MARK_TRIES} shows the case")


def cases(cfg):
    L = cfg["lanes"]
    out = base_cases(cfg)

    # Window edges at every lane offset, then a zero width, the widest, every mark length
    edges, lanes = edge_cases(cfg, 16, range(L, 2 * L))
    for edge, seen in lanes.items():
        if seen != set(range(L)):
            raise ValueError(f"{edge}: lanes {sorted(seen)} of {L} reached")
    out += edges
    out += edge_cases(cfg, 16, (0, 63))[0]
    out += edge_cases(cfg, 24, (5,))[0]
    out += edge_cases(cfg, 32, (9,))[0]

    # SM2's window opening where SM1's closes, with a wide window over a short gap
    zone = {"sync_window": 30, "gap_len": 32}
    probe = Case(cfg, "probe", zone=zone)
    low2 = probe.windows.span[2][0]
    require(probe, low2 == probe.windows.span[1][1] + 1, "windows meet")
    for name, position, want in (("sm2_at_clipped_opening", low2, 2),
                                 ("sm2_in_sm1_window", low2 - 1, 0)):
        case = Case(cfg, name, zone=zone, gap_shift=position - probe.windows.q2, seed=500)
        case.damage(1, 1)
        out.append(require(case.run(), case.record["mark"] == want, "SM2's window opening"))

    out += lock_cases(cfg)
    # SM2's windows are narrower, because a window of the gap that hits as often as one
    # two bits off a mark is common in the wider ones
    out += best_edge_cases(cfg, {1: (12, 13), 2: (2, 3)})
    return out


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    for build, cfg in BUILDS:
        written = cases(cfg)
        with open(out / f"sync_{build}.txt", "w") as handle:
            for case in written:
                handle.write(case.text())
        for case in written:
            r = case.record
            print(f"acq_sync_vectors: {build} {case.name}: mark {r['mark']}, lock {r['lock']}, "
                  f"found {r['found']}, s1 {r['s1']} (place {case.sm1_end}), s2 {r['s2']} "
                  f"(place {case.sm2_end}), start {r['start']}, sm2_framed {r['sm2_framed']}, "
                  f"close {r['close']} reason {r['reason']}", flush=True)
        print(f"acq_sync_vectors: {build}: {len(written)} cases", flush=True)
    print(f"acq_sync_vectors: wrote {out}")


if __name__ == "__main__":
    main()
