#!/usr/bin/env python3
"""Default sync marks, sync_margin and sync_window from the false-hit probability of each window.

Usage: mark_false_match.py [--reads N] [--jobs N] [--check]
Measures the sample error around both marks in the closed-loop model of the
default zone (PR4 taps, both builds, the acquisition sweep's phases and gain
errors at PW50/T 2.5 and 21 dB), and takes each read's error as Gaussian with
that read's mean and RMS. Over that mixture, with the positions of one read
independent, it computes for every window the search sees the chance that at
most sync_tol positions lie farther than sync_margin from the mark's expected
samples: windows in the preamble, across its end, in the gap, across either end
of a mark and over random data. It picks SM1, then SM2, of 16 bits for each
margin and picks the margin. For that margin it then picks SM2 again from the
windows that the windowed search looks at, at every gap_len, and picks
sync_window. It writes the choice with its tables to sync_defaults.py beside
this script. --check compares that file with a fresh run instead.
"""

import argparse
import copy
import math
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, eq_model, sync_reads, top_vectors  # noqa: E402

OUTPUT = pathlib.Path(__file__).resolve().parent / "sync_defaults.py"
SM_LEN = 16
SYNC_TOL = 2
GAINS = (8, 0, -8)
MARGINS = range(8, 16)
# Marks and margin of the error measurement; the error hardly depends on them
MEASURE_MARKS = (0xA5C3, 0x3C5A)
MEASURE_MARGIN = 12
MEASURE_SEED = 47000
# Samples before SM1 that the error of a read is taken over, through the end of SM2
MEASURE_LEAD = 32
# Candidates kept from the fast ranking for the exact evaluation
SHORTLIST = 32
# Preamble windows searched after the earliest lock (small build, 96 bits of 200)
PREAMBLE_WINDOWS = 104
# Limit on the chance of missing a mark at its place
MISS_LIMIT = 2e-3
# SM1 and margin kept from the search over every shift before the windows, which leave them
# alone. A run of that search picks among marks whose figures lie close together, so the
# kept pair is not taken again from each run.
KEPT_SM1 = 0xD273
KEPT_MARGIN = 12
# SM2 of the last choice from the windows, kept unless a mark of the shortlist beats it, for
# the same reason
KEPT_SM2 = 0x5A66
DATA_BITS = 36864
DISTANCES = 129

# Windowed search: gap lengths of the zone table and the sync_window values tabulated
GAP_LENS = range(32, 1025, 8)
WINDOWS = (4, 6, 8, 10, 12, 14, 16, 20)
# Lanes of the large build: the gate synchronizer's one-clock spread in bits
SPREAD = 8
# Gate placement error, in bits either side of the preamble's first bit, that the default
# window covers in the large build together with the spread
PLACEMENT = 4
# Marks kept from the ranking on the default gap for the ranking on every gap_len
PREFILTER = 4096


# Sample error around the marks

def measure_one(job):
    build, index = job
    cfg = sync_reads.BUILDS[build]
    phase, gain_db = sync_reads.sweep_points()[index % 32]
    zone = sync_reads.read_zone(cfg, None, MEASURE_MARGIN)
    glb = dict(top_vectors.default_glb(), sm1=MEASURE_MARKS[0], sm2=MEASURE_MARKS[1],
               sm_len=SM_LEN)
    read = sync_reads.SyncRead(cfg, zone, glb, MEASURE_SEED + index, phase, gain_db).run()
    span = np.arange(read.sm1_end - SM_LEN + 1 - MEASURE_LEAD, read.sm2_end + 1)
    errors = read.samples[span + read.shift] - read.levels[span]
    return build, float(errors.mean()), float(errors.std())


def measure(reads, jobs):
    """Mean and RMS of the sample error of every read, both builds."""
    work = [(build, index) for build in ("large", "small") for index in range(reads)]
    found = []
    with multiprocessing.Pool(jobs) as pool:
        for done, result in enumerate(pool.imap(measure_one, work), 1):
            found.append(result)
            if done % 32 == 0:
                print(f"mark_false_match: {done} of {len(work)} reads measured", flush=True)
    return found


def error_tables(components, margin):
    """Per read: the chance that a position is an error, by its level's distance d."""
    d = np.arange(DISTANCES)[None, :]
    mean = np.array([c[1] for c in components])[:, None]
    rms = np.maximum(np.array([c[2] for c in components]), 0.5)[:, None]
    # The sample is an integer: no error while |d + e| <= margin
    upper = (margin + 0.5 - d - mean) / rms
    lower = (-margin - 0.5 - d - mean) / rms
    erf = np.vectorize(math.erf)
    inside = 0.5 * (erf(upper / math.sqrt(2)) - erf(lower / math.sqrt(2)))
    return 1.0 - inside


# Levels and windows

def levels(bits, g):
    """Target level of every bit from the bit and the two before it (the first two are 0)."""
    out = np.zeros(bits.shape, dtype=np.int64)
    total = (np.where(bits[..., 2:] == 1, g[0], -g[0])
             + np.where(bits[..., 1:-1] == 1, g[1], -g[1])
             + np.where(bits[..., :-2] == 1, g[2], -g[2]))
    out[..., 2:] = ((total & 0x7F) ^ 0x40) - 0x40
    return out


def mark_bit_array(marks, n):
    """Bits of each mark as sent, bit n-1 first."""
    marks = np.asarray(marks, dtype=np.int64)
    return ((marks[:, None] >> np.arange(n - 1, -1, -1)[None, :]) & 1).astype(np.int8)


def expected(mark_bits, before, g):
    """Expected levels of each mark, as sent, from its bits and the two known bits before it."""
    lead = np.broadcast_to(np.asarray(before, dtype=np.int8), (mark_bits.shape[0], 2))
    return levels(np.concatenate([lead, mark_bits], axis=1), g)[:, 2:]


def hit_probability(distance, table, tol):
    """P(at most tol errors) of windows with known levels, one row a window, one table."""
    p = table[np.minimum(np.abs(distance), DISTANCES - 1)]
    dist = np.zeros((p.shape[0], tol + 2))
    dist[:, 0] = 1.0
    for k in range(p.shape[1]):
        moved = dist * p[:, k:k + 1]
        dist = dist * (1.0 - p[:, k:k + 1])
        dist[:, 1:] += moved[:, :-1]
        dist[:, -1] += moved[:, -1]
    return dist[:, :tol + 1].sum(axis=1)


def window_probability(exp, context, tables, tol):
    """P(at most tol errors) of one window over the mixture, random bits (-1) averaged.

    context holds the n + 2 bits that the window's levels use, oldest first.
    """
    components = tables.shape[0]
    states = {}
    for b0 in ((0, 1) if context[0] < 0 else (int(context[0]),)):
        for b1 in ((0, 1) if context[1] < 0 else (int(context[1]),)):
            dist = np.zeros((components, tol + 2))
            dist[:, 0] = (0.5 if context[0] < 0 else 1.0) * (0.5 if context[1] < 0 else 1.0)
            states[(b0, b1)] = dist
    for k in range(exp.size):
        bit = int(context[k + 2])
        choices = (0, 1) if bit < 0 else (bit,)
        nxt = {}
        for (b0, b1), dist in states.items():
            for b2 in choices:
                level = eq_model.target_level(*GAINS, (b0, b1, b2))
                p = tables[:, min(abs(level - int(exp[k])), DISTANCES - 1)][:, None]
                share = dist * (0.5 if bit < 0 else 1.0)
                new = share * (1.0 - p)
                new[:, 1:] += share[:, :-1] * p[:, :]
                new[:, -1] += share[:, -1] * p[:, 0]
                nxt[(b1, b2)] = nxt[(b1, b2)] + new if (b1, b2) in nxt else new
        states = nxt
    total = sum(dist[:, :tol + 1].sum(axis=1) for dist in states.values())
    return float(np.mean(total))


class Layout:
    """Bits around the marks: preamble, SM1, gap, SM2 and data (random bits are -1)."""

    def __init__(self, zone, n):
        self.n = n
        self.preamble = code.tone(zone["preamble_len"]).astype(np.int8)
        self.gap = code.prbs7(zone["gap_len"]).astype(np.int8)
        self.sm1 = np.full(n, -1, dtype=np.int8)
        self.sm2 = np.full(n, -1, dtype=np.int8)

    def stream(self, data_bits):
        return np.concatenate([self.preamble, self.sm1, self.gap, self.sm2,
                               np.full(data_bits, -1, np.int8)])

    def end(self, which):
        """Stream index of the mark's last bit."""
        sm1_end = self.preamble.size + self.n - 1
        return sm1_end if which == 1 else sm1_end + self.gap.size + self.n

    def before(self, which):
        return (0, 0) if which == 1 else tuple(int(b) for b in self.gap[-2:])

    def weight(self, which, shift):
        """Windows a shift stands for: a whole-preamble window for its quarter of them."""
        return PREAMBLE_WINDOWS / 4 if self.end(which) + shift < self.preamble.size else 1

    def region(self, which, shift):
        """What a window covers."""
        end = self.end(which) + shift
        start = end - self.n + 1
        spans = [("preamble", 0, self.preamble.size - 1),
                 ("SM1", self.preamble.size, self.end(1)),
                 ("gap", self.end(1) + 1, self.end(1) + self.gap.size),
                 ("SM2", self.end(2) - self.n + 1, self.end(2)),
                 ("data", self.end(2) + 1, 1 << 30)]
        return "+".join(name for name, lo, hi in spans if start <= hi and end >= lo)


def shifts(layout, which, data_bits):
    """Shifts of the windows the search sees, from the preamble's last four on."""
    first = layout.preamble.size - 4
    last = layout.end(2) + data_bits
    return [e - layout.end(which) for e in range(first, last + 1)]


def evaluate(layout, which, mark, tables, tol, data_bits):
    """Hit probability of one mark at every shift, and the figures drawn from it."""
    n = layout.n
    bits = mark_bit_array([mark], n)[0]
    exp = expected(bits[None, :], layout.before(which), GAINS)[0]
    placed = copy.copy(layout)
    if which == 1:
        placed.sm1 = bits
    else:
        placed.sm2 = bits
    stream = placed.stream(data_bits + n + 4)
    rows = []
    for shift in shifts(placed, which, data_bits):
        e = placed.end(which) + shift
        rows.append((shift, window_probability(exp, stream[e - n - 1:e + 1], tables, tol)))
    table = dict(rows)
    miss = 1.0 - table[0]
    others = [(s, p) for s, p in rows if s != 0]
    reach = placed.end(2) - placed.end(which) + 2 * n
    # SM2's windows that end by SM1's place are searched while SM1 can still be found
    ahead = placed.end(1) + 2 - placed.end(which)
    early = [(s, p * placed.weight(which, s)) for s, p in others if s < -2]
    return {"mark": mark, "exp": exp, "rows": rows, "miss": miss,
            "worst": max(others, key=lambda row: row[1]),
            "ahead": sum(p for s, p in early if s <= ahead),
            "early": sum(p for s, p in early if s > ahead),
            "late": sum(p for s, p in others if 2 < s <= reach)}


def rank(layout, which, table, tol):
    """Every mark on the windows of known bits with the pooled table, best first.

    Key: the largest hit probability at a shift other than zero, then the miss at zero,
    then the expected hits over all shifts.
    """
    n = layout.n
    marks = np.arange(1 << n)
    bits = mark_bit_array(marks, n)
    exp = expected(bits, layout.before(which), GAINS)
    count = marks.size
    parts = [np.broadcast_to(layout.preamble, (count, layout.preamble.size))]
    if which == 1:
        parts += [bits, np.broadcast_to(layout.gap, (count, layout.gap.size))]
    else:
        parts += [np.broadcast_to(layout.sm1, (count, n)),
                  np.broadcast_to(layout.gap, (count, layout.gap.size)), bits]
    stream = np.concatenate(parts, axis=1)
    true = levels(stream, GAINS)
    end = layout.end(which)
    worst = np.zeros(count)
    total = np.zeros(count)
    miss = 1.0 - hit_probability(true[:, end - n + 1:end + 1] - exp, table, tol)
    for e in range(layout.preamble.size - 4, stream.shape[1]):
        if e != end:
            p = hit_probability(true[:, e - n + 1:e + 1] - exp, table, tol)
            worst = np.maximum(worst, p)
            total += p * layout.weight(which, e - end)
    order = np.lexsort((total, miss, worst))
    return [int(m) for m in order]


def read_fails(sm1, sm2):
    """Chance that a read is framed more than two bits off or not at all.

    A window of either mark that ends before SM1's place is taken first. SM1's
    later windows, and SM2's windows between the marks, count only after SM1
    is missed at its place.
    """
    first = sm1["ahead"] + sm1["early"] + sm2["ahead"]
    return first + sm1["miss"] * (sm1["late"] + sm2["early"] + sm2["miss"])


def design(components, zone, margin, tol, data_bits):
    """Best SM1 and SM2 for one margin."""
    tables = error_tables(components, margin)
    pooled = tables.mean(axis=0)
    layout = Layout(zone, SM_LEN)

    # SM1 first, with SM2 still random, by the reads it fails alone
    candidates = rank(layout, 1, pooled, tol)[:SHORTLIST]
    sm1 = min((evaluate(layout, 1, m, tables, tol, data_bits) for m in candidates),
              key=lambda r: (r["ahead"] + r["miss"] * r["late"], r["worst"][1]))
    layout.sm1 = mark_bit_array([sm1["mark"]], SM_LEN)[0]

    # SM2 with SM1 in place, judged with SM1's late windows over it
    best = None
    for mark in rank(layout, 2, pooled, tol)[:SHORTLIST]:
        sm2 = evaluate(layout, 2, mark, tables, tol, data_bits)
        placed = copy.copy(layout)
        placed.sm2 = mark_bit_array([mark], SM_LEN)[0]
        again = evaluate(placed, 1, sm1["mark"], tables, tol, data_bits)
        key = (read_fails(again, sm2), sm2["worst"][1])
        if best is None or key < best[0]:
            best = (key, again, sm2)
    _, sm1, sm2 = best
    random = max(window_probability(r["exp"], np.full(SM_LEN + 2, -1, np.int8), tables, tol)
                 for r in (sm1, sm2))
    return {"margin": margin, "sm1": sm1, "sm2": sm2, "fail": read_fails(sm1, sm2),
            "random": random}


# Windowed search

def gap_layout(zone, gap_len, sm1, sm2):
    layout = Layout(dict(zone, gap_len=gap_len), SM_LEN)
    layout.sm1 = mark_bit_array([sm1], SM_LEN)[0]
    layout.sm2 = mark_bit_array([sm2], SM_LEN)[0]
    return layout


def window_rows(layout, which, mark, tables, tol, reach, cache):
    """Hit probability of one mark at every shift within reach of its place, as a dict."""
    n = layout.n
    exp = expected(mark_bit_array([mark], n), layout.before(which), GAINS)[0]
    stream = layout.stream(reach + n + 4)
    rows = {}
    for shift in range(-reach, reach + 1):
        e = layout.end(which) + shift
        context = stream[e - n - 1:e + 1]
        key = (exp.tobytes(), context.tobytes())
        if key not in cache:
            cache[key] = window_probability(exp, context, tables, tol)
        rows[shift] = cache[key]
    return rows


def rank_sm2_windowed(zone, sm1, candidates, table, tol, reach):
    """Candidates for SM2 by their worst gap_len: expected hits of the known windows before
    SM2's place, best first."""
    n = SM_LEN
    marks = np.asarray(candidates)
    bits = mark_bit_array(marks, n)
    count = marks.size
    worst = np.zeros(count)
    for gap_len in GAP_LENS:
        layout = gap_layout(zone, gap_len, sm1, 0)
        lead = np.concatenate([layout.sm1, layout.gap])[-(reach + 2):]
        stream = np.concatenate([np.broadcast_to(lead, (count, lead.size)), bits], axis=1)
        true = levels(stream, GAINS)
        exp = expected(bits, layout.before(2), GAINS)
        end = stream.shape[1] - 1
        total = np.zeros(count)
        for shift in range(-reach, 0):
            e = end + shift
            total += hit_probability(true[:, e - n + 1:e + 1] - exp, table, tol)
        worst = np.maximum(worst, total)
    order = np.argsort(worst, kind="stable")
    return [int(marks[k]) for k in order]


def sm2_alone(rows2, lo, hi):
    """Chance that SM2's window alone frames a read wrongly, and of a miss at its place."""
    miss = 1.0 - rows2[0]
    early = sum(p for s, p in rows2.items() if lo <= s < 0)
    late = sum(p for s, p in rows2.items() if 0 < s <= hi)
    return early + miss * late, miss


def read_window_figures(rows1, rows2, gap_len, window, offset):
    """Figures of one read with its windows placed offset bits from the marks' places.

    Every window position other than a mark's place counts as a wrong framing, also
    those within two bits that the best window or SM2's window after SM1 may correct.
    """
    lo1, hi1 = offset - window, offset + window
    # SM2's window opens after SM1's has closed
    lo2 = max(offset - window, hi1 + 1 - gap_len - SM_LEN)
    hi2 = offset + window
    miss1 = 1.0 - rows1[0]
    early1 = sum(p for s, p in rows1.items() if lo1 <= s < 0)
    late1 = sum(p for s, p in rows1.items() if 0 < s <= hi1)
    alone, miss2 = sm2_alone(rows2, lo2, hi2)
    after_sm1 = sum(rows2[s] for s in (-2, -1, 1, 2))
    wrong = early1 + miss1 * late1 + miss1 * alone + (1.0 - miss1) * after_sm1
    return {"wrong": wrong, "both": miss1 * miss2, "alone": alone, "miss1": miss1,
            "miss2": miss2, "early1": early1, "late1": late1, "after_sm1": after_sm1}


def windowed(zone, sm1, sm2, tables, tol, reach):
    """Rows of both marks at every gap_len, by gap_len."""
    cache = {}
    out = {}
    for gap_len in GAP_LENS:
        layout = gap_layout(zone, gap_len, sm1, sm2)
        out[gap_len] = (window_rows(layout, 1, sm1, tables, tol, reach, cache),
                        window_rows(layout, 2, sm2, tables, tol, reach, cache))
    return out


def worst_read(rows, window):
    """Worst read over gap_len and every offset that the window accepts."""
    worst = None
    for gap_len, (rows1, rows2) in rows.items():
        for offset in range(-window, window + 1):
            f = read_window_figures(rows1, rows2, gap_len, window, offset)
            if worst is None or f["wrong"] > worst[0]["wrong"]:
                worst = (f, gap_len, offset)
    return worst


def choose_sm2(zone, chosen, components, tol, window):
    """SM2 again, from the windows that its search looks at, at every gap_len."""
    tables = error_tables(components, chosen["margin"])
    pooled = tables.mean(axis=0)
    layout = Layout(zone, SM_LEN)
    layout.sm1 = mark_bit_array([chosen["sm1"]["mark"]], SM_LEN)[0]

    # Narrow the marks by the windows of the default gap, then by every gap_len
    sm1 = chosen["sm1"]["mark"]
    candidates = rank(layout, 2, pooled, tol)[:PREFILTER]
    candidates = rank_sm2_windowed(zone, sm1, candidates, pooled, tol, 2 * window)
    best = None
    shortlist = [KEPT_SM2] + [m for m in candidates[:SHORTLIST] if m != KEPT_SM2]
    for number, mark in enumerate(shortlist, 1):
        rows = windowed(zone, sm1, mark, tables, tol, 2 * window)
        figure = worst_read(rows, window)[0]["wrong"]
        if best is None or figure < best[0]:
            best = (figure, mark)
        if number % 8 == 0:
            print(f"mark_false_match: {number} of {SHORTLIST} SM2 candidates evaluated on "
                  f"every gap_len", flush=True)
    return best[1]


def window_table(rows):
    """Per sync_window: the worst read, and SM2's search alone with its window centred."""
    table = []
    for window in WINDOWS:
        figures, gap_len, offset = worst_read(rows, window)
        alone = max((sm2_alone(r2, -window, window)[0], g) for g, (_, r2) in rows.items())
        table.append({"window": window, "figures": figures, "gap_len": gap_len,
                      "offset": offset, "alone": alone})
    return table


def render(components, designs, chosen, sm2, window, rows, table, reads):
    default = table[WINDOWS.index(window)]
    lines = [
        "# Generated by dv/model/mark_false_match.py; do not edit.",
        "# Default sync marks, sync_margin and sync_window for the default zone target",
        "# (8, 0, -8), with the chance that the search takes a window at each shift from a",
        "# mark's place.",
        "",
        f"SM1 = {chosen['sm1']['mark']:#06x}",
        f"SM2 = {sm2:#06x}",
        f"SM_LEN = {SM_LEN}",
        f"SYNC_MARGIN = {chosen['margin']}",
        f"SYNC_TOL = {SYNC_TOL}",
        f"SYNC_WINDOW = {window}",
        "",
        f"# Sample error from {MEASURE_LEAD} samples before SM1 to the end of SM2 in the "
        f"closed-loop model,",
        f"# default zone, {reads} reads of each build at the acquisition sweep's points:",
    ]
    for build in ("large", "small"):
        rms = np.array([c[2] for c in components if c[0] == build])
        lines.append(f"#   {build}: rms of a read {rms.min():.2f} to {rms.max():.2f}, "
                     f"median {np.median(rms):.2f}")
    lines += [
        "#",
        "# Marks and margin over every shift, as if the whole sector were searched.",
        f"# Per margin at sync_tol {SYNC_TOL}: the best marks, the chance of a miss at the place,",
        "# the worst other shift, the expected hits more than two bits off (of either mark",
        "# before SM1's place, whole-preamble windows counted as searched, of SM1 after its",
        "# place and of SM2 between the marks), a window of random data, and the chance that a",
        "# read is framed more than two bits off or not at all, with a 64-bit gap.",
        "#",
        "# margin  SM1     SM2     miss SM1  miss SM2  worst SM1         worst SM2         "
        "before SM1  late SM1  SM2 between  random    read fails",
    ]
    for d in designs:
        s1, s2 = d["sm1"], d["sm2"]
        lines.append(
            f"# {d['margin']:6d}  {s1['mark']:#06x}  {s2['mark']:#06x}  {s1['miss']:.2e}  "
            f"{s2['miss']:.2e}  {s1['worst'][1]:.2e} at {s1['worst'][0]:+4d}  "
            f"{s2['worst'][1]:.2e} at {s2['worst'][0]:+4d}  "
            f"{s1['ahead'] + s1['early'] + s2['ahead']:.2e}    {s1['late']:.2e}  "
            f"{s2['early']:.2e}     {d['random']:.2e}  {d['fail']:.2e}")
    lines += [
        "#",
        f"# Of the margins that keep the miss of both marks under {MISS_LIMIT:g}, margin "
        f"{chosen['best']['margin']} with SM1",
        f"# {chosen['best']['sm1']['mark']:#06x} fails fewest reads in this run. The defaults keep "
        f"margin {chosen['margin']} and SM1",
        f"# {chosen['sm1']['mark']:#06x}, which this search chose before the windows. SM2 is chosen "
        f"again from the windows",
        f"# that the windowed search looks at, at every gap_len from {GAP_LENS[0]} to "
        f"{GAP_LENS[-1]} in steps",
        f"# of {GAP_LENS.step}: of the last choice and the {SHORTLIST} best of the {PREFILTER} best "
        f"marks on the",
        "# default gap, the one whose worst read frames wrongly least often at the default",
        "# sync_window, the last choice on a tie.",
        "#",
        "# Windowed search. A read's windows lie offset bits from the marks' places (the place",
        "# minus the window's centre, from -sync_window to +sync_window). Wrong framing counts",
        "# every hit off a mark's place in SM1's window, in SM2's window after a miss of SM1 at",
        "# its place, and in SM2's five positions after SM1, also a hit within two bits that",
        "# the best window or SM2's five positions might correct. SM2 alone is a read framed",
        "# by SM2's window alone, centred on SM2 (a preamble too short for SM1).",
        "#",
        "# window  wrong framing a read  worst gap_len  offset  both missed  SM2 alone  "
        "worst gap_len",
    ]
    for row in table:
        f = row["figures"]
        lines.append(f"# {row['window']:6d}  {f['wrong']:.2e}              {row['gap_len']:13d}  "
                     f"{row['offset']:+6d}  {f['both']:.2e}     {row['alone'][0]:.2e}   "
                     f"{row['alone'][1]:13d}")
    lines += [
        "#",
        f"# sync_window {window} is the smallest that covers the large build's one-clock spread "
        f"({SPREAD} bits)",
        f"# and a gate placed up to {PLACEMENT} bits either side of the preamble's first bit. "
        f"Miss at the place:",
        f"# SM1 {default['figures']['miss1']:.2e}, SM2 up to "
        f"{max(1.0 - r2[0] for _, r2 in rows.values()):.2e} (worst gap_len).",
        "#",
        f"# Per gap_len at sync_window {window}: miss of SM2 at its place, SM2's window alone "
        f"centred,",
        "# and the worst read over the offsets.",
        "#",
        "# gap_len  miss SM2  SM2 alone  wrong framing a read",
    ]
    for gap_len, (rows1, rows2) in rows.items():
        alone, miss2 = sm2_alone(rows2, -window, window)
        wrong = max(read_window_figures(rows1, rows2, gap_len, window, offset)["wrong"]
                    for offset in range(-window, window + 1))
        lines.append(f"# {gap_len:7d}  {miss2:.2e}  {alone:.2e}   {wrong:.2e}")
    worst_gap = default["gap_len"]
    rows1, rows2 = rows[GAP_LENS[4]][0], rows[worst_gap][1]
    reach = max(rows1)
    lines += [
        "#",
        f"# Hit probability at every shift within {reach} bits of the place, SM1 with a "
        f"{GAP_LENS[4]}-bit gap",
        f"# and SM2 with the worst gap_len at the default window ({worst_gap} bits):",
        "#",
        "#  shift  SM1 P(hit)  SM2 P(hit)",
    ]
    for shift in range(-reach, reach + 1):
        lines.append(f"# {shift:+6d}  {rows1[shift]:.3e}   {rows2[shift]:.3e}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reads", type=int, default=128, help="reads of each build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()
    zone = top_vectors.default_zone(8)
    print(f"mark_false_match: measuring the sample error around the marks, {args.reads} reads "
          f"of each build", flush=True)
    components = measure(args.reads, args.jobs)
    data_bits = SM_LEN + 4
    designs = []
    for margin in MARGINS:
        d = design(components, zone, margin, SYNC_TOL, data_bits)
        designs.append(d)
        print(f"mark_false_match: margin {margin}: SM1 {d['sm1']['mark']:#06x} SM2 "
              f"{d['sm2']['mark']:#06x}, miss {d['sm1']['miss']:.2e} and {d['sm2']['miss']:.2e}, "
              f"worst {d['sm1']['worst'][1]:.2e} and {d['sm2']['worst'][1]:.2e}, read fails "
              f"{d['fail']:.2e}", flush=True)
    usable = [d for d in designs if max(d["sm1"]["miss"], d["sm2"]["miss"]) < MISS_LIMIT]
    if not usable:
        print(f"mark_false_match: no margin keeps the miss under {MISS_LIMIT:g}")
        return 1
    best = min(usable, key=lambda d: d["fail"])
    print(f"mark_false_match: over every shift margin {best['margin']} with SM1 "
          f"{best['sm1']['mark']:#06x} fails fewest reads; keeping margin {KEPT_MARGIN} and SM1 "
          f"{KEPT_SM1:#06x}", flush=True)
    chosen = {"margin": KEPT_MARGIN, "sm1": {"mark": KEPT_SM1}, "best": best}

    # Window and SM2 from the windows that the search looks at
    window = SPREAD + PLACEMENT
    print(f"mark_false_match: margin {chosen['margin']}, SM1 {chosen['sm1']['mark']:#06x}; "
          f"choosing SM2 for sync_window {window} at every gap_len", flush=True)
    sm2 = choose_sm2(zone, chosen, components, SYNC_TOL, window)
    tables = error_tables(components, chosen["margin"])
    rows = windowed(zone, chosen["sm1"]["mark"], sm2, tables, SYNC_TOL, 2 * max(WINDOWS))
    table = window_table(rows)
    for row in table:
        print(f"mark_false_match: sync_window {row['window']}: wrong framing "
              f"{row['figures']['wrong']:.2e} a read at gap_len {row['gap_len']}, both missed "
              f"{row['figures']['both']:.2e}, SM2 alone {row['alone'][0]:.2e}", flush=True)
    text = render(components, designs, chosen, sm2, window, rows, table, args.reads)
    if args.check:
        same = OUTPUT.exists() and OUTPUT.read_text() == text
        print(f"mark_false_match: {OUTPUT.name} {'matches' if same else 'differs from'} this run")
        return 0 if same else 1
    OUTPUT.write_text(text)
    print(f"mark_false_match: chose SM1 {chosen['sm1']['mark']:#06x}, SM2 {sm2:#06x}, "
          f"sync_margin {chosen['margin']}, sync_window {window}; wrote {OUTPUT.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
