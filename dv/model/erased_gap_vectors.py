#!/usr/bin/env python3
"""Vectors for reads after a DC-erased gap through dsg_top."""

import math
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (asperity_vectors, code, eq_model, fe_model, frontend,  # noqa: E402
                   rd_model, regmap, reset_vectors, top_vectors, two_reader_vectors, waveform)

SEED = 9950
PW50 = 2.5
ZONE_INDEX = top_vectors.ZONE_INDEX
SWAP_INDEX = two_reader_vectors.OTHER_INDEX
LEAD = (3, 0.25)
# The one-reader zone's secondary still plays, a little ahead of the primary
ONE_READER_LEAD = (1, 0.375)
# Bits by which the gate leads the preamble's first bit in the early-gate reads
EARLY_BITS = 5

# The ideal tone is the generator's waveform played open-loop through the front-end model
# at the codes in force before the start, in the 32 samples of the correlator window of
# the clock before the start. A comes from those samples, not from
# the waveform's peak, because the 1100 pattern at PW50/T 2.5 carries a third harmonic of
# about 2 % that the samples fold onto the tone, and a noise-free tone can sit on the
# ADC's rounding boundaries in every sample, which moves the vector of an 8-step tone by
# up to 6 %.
#
# Tolerance of the gain step against 32 log2(16 / A), in codes: M lies 2.8 % under to
# 0.8 % over 16 A (+1.3 to -0.4 codes), gstep rounds by up to 0.5 codes, and LOG by up
# to 0.5 codes (half an interval of its table and the table's own rounding)
GAIN_TOLERANCE = 2.3
# Tolerance of a reader's amplitude against min(M >> 1, 255) of the ideal tone, in codes.
# Both come from the same 32 samples, so the amplitude must be exact.
AMP_TOLERANCE = 0

# Reads of a one-reader zone: gain error of the primary and the secondary in dB, initial
# phase in codes, gate lead in bits
ONE_READS = (
    (-6.0, 0.0, 0, 0),
    (-3.0, -6.0, 21, 0),
    (0.0, 3.0, 43, 0),
    (3.0, 6.0, 64, 0),
    (4.6, -3.0, 85, 0),
    (6.0, 4.6, 107, 0),
    (3.3, 0.0, 120, EARLY_BITS),
    (-4.6, 0.0, 32, EARLY_BITS),
)

# Reads of a two-reader zone, primary 0 and then primary 1, in the same fields
TWO_READS = {
    0: ((-6.0, -3.0, 12, 0), (4.6, 6.0, 76, 0), (0.0, -6.0, 116, EARLY_BITS)),
    1: ((3.0, -4.6, 40, 0), (-3.0, 3.0, 98, 0), (6.0, 0.0, 6, EARLY_BITS)),
}


class ErasedRead:
    """One sector written after a DC-erased gap, read by one or both readers, noise-free.

    The gate rises in the clock whose lane 0 at the ADC port holds the bit that
    lies early bits before the preamble's first bit. gains_db gives each role's
    gain error, the preamble's peak at the ADC against 16 steps at the zone's
    gain_init, and the waveforms are kept in physical reader order.
    """

    def __init__(self, cfg, zone, glb, zone_index, seed, gains_db, phase, early=0, lead=None,
                 lead_clocks=48):
        self.cfg, self.zone, self.glb, self.zone_index = cfg, zone, glb, zone_index
        self.gains_db, self.phase, self.early = gains_db, phase, early
        lanes = cfg["lanes"]
        rng = np.random.default_rng(seed)
        self.host_words = code.random_host_words(rng)
        sector = code.sector_bits(self.host_words, zone, glb).astype(np.uint8)
        self.start_bit = 16
        self.erased_bits = self.start_bit + lanes * lead_clocks + early
        tail = rng.integers(0, 2, top_vectors.TAIL_CLOCKS * lanes)
        bits = np.concatenate([np.zeros(self.erased_bits, dtype=np.uint8), sector, tail])
        self.preamble_at = self.erased_bits
        self.sector_bits = sector.size
        gain = zone["gain_init"]
        if lead is None:
            self.wave = waveform.make(bits, PW50, gain_ref=gain, gain_error_db=gains_db[0],
                                      erased=self.erased_bits)
            self.roles = [self.wave]
        else:
            primary, secondary = waveform.make_two_reader(
                bits, PW50, neighbour=(0.0, 0.0), lead=lead, gain_ref=(gain, gain),
                gain_error_db=gains_db, erased=self.erased_bits)
            self.roles = [primary, secondary]
            self.wave = list(waveform.by_reader(primary, secondary, zone.get("primary", 0)))
        self.phase_offset = 128 * self.start_bit + phase
        self.preamble_offset = lead_clocks + 1
        self.gate_offset = (self.preamble_offset + (early + sector.size + lanes - 1) // lanes
                            + top_vectors.GATE_HOLD)
        self.play_clocks = (bits.size - self.start_bit) // lanes


def adc_words(wave, read, codes, count):
    """The first count words of the play at the ADC, at the codes held before the start.

    Word k of the play reaches the ADC port in clock play_clock + 1 + k, and word
    preamble_offset - 1 in the gate's clock.
    """
    front_end = fe_model.FrontEnd(wave, read.cfg["lanes"], read.phase_offset)
    return [front_end.step(*codes) for _ in range(count)]


def ideal_vector(wave, read, codes, start):
    """I and Q of the ideal tone at the ADC, A, and the first sample of the window.

    codes are the phase, gain and pole codes that the reader's front end holds from
    the play's first clock to the start in clock start.
    """
    lanes = read.cfg["lanes"]
    window = 32 // lanes
    first_clock = start - window - 4 - read.play_clock - 1
    words = adc_words(wave, read, codes, first_clock + window)
    x = np.array([v for word in words[first_clock:] for v in word])
    in_phase = int(np.sum(x[0::4]) - np.sum(x[2::4]))
    quadrature = int(np.sum(x[3::4]) - np.sum(x[1::4]))
    return in_phase, quadrature, math.hypot(in_phase, quadrature) / 16, first_clock * lanes


def magnitude(in_phase, quadrature):
    """M of the acquisition chapter, section Gain step."""
    a, b = abs(in_phase), abs(quadrature)
    mx, mn = max(a, b), min(a, b)
    return max(mx, mx - (mx >> 3) + (mn >> 1))


def expected_start(read, wave, codes):
    """The start clock counted from the gate's clock, whether the edge test moved it, and
    the edge sum G and the window's magnitude S that decide it.

    The start follows the clock whose correlator window begins with the first clock
    that is preamble in every lane, or comes one clock later when the four samples
    before that window fail 64 G >= 3 S.
    """
    lanes = read.cfg["lanes"]
    window = 32 // lanes
    whole = -(-read.early // lanes)
    first = read.preamble_offset - 1 + whole
    words = adc_words(wave, read, codes, first + window)
    edge = sum(abs(v) for v in words[first - 1][-4:])
    total = sum(abs(v) for word in words[first:] for v in word)
    later = int(64 * edge < 3 * total)
    return whole + window + 4 + later, later, edge, total


def read_start(plan, read):
    """The start record of a read, None when it never started."""
    span = plan.records[read.play_clock:read.gate_fall]
    return next((r for r in span if r["ctl"].start), None)


def check_read(plan, read, index, outcome, tag, two=False):
    """Check one read against the ideal tone and its record; returns the failures."""
    build = "large" if plan.cfg["lanes"] == 8 else "small"
    name = f"{tag} {build} read {index}"
    problems = []
    start = read_start(plan, read)
    if start is None:
        problems.append("no start")
        return [f"{name}: {p}" for p in problems]
    s = start["clock"]
    offset = s - read.play_clock - read.preamble_offset
    played = plan.records[read.play_clock:s + 2]
    if len({(r["fe_phase"], str(r.get("fe_gain_rd", r["fe_gain"]))) for r in played}) != 1:
        problems.append("the front end's codes moved before the start")

    # Codes that each reader's front end holds up to the start
    primary = rd_model.primary(read.zone, plan.cfg) if two else 0
    roles = [(0, primary)]
    if two:
        roles.append((1, 1 - primary))
    first_rec = plan.records[read.play_clock]
    codes = {}
    for role, reader in roles:
        if two:
            codes[role] = (first_rec["fe_phase"], first_rec["fe_gain_rd"][reader],
                           first_rec["fe_pole_rd"][reader])
        else:
            codes[role] = (first_rec["fe_phase"], first_rec["fe_gain"], first_rec["fe_pole"])

    # Start clock from the primary's samples at the ADC
    expected, read.later, edge, total = expected_start(read, read.roles[0], codes[0])
    print(f"erased_gap_vectors: {name}: gains {read.gains_db} dB, phase {read.phase} codes, "
          f"gate {read.early} bits early, start {offset} clocks after the gate's clock, "
          f"expected {expected} (G {edge}, S {total}"
          f"{', one clock late on the edge test' if read.later else ''})",
          flush=True)
    if offset != expected:
        problems.append(f"start {offset} clocks after the gate's clock, expected {expected}")

    # Gain step of each reader that takes one
    after_rec = plan.records[s + 3]
    takes_step = {0: True, 1: bool(two and rd_model.two_reader(read.zone, plan.cfg))}
    amps = {}
    for role, reader in roles:
        before = codes[role][1]
        if two:
            after = after_rec["fe_gain_rd"][reader]
        else:
            after = after_rec["fe_gain"]
        in_phase, quadrature, peak, first = ideal_vector(read.roles[role], read, codes[role], s)
        if first < read.preamble_at - read.start_bit:
            problems.append(f"reader {reader}: the measurement begins "
                            f"{read.preamble_at - read.start_bit - first} samples before the "
                            f"preamble")
        amps[reader] = (min(magnitude(in_phase, quadrature) >> 1, rd_model.AMP_MAX), peak)
        if takes_step[role]:
            ideal = 32 * math.log2(16 / peak)
            verdict = "ok" if abs(after - before - ideal) <= GAIN_TOLERANCE else "FAIL"
            print(f"erased_gap_vectors: {name}: reader {reader}: tone {peak:.2f} steps at the "
                  f"ADC ({read.gains_db[role]:+.1f} dB), fe_gain {before} -> {after} "
                  f"({after - before:+d}), ideal {ideal:+.2f}: {verdict}", flush=True)
            if verdict != "ok":
                problems.append(f"reader {reader} gain step {after - before:+d}, ideal "
                                f"{ideal:+.2f} for a tone of {peak:.2f} steps")

    # Reader amplitudes of the sector's status
    ends = frontend.sector_readers(plan.records)
    got = [e["rd_info"] for e in ends if read.gate_rise <= e["clock"] < read.gate_fall + 64]
    info = got[0] if got else None
    if build == "small":
        info = {"amp0": rd_model.tone_amplitude(plan.records[s - 1]["corr"])}
    for reader, (ideal, peak) in sorted(amps.items()):
        if not two and reader > 0:
            continue
        value = None if info is None else info.get(f"amp{reader}")
        ok = value is not None and abs(value - ideal) <= AMP_TOLERANCE
        print(f"erased_gap_vectors: {name}: reader {reader}: amplitude {value}, ideal "
              f"{ideal} for a tone of {peak:.2f} steps: {'ok' if ok else 'FAIL'}", flush=True)
        if not ok:
            problems.append(f"reader {reader} amplitude {value}, ideal {ideal}")

    # Framing and decoding
    if outcome.get("reason") != 0 or outcome.get("sm2_framed") != 0:
        problems.append(f"not framed by SM1 (reason {outcome.get('reason')}, sm2_framed "
                        f"{outcome.get('sm2_framed')})")
    if not outcome.get("decoded"):
        problems.append("not decoded")
    verdict = "; ".join(problems) if problems else "steps, amplitudes, SM1 and data ok"
    print(f"erased_gap_vectors: {name}: {verdict}", flush=True)
    return [f"{name}: {p}" for p in problems]


def later_reads(plan, name, build):
    """Print the reads whose start the edge test moved one clock later."""
    later = [index for index, read in enumerate(plan.reads) if getattr(read, "later", 0)]
    print(f"erased_gap_vectors: {name} {build}: start one clock later on the edge test in "
          f"{len(later)} of {len(plan.reads)} reads {later}", flush=True)


def reload_before(plan, zone, glb, zone_index, epochs):
    """Commit the entry again before a read, so that the read starts at gain_init."""
    epochs[0] = (epochs[0] + 1) % 16
    plan.commit(zone, glb, zone_index, epochs[0])
    written = {index for index, _ in plan.extra_entries[:-1]}
    if zone_index in written or zone_index == plan.zone_index:
        plan.extra_entries.pop()


def one_zone(lanes):
    """The default zone with the detector's fields 0 and the secondary's gain at gain_init."""
    zone = top_vectors.corner_zone(lanes)
    zone.update(sec_gain_init=zone["gain_init"])
    return zone


def small_status(folder, plan, build):
    """Plan lines that read LAST_READERS after each record, with the model's amplitude."""
    lines = []
    for index, read in enumerate(plan.reads):
        start = read_start(plan, read)
        amp = 0 if start is None else rd_model.tone_amplitude(
            plan.records[start["clock"] - 1]["corr"])
        word = regmap.last_readers_word({"amp0": amp}, plan.cfg["lanes"])
        script = f"readers_{build}_{index}.txt"
        (folder / script).write_text(
            f"P {reset_vectors.RECORD_COUNT:03x} {index + 1:08x} ffffffff {regmap.POLL_LIMIT}\n"
            f"R {regmap.LAST_READERS:03x} {word:08x} ffffffff\n")
        lines.append(f"T {index + 1} {script}")
    with open(folder / f"plan_{build}.txt", "a") as handle:
        handle.write("\n".join(lines) + "\n")


def one_reader(out, cfg):
    """Reads of a one-reader zone over gain errors and phases; both readers play in the
    large build, whose secondary's amplitude is checked as well."""
    lanes = cfg["lanes"]
    build = "large" if lanes == 8 else "small"
    name = "erased_one"
    zone, glb = one_zone(lanes), top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    two = rd_model.readers(cfg) > 1
    epochs = [1]
    for index, (primary_db, secondary_db, phase, early) in enumerate(ONE_READS):
        if index:
            reload_before(plan, zone, glb, ZONE_INDEX, epochs)
        plan.read(ErasedRead(cfg, zone, glb, ZONE_INDEX, SEED + 10 * index + lanes,
                             (primary_db, secondary_db), phase, early,
                             lead=ONE_READER_LEAD if two else None))
    if two:
        outcomes, _ = two_reader_vectors.write_two_scenario(
            out, plan, name, reader_checks=range(len(plan.reads)))
    else:
        outcomes = top_vectors.write_plan_scenario(out, plan, name)
        small_status(out / name, plan, build)
    failures = []
    for index, (read, outcome) in enumerate(zip(plan.reads, outcomes)):
        failures += check_read(plan, read, index, outcome, name, two=two)
    later_reads(plan, name, build)
    asperity_vectors.model_failures(out, plan, name, failures)
    return failures


def two_reader(out, cfg):
    """Reads of a two-reader zone with primary 0 and then primary 1, after an erased gap on
    both readers."""
    name = "erased_two"
    glb = top_vectors.default_glb()
    first = two_reader_vectors.two_zone(cfg, LEAD[0], LEAD)
    swapped = dict(first, primary=1)
    plan = top_vectors.Plan(cfg, first, glb, ZONE_INDEX)
    epochs = [1]
    index = 0
    for primary, zone, zone_index in ((0, first, ZONE_INDEX), (1, swapped, SWAP_INDEX)):
        for primary_db, secondary_db, phase, early in TWO_READS[primary]:
            if index:
                reload_before(plan, zone, glb, zone_index, epochs)
            plan.read(ErasedRead(cfg, zone, glb, zone_index, SEED + 100 + 10 * index,
                                 (primary_db, secondary_db), phase, early, lead=LEAD))
            index += 1
    outcomes, _ = two_reader_vectors.write_two_scenario(out, plan, name,
                                                        reader_checks=range(len(plan.reads)))
    failures = []
    for index, (read, outcome) in enumerate(zip(plan.reads, outcomes)):
        if outcome.get("no_sums"):
            print(f"erased_gap_vectors: {name} read {index}: fell back to one reader",
                  flush=True)
            failures.append(f"{name} read {index}: fell back to one reader")
        failures += check_read(plan, read, index, outcome, name, two=True)
    later_reads(plan, name, "large")
    asperity_vectors.model_failures(out, plan, name, failures)
    return failures


JOBS = {"large one": (one_reader, eq_model.LARGE), "large two": (two_reader, eq_model.LARGE),
        "small one": (one_reader, eq_model.SMALL)}


def write_one(job):
    out, key = job
    writer, cfg = JOBS[key]
    print(f"erased_gap_vectors: {key}: running the closed-loop model", flush=True)
    return key, writer(out, cfg)


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    with multiprocessing.Pool(len(JOBS)) as pool:
        results = dict(pool.map(write_one, [(out, key) for key in JOBS], chunksize=1))
    top_vectors.write_list(out, "large", ["erased_one", "erased_two"])
    top_vectors.write_list(out, "small", ["erased_one"])
    for key, failures in results.items():
        print(f"erased_gap_vectors: {key}: {len(failures)} failed checks", flush=True)
        for failure in failures:
            print(f"erased_gap_vectors: FAILED {failure}", flush=True)
    print(f"erased_gap_vectors: wrote {out}")


if __name__ == "__main__":
    main()
