#!/usr/bin/env python3
"""Default SAM, tolerance, window and weak threshold of the servo demodulator."""

import argparse
import itertools
import multiprocessing
import os
import pathlib
import sys
import time

# Keep each worker to one thread, because the pool already fills the cores it is given
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402
from scipy.special import ndtr  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import srv_model  # noqa: E402
import srv_wedge  # noqa: E402

OUTPUT = pathlib.Path(__file__).resolve().parent / "srv_defaults.py"
BUILDS = (("large", 8), ("small", 4))
RATES = (("4", 4.0, 0x4000), ("16/3", 16.0 / 3.0, 0x3000), ("8", 8.0, 0x2000),
         ("16", 16.0, 0x1000))
SNR_DB = 21.0
PEAK = 40.0
# Gate placement error either side of the preamble's first bit that the default window
# covers, and one clock of the synchronizer at 4 samples per servo bit in the large build
PLACEMENT = 6
SPREAD = 2
WINDOW = PLACEMENT + SPREAD
# Sample phases of the first sample, in servo bits before the preamble's first bit
STARTS = (-0.05, -0.3, -0.55, -0.8)
# srv_phase_ofs errors in servo bits: 0, the other alignment either way, half a period
PHASE_ERRORS = (0, 1, -1, 2)
TRACKS = 4
RANK_TRACKS = 2
# Damages of the SAM tried per geometry while ranking and on the shortlist (every choice
# of symbols when there are no more)
RANK_DAMAGES = 2
DAMAGES = 32
WEAK_GRID = tuple(range(0, 2049, 64))
MISS_LIMIT = 1e-6
WRONG_LIMIT = 1e-9
# A SAM damaged at one symbol by a media defect must still be found
MIN_TOL = 1
SHORTLIST = 24
SEED = 8800
# Servo bits of the fields after the SAM that the candidates can reach
TRACK_SYMBOLS = 24
# Bits either side of a symbol whose readback reaches its samples
REACH = 6


def noise_rms():
    """RMS of the sample noise at SNR_DB with the rounding of the samples."""
    sigma = PEAK * 10.0 ** (-SNR_DB / 20.0)
    return float(np.sqrt(sigma * sigma + 1.0 / 12.0))


def base_format(sam_len, window):
    return dict(srv_model.DEFAULT_FMT, sam_len=sam_len, sam_window=window, sam=0, weak=0,
                track_bits=16, wedge_bits=8)


# Geometry of the symbol path for one placement of the gate

class Geometry:
    """Symbol sums of the search region as a linear function of the written bits.

    The positions, phase and amplitude come from the model on a noiseless wedge. Bit n of
    the written wedge (n = 0 the preamble's first bit) adds m_n A[:, n] to the sums, with
    m_n = +1 or -1. k0 places the SAM 4 k0 servo bits after its expected place.
    """

    def __init__(self, lanes, spb, step, start, phase_error, k0, sam_len, window):
        fmt = base_format(sam_len, window)
        fmt["phase_ofs"] = (phase_error << 14) & 0xFFFF
        place = fmt["pre_len"]
        self.pre_bits = place + 4 * k0
        bits = srv_wedge.wedge_bits_total(fmt, self.pre_bits) + 8
        clocks = int(np.ceil((bits - start) * spb / lanes))
        x, _ = srv_wedge.samples(fmt, spb, clocks * lanes, start=start, peak=PEAK,
                                 pre_bits=self.pre_bits)
        wedge = srv_model.Wedge(fmt, step, lanes, x.reshape(clocks, lanes),
                                np.ones(clocks, dtype=np.int64))
        self.amp = wedge.pre["mag"]
        self.align = wedge.align
        first = wedge.decisions["first"] + 1
        reach = (window + 2) // 4
        self.places = [(k, place + 4 * k) for k in range(-reach, reach + 1)]
        self.low = (place - 4 * reach - self.align) // 2
        self.high = (place + 4 * reach - self.align) // 2 + sam_len
        self.evaluated = {k: (b - self.align) // 2 >= first for k, b in self.places}

        # Samples of the region and their template entries
        tpl = np.array(fmt["template"], dtype=np.float64)
        r = (wedge.qpos - self.align * (1 << 16)) & srv_model.POS_MASK
        sym = r >> 17
        keep = (sym >= self.low) & (sym < self.high)
        keep[:(wedge.pre["close"] - 1) * lanes] = False
        index = np.flatnonzero(keep)
        times = start + index / spb
        weights = tpl[(r[index] >> 12) & 31]
        rows = sym[index] - self.low
        self.bit_low = int(np.floor(times.min())) - REACH
        self.bit_high = int(np.ceil(times.max())) + REACH
        n = np.arange(self.bit_low, self.bit_high)
        u = times[:, None] - n[None, :]
        pulse = PEAK * (lorentz(u) - lorentz(u - 1.0)) / 2.0
        count = self.high - self.low
        self.matrix = np.zeros((count, n.size))
        np.add.at(self.matrix, rows, weights[:, None] * pulse)
        energy = np.bincount(rows, weights=weights * weights, minlength=count)
        self.sigma = noise_rms() * np.sqrt(np.maximum(energy, 1.0))

    def written(self, sam_symbols, track_symbols):
        """m_n of the written bits over the region: preamble, SAM, track field."""
        n = np.arange(self.bit_low, self.bit_high)
        batch = sam_symbols.shape[0]
        out = np.where(((n % 4) < 2) & (n >= 0), 1.0, -1.0)
        out = np.broadcast_to(out, (batch, n.size)).copy()
        fields = np.concatenate([sam_symbols, track_symbols], axis=1)
        manchester = np.repeat(fields, 2, axis=1)
        manchester[:, 1::2] = 1 - manchester[:, 1::2]
        nrz = 2.0 * manchester - 1.0
        at = self.pre_bits - self.bit_low
        span = min(nrz.shape[1], n.size - at)
        out[:, at:at + span] = nrz[:, :span]
        return out

    def sums(self, sam_symbols, track_symbols):
        return self.written(sam_symbols, track_symbols) @ self.matrix.T


def lorentz(u):
    return 1.0 / (1.0 + (2.0 * u / srv_wedge.PW50) ** 2)


def symbols_of(patterns, length):
    shifts = np.arange(length - 1, -1, -1)
    return (patterns[:, None] >> shifts[None, :]) & 1


def hit_chances(geo, mean, pattern_symbols, thresholds, tol_max):
    """Chance that each place hits: {k: array (rows, thresholds, tol_max + 1)}.

    Row r of mean holds the symbol sums of one written wedge, compared with the pattern of
    row r of pattern_symbols, and column t of the result is tolerance t.
    """
    length = pattern_symbols.shape[1]
    rows = mean.shape[0]
    thr = np.asarray(thresholds, dtype=np.float64)[None, :, None]
    out = {}
    for k, b in geo.places:
        if not geo.evaluated[k]:
            out[k] = np.zeros((rows, thr.shape[1], tol_max + 1))
            continue
        first = (b - geo.align) // 2 - geo.low
        mu = mean[:, None, first:first + length]
        sigma = geo.sigma[None, None, first:first + length]
        one = ndtr((thr - mu) / sigma)
        zero = ndtr((mu + thr) / sigma)
        error = np.where(pattern_symbols[:, None, :] == 1, one, zero)
        # Count the errors up to tol_max + 1, the last state holding every larger count
        state = np.zeros((rows, thr.shape[1], tol_max + 2))
        state[:, :, 0] = 1.0
        for i in range(length):
            p = error[:, :, i:i + 1]
            moved = state * p
            state = state * (1.0 - p)
            state[:, :, 1:] += moved[:, :, :-1]
            state[:, :, -1] += moved[:, :, -1]
        out[k] = np.cumsum(state[:, :, :-1], axis=2)
    return out


# Every wrong place of one geometry

def place_of(geo):
    return (geo.pre_bits - geo.places[0][1]) // 4 + geo.places[0][0]


def geometry_chances(geo, phase_error, patterns, length, thresholds, tol_max, rng, damages):
    """Chances per pattern, threshold and tolerance for one geometry, over random tracks.

    wrong is a wrong place taken with the SAM written as it is, miss the SAM missed at its
    place (only without a phase error), inverted and damaged the same SAM written inverted
    and with tol + 1 symbols flipped. Every hit counts as wrong with a phase error. Later
    places count only while the SAM is missed at its own, which bounds them by the miss.
    """
    count = patterns.size
    symbols = symbols_of(patterns, length)
    amp_thr = [(geo.amp * weak) >> 16 for weak in thresholds]
    k0 = place_of(geo)
    tracks = rng.integers(0, 2, size=(TRACKS if damages > RANK_DAMAGES else RANK_TRACKS,
                                      TRACK_SYMBOLS))
    shape = (count, len(thresholds), tol_max + 1)
    result = {name: np.zeros(shape) for name in ("wrong", "miss", "inverted", "damaged")}

    def chances(written):
        """Hits of written rows (patterns repeated), averaged over the tracks."""
        repeat = written.shape[0] // count
        compare = np.tile(symbols, (repeat, 1))
        total = None
        for track in tracks:
            field = np.broadcast_to(track, (written.shape[0], TRACK_SYMBOLS))
            hits = hit_chances(geo, geo.sums(written, field), compare, amp_thr, tol_max)
            hits = {k: v.reshape(repeat, count, *v.shape[1:]).mean(axis=0)
                    for k, v in hits.items()}
            total = hits if total is None else {k: total[k] + hits[k] for k in hits}
        return {k: v / len(tracks) for k, v in total.items()}

    hits = chances(symbols)
    if phase_error:
        result["wrong"] += sum(hits.values())
    else:
        miss = 1.0 - hits[k0]
        result["miss"] += miss
        result["wrong"] += sum(hits[k] for k, _ in geo.places if k < k0)
        result["wrong"] += sum(np.minimum(hits[k], miss) for k, _ in geo.places if k > k0)
    result["inverted"] += sum(chances(1 - symbols).values())
    for tol in range(tol_max + 1):
        sets = damage_sets(rng, count, length, tol + 1, damages)
        hits = chances(np.concatenate([symbols ^ flips for flips in sets]))
        total = sum(hits[k] for k, _ in geo.places if k != k0 or phase_error)
        result["damaged"][:, :, tol] = total[:, :, tol]
    return result


def damage_sets(rng, count, length, flipped, limit):
    """Symbols flipped by a damage of flipped symbols: every choice, or limit random ones."""
    choices = list(itertools.combinations(range(length), flipped))
    if len(choices) > limit:
        picks = rng.random((limit, count, length)).argsort(axis=2)[:, :, :flipped]
        out = np.zeros((limit, count, length), dtype=np.int64)
        np.put_along_axis(out, picks, 1, axis=2)
        return list(out)
    out = []
    for choice in choices:
        flips = np.zeros((count, length), dtype=np.int64)
        flips[:, list(choice)] = 1
        out.append(flips)
    return out


def geometry_job(job):
    lanes, rate, start, phase_error, k0, length, window, patterns, thresholds, tol_max, \
        damaged, seed = job
    name, spb, step = rate
    geo = Geometry(lanes, spb, step, start, phase_error, k0, length, window)
    rng = np.random.default_rng(seed)
    chances = geometry_chances(geo, phase_error, patterns, length, thresholds, tol_max, rng,
                               damaged)
    return name, start, phase_error, k0, chances


def evaluate(pool, lanes, rates, starts, length, window, patterns, thresholds, tol_max,
             damaged):
    """Per rate: the chances averaged over sample phases, gate placements and tracks.

    Returns {rate: {case: array (patterns, thresholds, tolerances)}} with the cases at its
    place, inverted, damaged and each phase error.
    """
    reach = (window + 2) // 4
    jobs = []
    for n, (rate, start, phase_error, k0) in enumerate(itertools.product(
            rates, starts, PHASE_ERRORS, range(-reach, reach + 1))):
        jobs.append((lanes, rate, start, phase_error, k0, length, window, patterns,
                     thresholds, tol_max, damaged, SEED + n))
    table = {}
    weight = 1.0 / (len(starts) * (2 * reach + 1))
    for name, start, phase_error, k0, chances in pool.imap_unordered(geometry_job, jobs):
        cases = table.setdefault(name, {})
        if phase_error:
            keys = {f"phase {phase_error:+d}": chances["wrong"],
                    f"phase {phase_error:+d} inverted": chances["inverted"]}
        else:
            keys = {"wrong": chances["wrong"], "miss": chances["miss"],
                    "inverted": chances["inverted"], "damaged": chances["damaged"]}
        for key, value in keys.items():
            cases[key] = cases.get(key, 0.0) + weight * value
    return table


def worst(table, allowed_rates=None):
    """Largest wrong-place chance and largest miss over the rates, per pattern and setting."""
    wrong = None
    miss = None
    for name, cases in table.items():
        if allowed_rates and name not in allowed_rates:
            continue
        for key, value in cases.items():
            if key == "miss":
                miss = value if miss is None else np.maximum(miss, value)
            else:
                wrong = value if wrong is None else np.maximum(wrong, value)
    return wrong, miss


# Choice

UNKNOWN = 2


def sure_errors(patterns, length, window, tol):
    """Errors that every wrong candidate has for sure, without noise, per pattern.

    Each servo-bit pair of the written wedge reads as a symbol (1, 0 or 0, 1), a weak
    symbol (1, 1 or 0, 0) or an unknown one where a bit of the track field takes part, which
    counts as a match. The candidates are those of every gate placement in the window and
    srv_phase_ofs off by 0, 1 or 2 servo bits either way, with the SAM as written, inverted
    and damaged at tol + 1 symbols where that removes most errors. Returns the smallest
    count over every wrong candidate and the number of wrong candidates at that count.
    """
    reach = (window + 2) // 4
    symbols = symbols_of(patterns, length)
    lead = 8 * reach + 8
    span = lead + 2 * length + 8 * reach + 8
    u = np.arange(span) - lead
    tone = ((u % 4) < 2).astype(np.int8)
    smallest = np.full(patterns.size, 1 << 30)
    at_smallest = np.zeros(patterns.size, dtype=np.int64)
    for variant in ("plain", "inverted", "damaged"):
        written = 1 - symbols if variant == "inverted" else symbols
        bits = np.broadcast_to(np.where(u >= 2 * length, UNKNOWN, tone), (patterns.size, span))
        bits = bits.copy()
        manchester = np.repeat(written, 2, axis=1)
        manchester[:, 1::2] = 1 - manchester[:, 1::2]
        bits[:, lead:lead + 2 * length] = manchester
        for delta in (0, 1, -1, 2, -2):
            for k0, k in itertools.product(range(-reach, reach + 1), repeat=2):
                if delta == 0 and k == k0 and variant != "inverted":
                    continue
                begin = lead + 4 * (k - k0) - delta
                first = bits[:, begin:begin + 2 * length:2]
                second = bits[:, begin + 1:begin + 2 * length:2]
                unknown = (first == UNKNOWN) | (second == UNKNOWN)
                weak = (first == second) & ~unknown
                wrong = (first != symbols) & ~weak & ~unknown
                count = weak.sum(axis=1) + wrong.sum(axis=1)
                if variant == "damaged":
                    # tol + 1 flips remove a mismatch each where the SAM itself lies
                    inside = np.zeros(span, dtype=bool)
                    inside[lead:lead + 2 * length] = True
                    in_sam = inside[begin:begin + 2 * length:2] & inside[begin + 1:begin + 2 * length:2]
                    count = count - np.minimum(tol + 1, (wrong & in_sam[None, :]).sum(axis=1))
                lower = count < smallest
                at_smallest = np.where(lower, 1, at_smallest + (count == smallest))
                smallest = np.minimum(smallest, count)
    return smallest, at_smallest


def rule_tolerances(length, window):
    reach = (window + 2) // 4
    return [tol for tol in range(MIN_TOL, 4) if length >= 2 * reach + 2 * tol + 1]


def choose(jobs):
    window = WINDOW
    lanes = BUILDS[0][1]
    chosen = None
    best_met = None
    shortlisted = {}
    with multiprocessing.Pool(jobs) as pool:
        for length in range(8, 17):
            tolerances = rule_tolerances(length, window)
            if not tolerances:
                continue
            tol_max = max(tolerances)
            begin = time.time()

            # Rank every pattern on the errors that every wrong candidate has for sure
            patterns = np.arange(1 << length, dtype=np.int64)
            for tol in tolerances:
                smallest, at_smallest = sure_errors(patterns, length, window, tol)
                order = np.lexsort((at_smallest, -smallest))[:SHORTLIST]
                # A wrong candidate with tol errors or fewer for sure hits on a track field
                # in a few wedges of a hundred, so such a length is not evaluated further
                if smallest[order[0]] > tol:
                    shortlisted[(length, tol)] = patterns[order]
                print(f"srv_sam_choice: length {length} tolerance {tol}: at least "
                      f"{smallest[order[0]]} errors at every wrong candidate for "
                      f"{np.count_nonzero(smallest == smallest[order[0]])} patterns", flush=True)
            print(f"srv_sam_choice: length {length}: {patterns.size} patterns ranked in "
                  f"{time.time() - begin:.0f} s", flush=True)

            # Every rate, phase and case on the shortlist
            for tol in tolerances:
                if (length, tol) not in shortlisted:
                    continue
                picks = shortlisted[(length, tol)]
                table = evaluate(pool, lanes, RATES, STARTS, length, window, picks, WEAK_GRID,
                                 tol, DAMAGES)
                wrong, miss = worst(table)
                wrong, miss = wrong[:, :, tol], miss[:, :, tol]
                usable = np.where(miss <= MISS_LIMIT, wrong, np.inf)
                row, column = np.unravel_index(np.argmin(usable), usable.shape)
                found = {"sam": int(picks[row]), "sam_len": length, "sam_tol": tol,
                         "sam_window": window, "weak": WEAK_GRID[column],
                         "wrong": float(usable[row, column]), "miss": float(miss[row, column])}
                print(f"srv_sam_choice: length {length} tolerance {tol}: best SAM "
                      f"{found['sam']:#06x} srv_weak {found['weak']}, wrong place "
                      f"{found['wrong']:.2e}, miss {found['miss']:.2e}", flush=True)
                met = found["wrong"] <= WRONG_LIMIT
                if met and (best_met is None or tol > best_met["sam_tol"]):
                    best_met = found
                if chosen is None or found["wrong"] < chosen["wrong"]:
                    chosen = found
            if best_met is not None:
                return best_met
    return chosen


# Figures of the chosen values, both builds

CASES = (("miss", "SAM missed at its place"),
         ("wrong", "wrong place, SAM as written"),
         ("inverted", "wrong place, SAM written inverted"),
         ("damaged", "wrong place, SAM damaged at tol + 1 symbols"),
         ("phase +1", "wrong place, srv_phase_ofs one servo bit high"),
         ("phase -1", "wrong place, srv_phase_ofs one servo bit low"),
         ("phase +2", "wrong place, srv_phase_ofs two servo bits off"),
         ("phase +1 inverted", "wrong place, inverted SAM, srv_phase_ofs one servo bit high"),
         ("phase -1 inverted", "wrong place, inverted SAM, srv_phase_ofs one servo bit low"),
         ("phase +2 inverted", "wrong place, inverted SAM, srv_phase_ofs two servo bits off"))


def figures(jobs, chosen):
    rows = []
    patterns = np.array([chosen["sam"]], dtype=np.int64)
    with multiprocessing.Pool(jobs) as pool:
        for build, lanes in BUILDS:
            table = evaluate(pool, lanes, RATES, STARTS, chosen["sam_len"],
                             chosen["sam_window"], patterns, (chosen["weak"],),
                             chosen["sam_tol"], DAMAGES)
            for name, _, _ in RATES:
                cases = table[name]
                values = [float(cases[key][0, 0, chosen["sam_tol"]]) for key, _ in CASES]
                rows.append((build, name, values))
                print(f"srv_sam_choice: {build} at {name} samples per servo bit: "
                      + ", ".join(f"{key} {chance(v)}" for (key, _), v in zip(CASES, values)),
                      flush=True)
    return rows


def chance(value):
    return "below 1e-30" if value < 1e-30 else f"{value:.1e}"


def render(chosen, rows):
    lines = ["# Generated by make servo-defaults (dv/model/srv_sam_choice.py); do not edit.",
             "# Default SAM, tolerance, window and weak threshold of the servo demodulator,",
             "# with the chance per wedge at 21 dB of each case below.",
             "",
             "SAM_DEFAULTS = {",
             f"    \"sam\": {chosen['sam']:#06x},",
             f"    \"sam_len\": {chosen['sam_len']},",
             f"    \"sam_window\": {chosen['sam_window']},",
             f"    \"sam_tol\": {chosen['sam_tol']},",
             f"    \"weak\": {chosen['weak']},",
             "}",
             "",
             f"# The window covers a gate placed within {PLACEMENT} servo bits of the preamble's "
             "first bit",
             f"# and {SPREAD} servo bits of the synchronizer. Chances are averaged over "
             f"{len(STARTS)} sample phases,",
             f"# every place of the SAM in the window and {TRACKS} random track fields, with the "
             "symbol sums",
             "# of the bit-exact model's noiseless wedge and Gaussian noise on each sum.",
             "#"]
    lines.append("# Chance per wedge of each case, by build and samples per servo bit:")
    for n, (_, text) in enumerate(CASES):
        lines.append(f"#   {text}")
        for build, _ in BUILDS:
            lines.append(f"#     {build}: " + ", ".join(f"{chance(values[n])} at {name}"
                                                     for row_build, name, values in rows
                                                     if row_build == build))
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--check", action="store_true",
                        help="compare the committed file with a fresh run")
    args = parser.parse_args()
    begin = time.time()
    chosen = choose(args.jobs)
    print(f"srv_sam_choice: chose SAM {chosen['sam']:#06x}, length {chosen['sam_len']}, "
          f"tolerance {chosen['sam_tol']}, window {chosen['sam_window']}, srv_weak "
          f"{chosen['weak']}", flush=True)
    text = render(chosen, figures(args.jobs, chosen))
    print(f"srv_sam_choice: {time.time() - begin:.0f} s")
    if args.check:
        same = OUTPUT.read_text() == text
        print(f"srv_sam_choice: {OUTPUT.name} {'matches' if same else 'differs from'} this run")
        return 0 if same else 1
    OUTPUT.write_text(text)
    print(f"srv_sam_choice: wrote {OUTPUT.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
