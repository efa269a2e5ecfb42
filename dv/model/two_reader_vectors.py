#!/usr/bin/env python3
"""Vectors for the two-reader top-level tests of the large build."""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import backend, code, corner_vectors, eq_model, frontend, records  # noqa: E402
from model import regmap, reset_vectors, top_vectors, waveform  # noqa: E402

SEED = 9400
SNR_DB = 21.0
NEIGHBOUR = 0.1
ZONE_INDEX = top_vectors.ZONE_INDEX
OTHER_INDEX = 5
SEC_AGC_SHIFT = 8
SEC_OFS_SHIFT = 9
# The primary's mean |dfe_sample| over the data field at nominal gain, so that the secondary
# is asked for the same level as the primary
AMP_TARGET = 17

# Reader fields of the loop file after the lanes: the secondary's gain and pole codes, and
# no_sums and the reader status in every beat and close, 0 in every other clock
EXTRA_FIELDS = 4

# Detector of the 21 dB operating point, as in the one-reader sector at 21 dB
DETECTOR = {
    "det_var_init": 336,
    "det_mu_coef": 3,
    "det_mu_level": 5,
    "det_mu_var": 11,
    "det_llr_scale": 8,
    "det_np_enable": 1,
    "det_level_adapt": 1,
}


def two_zone(cfg, rd_delay, lead, primary=0, amp_target=AMP_TARGET):
    """The default zone at 21 dB with the two-reader words set.

    The combination taps are the two-input Wiener taps of a training sector read
    at this delay and lead.
    """
    zone = top_vectors.default_zone(cfg["lanes"])
    zone.update(DETECTOR)
    pri, sec = training(cfg, zone, SEED + 100 + rd_delay, rd_delay, lead, amp_target)
    print(f"two_reader_vectors: rd_delay {rd_delay}, lead {lead}: combination taps {pri} and "
          f"{sec}", flush=True)
    zone.update(two_reader=1, primary=primary, rd_delay=rd_delay, comb_tap_pri=pri,
                comb_tap_sec=sec, sec_gain_init=zone["gain_init"], sec_asym_a=0,
                sec_agc_shift=SEC_AGC_SHIFT, sec_ofs_shift=SEC_OFS_SHIFT,
                sec_amp_target=amp_target)
    return zone


def one_zone(zone, primary=0):
    """The same zone read in one-reader mode from the given reader."""
    one = dict(zone)
    one.update(two_reader=0, primary=primary)
    return one


def training(cfg, zone, seed, rd_delay, lead, amp_target):
    """Combination taps from a training sector read with the primary's one-reader taps.

    The secondary's taps are 0 in the training read, so its decided levels are
    those of the one-reader channel. The least-squares taps map both readers'
    data-field windows onto those levels, at the output lag that fits best.
    The fit's output falls short of the levels by its slope, so both tap sets
    are divided by that slope before they are rounded to whole codes of 1/256,
    which keeps the primary's gain loop at its nominal code.
    """
    taps = cfg["taps"]
    trial = dict(zone, two_reader=1, primary=0, rd_delay=rd_delay,
                 comb_tap_pri=list(zone["tap_init"]), comb_tap_sec=[0] * 10,
                 sec_gain_init=zone["gain_init"], sec_asym_a=0, sec_agc_shift=SEC_AGC_SHIFT,
                 sec_ofs_shift=SEC_OFS_SHIFT, sec_amp_target=amp_target)
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, trial, glb, ZONE_INDEX)
    plan.read(TwoRead(cfg, trial, glb, ZONE_INDEX, seed, lead=lead))
    plan.run()

    # Both readers' inputs and the decided levels of every data-field clock, as streams
    xp, xs, levels, outputs, field = [], [], [], [], []
    for r in plan.records:
        if r["dfe_valid"]:
            xp += list(r["dfe_sample"])
            xs += list(r["sec_sample"])
            if r["ctl"].data_field:
                field += list(r["dfe_sample"])
        eq = r["eq"]
        if eq["eq_valid"] and r["ctl"].data_field:
            levels += list(eq["eq_level"])
            outputs.append(len(xp))
    xp = np.array(xp, dtype=float)
    xs = np.array(xs, dtype=float)
    lanes = cfg["lanes"]
    best = None
    for lag in range(4 * lanes, 8 * lanes):
        ends = np.concatenate([np.arange(o - lanes, o) for o in outputs]) - lag
        keep = ends >= taps
        rows = np.hstack([np.stack([xp[ends[keep] - i] for i in range(taps)], axis=1),
                          np.stack([xs[ends[keep] - i] for i in range(taps)], axis=1)])
        target = np.array(levels, dtype=float)[keep]
        h = np.linalg.lstsq(rows, target, rcond=None)[0]
        fit = rows @ h
        mse = float(np.mean((fit - target) ** 2))
        if best is None or mse < best[0]:
            best = (mse, lag, h, float(fit @ target / (target @ target)))
    mse, lag, h, slope = best

    # Bring the combined output up to the levels
    h = h / slope
    pri = [int(round(256 * v)) for v in h[:taps]] + [0] * (10 - taps)
    sec = [int(round(256 * v)) for v in h[taps:]] + [0] * (10 - taps)
    print(f"two_reader_vectors: training at lag {lag}, mean square error {mse:.2f}, slope "
          f"{slope:.3f}, primary's mean |dfe_sample| {np.mean(np.abs(field)):.1f}", flush=True)
    return pri, sec


class TwoRead:
    """One sector read by both readers behind its own lead-in, as top_vectors.Read.

    lead (whole bits, fraction) is how far the secondary reads ahead of the
    primary, and level scales each role's signal (0 for a silent reader).
    The waveforms are held in physical reader order.
    """

    def __init__(self, cfg, zone, glb, zone_index, seed, lead=(0, 0.0), snr_db=SNR_DB,
                 level=(1.0, 1.0), asperities=((), ()), phase=0, lead_clocks=48,
                 data_bits=None):
        self.cfg, self.zone, self.glb, self.zone_index = cfg, zone, glb, zone_index
        lanes = cfg["lanes"]
        rng = np.random.default_rng(seed)
        self.host_words = code.random_host_words(rng)
        sector = code.sector_bits(self.host_words, zone, glb).astype(np.uint8)
        self.sm1_at = zone["preamble_len"]
        data_at = self.sm1_at + 2 * glb["sm_len"] + zone["gap_len"]
        if data_bits is not None:
            sector[data_at:data_at + len(data_bits)] = data_bits
        self.start_bit = 16
        self.lead_bits = self.start_bit + lanes * lead_clocks
        lead_in = rng.integers(0, 2, self.lead_bits)
        tail = rng.integers(0, 2, top_vectors.TAIL_CLOCKS * lanes)
        bits = np.concatenate([lead_in, sector, tail])
        self.sector_bits = sector.size
        shifted = tuple(tuple((self.lead_bits + start, ratio, rise, decay)
                              for start, ratio, rise, decay in role) for role in asperities)
        gain = zone["gain_init"]
        primary, secondary = waveform.make_two_reader(
            bits, 2.5, snr_db=(snr_db, snr_db), neighbour=(NEIGHBOUR, NEIGHBOUR), lead=lead,
            gain_ref=(gain, gain), level=level, asperities=shifted, seed=seed)
        self.wave = list(waveform.by_reader(primary, secondary, zone.get("primary", 0)))
        self.phase_offset = 128 * self.start_bit + phase
        self.preamble_offset = lead_clocks + 1
        self.gate_offset = (self.preamble_offset + (sector.size + lanes - 1) // lanes
                            + top_vectors.GATE_HOLD)
        self.play_clocks = (bits.size - self.start_bit) // lanes


class TwoPlan(top_vectors.Plan):
    """top_vectors.Plan with commits that rewrite the selected entry in place."""

    def __init__(self, cfg, zone, glb, zone_index):
        super().__init__(cfg, zone, glb, zone_index)
        self.rewritten = set()

    def rewrite(self, zone, glb, zone_index, epoch):
        """Write all 24 words of an entry and commit it, the model loading it mid-window."""
        self.commit(zone, glb, zone_index, epoch)
        self.extra_entries.pop()
        self.rewritten.add(len(self.commits) - 1)


def reader_word(info):
    """dsg_rd_info_t of a reader status dict, as the testbench reads it."""
    return (int(info.get("amp0", 0)) | int(info.get("amp1", 0)) << 8
            | int(info.get("primary", 0)) << 16 | int(info.get("two_reader", 0)) << 17
            | int(info.get("fallback", 0)) << 18)


def beat_readers(model_records):
    """no_sums and the reader status of every clock that carries a beat or a close.

    A record takes the model's status from its start clock on, and the status of
    a sector that never started before that, as frontend.sector_readers does.
    """
    out = {}
    started = False
    for r in model_records:
        cap = r["cap"]
        if cap["open"]:
            started = False
        if r["ctl"].start:
            started = True
        if not (cap["beat"] or cap["close"]):
            continue
        first, two = r.get("rd_mode", (0, 0))
        info = {"amp0": 0, "amp1": 0, "primary": first, "two_reader": two, "fallback": 0}
        if started and "rd_info" in r:
            info = dict(r["rd_info"])
        out[r["clock"]] = {"no_sums": info["fallback"], "rd_info": info}

    # Every close and last beat must agree with the sector list
    for end in frontend.sector_readers(model_records):
        if out.get(end["clock"]) != {"no_sums": end["no_sums"], "rd_info": end["rd_info"]}:
            raise SystemExit(f"two_reader_vectors: reader status of clock {end['clock']} "
                             f"differs from the sector's")
    return out


def write_loop(path, model_records):
    """The loop file with the primary's codes in fields 1 and 2 and the reader fields last."""
    ends = beat_readers(model_records)
    with open(path, "w") as handle:
        for r in model_records:
            c = r["cap"]
            k = r["ctl"]
            first, _ = r["rd_mode"]
            second = 1 - first
            ref_mask = sum(v << lane for lane, v in enumerate(r["ref_valid"]))
            fields = [r["fe_phase"], r["fe_gain_rd"][first], r["fe_pole_rd"][first], c["open"],
                      c["beat"], c["first"], c["last"], c["close"], c["reason"],
                      c["sm2_framed"], k.locked, k.gate, k.start, k.data_field, k.restore,
                      ref_mask]
            fields += [v & 0xFF for v in c["cap_sample"]]
            end = ends.get(r["clock"], {"no_sums": 0, "rd_info": {}})
            fields += [r["fe_gain_rd"][second], r["fe_pole_rd"][second], int(end["no_sums"]),
                       reader_word(end["rd_info"])]
            handle.write(" ".join(str(int(v)) for v in fields) + "\n")


def entry_script(zone_index, zone):
    """All 24 words of an entry."""
    base = regmap.ZONE_BASE + regmap.ZONE_STRIDE * zone_index
    lines = [f"W {base + 4 * w:03x} {word:08x}" for w, word in enumerate(regmap.zone_words(zone))]
    lines += [f"W {regmap.zone_two_address(zone_index, regmap.ZONE_WORDS + w):03x} {word:08x}"
              for w, word in enumerate(regmap.zone_two_words(zone))]
    return lines


def status_checks(folder, plan, build, reads):
    """Plan lines that read LAST_READERS once the record of each listed read is sent.

    The testbench starts each script when the sink has taken that record. The
    next record needs over a thousand host clocks to follow, so the two reads
    of the script see this record's status.
    """
    ends = frontend.sector_readers(plan.records)
    lines = []
    for index in reads:
        word = regmap.last_readers_word(ends[index]["rd_info"], plan.cfg["lanes"])
        script = f"readers_{build}_{index}.txt"
        (folder / script).write_text(
            f"P {reset_vectors.RECORD_COUNT:03x} {index + 1:08x} ffffffff {regmap.POLL_LIMIT}\n"
            f"R {regmap.LAST_READERS:03x} {word:08x} ffffffff\n")
        print(f"two_reader_vectors: read {index}: LAST_READERS {word:08x} after record "
              f"{index + 1}", flush=True)
        lines.append(f"T {index + 1} {script}")
    return lines


def read_no_sums(plan):
    """no_sums of each read, from the sector end that falls in its capture span."""
    ends = frontend.sector_readers(plan.records)
    flags = []
    for read in plan.reads:
        last = read.gate_fall + read.preamble_offset + 40
        hits = [e for e in ends if read.gate_rise <= e["clock"] < last]
        flags.append(int(hits[0]["no_sums"]) if hits else 0)
    return flags


RUNNING_SET = ("level", "coef1", "coef2", "offset", "var", "ivar", "logvar")


def same_set(before, after):
    return all(np.array_equal(before[name], after[name]) for name in RUNNING_SET)


def sector_outcomes(plan, honour_no_sums=True):
    """Per read: the model's capture or close and its expected record, as in
    top_vectors.sector_outcomes, with each sector's no_sums in its descriptor.

    The result also lists, per read, whether its first pass applied its sums
    and whether the running set came out of the sector unchanged.
    """
    lanes = plan.cfg["lanes"]
    engines = 16 if lanes == 8 else 8
    expected = records.Scenario()
    outcomes = []

    # Carry the detector's running set across the reads when a zone adapts it
    adaptive = any(r.zone.get("det_np_enable", 0) or r.zone.get("det_level_adapt", 0)
                   for r in plan.reads)
    chain = backend.Backend(engines) if adaptive else None
    captures = [top_vectors.read_capture(plan, read) for read in plan.reads]
    marks = top_vectors.reload_marks(plan, [not closes for _, closes in captures])
    flags = read_no_sums(plan) if honour_no_sums else [0] * len(plan.reads)
    for index, read in enumerate(plan.reads):
        beats, closes = captures[index]
        firsts = [c for c in beats if c["first"]]
        outcome = {"beats": len(beats), "sm2_framed": 0, "reason": None, "no_sums": flags[index]}
        if closes:
            framed = firsts[0]["sm2_framed"] if firsts else 0
            outcome.update(reason=closes[0]["reason"], sm2_framed=framed)
            expected.missed(read.zone_index, closes[0]["reason"], sm2_framed=bool(framed))
        elif firsts and beats[-1]["last"]:
            samples, erasures = top_vectors.beat_samples(beats)
            zone, glb = read.zone, read.glb
            if chain is not None:
                desc = backend.descriptor(zone, glb, read.zone_index, marks[index],
                                          no_sums=flags[index])
                before = chain.detector.state()
                result = chain.sector(samples, erasures, desc, index % 3)
                outcome["set_kept"] = same_set(before, chain.detector.state())
            else:
                result = backend.run_sector(samples, erasures,
                                            (zone["g0"], zone["g1"], zone["g2"]),
                                            glb["sm2"] & 0xF, zone["iter_local"],
                                            zone["iter_global"], zone["ldpc_offset"], engines)
            framed = firsts[0]["sm2_framed"]
            rec = expected.captured(read.zone_index, read.host_words, result,
                                    sm2_framed=bool(framed))
            outcome.update(sm2_framed=framed, erasures=int(erasures.sum()),
                           decoded=bool(rec.crc_ok and rec.converged),
                           global_iters=result["global_iters"], reason=0,
                           runs=[h["local_iters"] for h in result["history"]],
                           sums_applied=int(result["sums_applied"]), reload=int(marks[index]))
        else:
            raise top_vectors.VectorError(f"read at clock {read.play_clock} neither closed nor "
                                          f"captured")
        outcomes.append(outcome)
    return outcomes, expected


def write_two_scenario(out, plan, name, decoded=None, reader_checks=()):
    """Run a plan of two-reader reads and write its scenario folder for the large build."""
    build = "large"
    folder = out / name
    folder.mkdir(parents=True, exist_ok=True)
    plan.run()
    outcomes, expected = sector_outcomes(plan)
    for index, outcome in enumerate(outcomes):
        print(f"two_reader_vectors: {name}: read {index}: {outcome}", flush=True)
        if decoded is not None and index in decoded and not outcome.get("decoded"):
            raise SystemExit(f"two_reader_vectors: {name}: read {index} does not decode in the "
                             f"model, so the scenario cannot test the design")
    for e in frontend.sector_readers(plan.records):
        print(f"two_reader_vectors: {name}: sector end in clock {e['clock']}: {e['rd_info']}",
              flush=True)

    # Waveforms of both readers, the gates and the commits
    lines = [f"L {EXTRA_FIELDS}"]
    for index, read in enumerate(plan.reads):
        names = []
        for reader, wave in enumerate(read.wave):
            names.append(f"wave_{build}_{index}_{reader}.hex")
            waveform.write_hex(folder / names[-1], wave)
        lines.append(f"P {read.play_clock} {names[0]} {read.wave[0].size} {read.phase_offset}")
        lines.append(f"Q {read.play_clock} {names[1]} {read.wave[1].size} {read.phase_offset} 0")
        lines.append(f"G {read.gate_rise} {read.gate_fall}")
    for index, (start, end, zone, glb, zone_index, epoch) in enumerate(plan.commits):
        script = f"commit_{build}_{index}.txt"
        status = regmap.STATUS_VALID | zone_index | (epoch << 12)
        mask = regmap.STATUS_VALID | regmap.STATUS_BUSY | 0x1F | (0xF << 12)
        words = entry_script(zone_index, zone) if index in getattr(plan, "rewritten", ()) else []
        (folder / script).write_text(
            "".join(line + "\n" for line in words)
            + f"W {regmap.ZONE_SEL:03x} {zone_index:08x}\n"
            f"P {regmap.ZONE_STATUS:03x} {status:08x} {mask:08x} {regmap.POLL_LIMIT}\n")
        lines.append(f"A {start} {end} {script}")
    lines += status_checks(folder, plan, build, reader_checks)
    (folder / f"plan_{build}.txt").write_text("\n".join(lines) + "\n")

    write_loop(folder / f"loop_{build}.txt", plan.records)
    expected.write(folder / f"records_{build}.txt")

    # Write every other entry whole, then the first zone through its commit
    script = []
    for zone_index, zone in plan.extra_entries:
        script += entry_script(zone_index, zone)
    script += regmap.commit_zone(plan.zone_index, plan.zone, plan.glb, plan.cfg["lanes"])
    (folder / f"apb_{build}.txt").write_text("\n".join(script) + "\n")
    first = plan.reads[0]
    with open(folder / f"meta_{build}.txt", "w") as handle:
        handle.write(f"{first.wave[0].size} {first.phase_offset} {plan.clocks} "
                     f"{first.gate_rise} {first.gate_fall} 400000 1 {first.gate_rise}\n")
    return outcomes, expected


def back_to_back(out, cfg):
    """Two two-reader sectors at 21 dB per reader, one after the other."""
    glb = top_vectors.default_glb()
    zone = two_zone(cfg, 3, (3, 0.25))
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    for index in range(2):
        plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, SEED + index, lead=(3, 0.25)))
    write_two_scenario(out, plan, "back_to_back", decoded={0, 1})
    return "back_to_back"


def delays(out, cfg):
    """One two-reader sector each at rd_delay 0, 7 and 15, each with a fraction of a bit."""
    names = []
    glb = top_vectors.default_glb()
    for delay, fraction in ((0, 0.3), (7, 0.45), (15, 0.6)):
        zone = two_zone(cfg, delay, (delay, fraction))
        plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
        plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, SEED + 10 + delay, lead=(delay, fraction)))
        name = f"delay_{delay}"
        write_two_scenario(out, plan, name, decoded={0})
        names.append(name)
    return names


def mode_swaps(out, cfg):
    """Reads that alternate between a one-reader and a two-reader zone, back to back."""
    glb = top_vectors.default_glb()
    two = two_zone(cfg, 5, (5, 0.2))
    one = one_zone(two)
    plan = top_vectors.Plan(cfg, two, glb, ZONE_INDEX)
    plan.read(TwoRead(cfg, two, glb, ZONE_INDEX, SEED + 30, lead=(5, 0.2)))
    plan.commit(one, glb, OTHER_INDEX, 2)
    plan.read(TwoRead(cfg, one, glb, OTHER_INDEX, SEED + 31, lead=(5, 0.2)))
    plan.commit(two, glb, ZONE_INDEX, 3)
    plan.read(TwoRead(cfg, two, glb, ZONE_INDEX, SEED + 32, lead=(5, 0.2)))
    write_two_scenario(out, plan, "mode_swaps", decoded={0, 1, 2})
    return "mode_swaps"


# Asperity detector of the one-reader asperity tests
ASPERITY = {"ta_level": 16, "ta_clip_count": 8, "ta_release": 8, "ta_hold": 16, "ta_retrip": 1,
            "ta_gap_step": 1}
BUMP = (4.0, 20, 200)
RAIL = (-200, 3.0, 1, 100000)


def fallback_causes(plan, name, expected):
    """Stop unless the model falls back in exactly the reads that expected names."""
    ends = frontend.sector_readers(plan.records)
    got = [int(e["rd_info"]["fallback"]) for e in ends]
    want = [int(i in expected) for i in range(len(plan.reads))]
    if got != want:
        raise SystemExit(f"two_reader_vectors: {name}: fallback in the model {got}, "
                         f"the scenario needs {want}")


# A fallback read runs on the one-reader taps, which decode only about one sector in three
# at 21 dB in this channel, so the fallback reads are given 24 dB per reader
FALLBACK_SNR_DB = 24.0
CAUSES = (dict(level=(1.0, 0.0)), dict(asperities=((), (RAIL,))), dict(level=(1.0, 3.0)))

# A bump one clock into the preamble that the secondary's detector catches after the gate
# rise and releases before the start. The start comes four clocks after loop_ctl.gate, so
# its entry sets ta_hold to 0 to release at the first quiet window.
EARLY_BUMP = (8, 4.0, 1, 8)
EARLY_CAUSE = dict(asperities=((), (EARLY_BUMP,)))


def fallbacks(out, cfg):
    """Fallback with the secondary silent, railing, clipping with a tone, and with a tone after
    an asperity that ended before the start, each followed by a two-reader sector that starts
    from the kept taps."""
    glb = top_vectors.default_glb()
    glb["ta_enable"] = 1
    zone = two_zone(cfg, 3, (3, 0.25))
    zone.update(ASPERITY, det_np_enable=0, det_level_adapt=0)
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    for index, case in enumerate(CAUSES):
        plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, SEED + 40 + 2 * index, lead=(3, 0.25),
                          snr_db=FALLBACK_SNR_DB, **case))
        plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, SEED + 41 + 2 * index, lead=(3, 0.25)))

    # Early asperity in its own entry with no hold
    early = dict(zone, ta_hold=0)
    index = len(CAUSES)
    plan.commit(early, glb, OTHER_INDEX, 2)
    plan.read(TwoRead(cfg, early, glb, OTHER_INDEX, SEED + 40 + 2 * index, lead=(3, 0.25),
                      snr_db=FALLBACK_SNR_DB, **EARLY_CAUSE))
    plan.read(TwoRead(cfg, early, glb, OTHER_INDEX, SEED + 41 + 2 * index, lead=(3, 0.25)))

    fell = set(range(0, len(plan.reads), 2))
    write_two_scenario(out, plan, "fallbacks", decoded=set(range(len(plan.reads))),
                       reader_checks=sorted(fell))
    fallback_causes(plan, "fallbacks", fell)
    asperity_before_start(plan, "fallbacks", plan.reads[-2])
    return "fallbacks"


def asperity_before_start(plan, name, read):
    """Stop unless the read falls back with the secondary's tone and its detector quiet in the
    start clock, the detector having fired since loop_ctl.gate rose."""
    span = plan.records[read.gate_rise:read.gate_fall + read.preamble_offset + 40]
    rise = next((r["clock"] for r in span if r["ctl"].gate), None)
    start = next((r for r in span if r["ctl"].start), None)
    if rise is None or start is None:
        raise SystemExit(f"two_reader_vectors: {name}: the read at clock {read.play_clock} "
                         f"never starts in the model")
    second = 1 - start["rd_mode"][0]
    fired = [r["clock"] for r in plan.records[rise:start["clock"]] if r["ta_active_rd"][second]]
    tone = start["corr_rd"][second]["tone"]
    quiet = not start["ta_active_rd"][second]
    print(f"two_reader_vectors: {name}: gate rise in clock {rise}, start in clock "
          f"{start['clock']}, secondary tone {tone}, detector active in clocks {fired}",
          flush=True)
    if not (start["fallback_start"] and tone and quiet and fired):
        raise SystemExit(f"two_reader_vectors: {name}: the read at clock {read.play_clock} "
                         f"does not fall back on an asperity that ended before the start")


# Seeds of the adaptive scenario, at which applying a fallback sector's sums changes a later
# record
ADAPT_SEED = SEED + 50


def fallbacks_adapt(out, cfg):
    """Fallbacks between two-reader sectors with the detector's prediction and level
    adaptation on, so that every fallback sector's sums are withheld from the running set."""
    glb = top_vectors.default_glb()
    glb["ta_enable"] = 1
    zone = two_zone(cfg, 3, (3, 0.25))
    zone.update(ASPERITY)
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, ADAPT_SEED, lead=(3, 0.25)))
    for index, case in enumerate(CAUSES):
        plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, ADAPT_SEED + 1 + 2 * index, lead=(3, 0.25),
                          snr_db=FALLBACK_SNR_DB, **case))
        plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, ADAPT_SEED + 2 + 2 * index,
                          lead=(3, 0.25)))
    fell = {1, 3, 5}
    outcomes, kept = write_two_scenario(out, plan, "fallbacks_adapt",
                                        decoded=set(range(len(plan.reads))),
                                        reader_checks=sorted(fell))
    fallback_causes(plan, "fallbacks_adapt", fell)
    withheld_between(plan, "fallbacks_adapt", outcomes, kept, fell)
    return "fallbacks_adapt"


def withheld_between(plan, name, outcomes, kept, fell):
    """Stop unless every fallback sector kept the running set and reports sums_applied 0
    between two-reader sectors that applied theirs, and unless applying the fallback
    sectors' sums would change a later record."""
    for index in sorted(fell):
        got = outcomes[index]
        if got.get("sums_applied") != 0 or not got.get("set_kept") or got.get("reload"):
            raise SystemExit(f"two_reader_vectors: {name}: fallback read {index} does not keep "
                             f"the running set in the model ({got})")
        print(f"two_reader_vectors: {name}: read {index}: running set unchanged by the "
              f"fallback sector", flush=True)
        for side in (index - 1, index + 1):
            if outcomes[side].get("sums_applied") != 1:
                raise SystemExit(f"two_reader_vectors: {name}: read {side} next to fallback "
                                 f"read {index} applies no sums in the model")

    # Run the back end again with the fallback sectors' sums applied
    _, applied = sector_outcomes(plan, honour_no_sums=False)
    first = min(fell)
    later = [index for index in range(first + 1, len(plan.reads)) if index not in fell
             and record_lines(kept.records[index]) != record_lines(applied.records[index])]
    if not later:
        raise SystemExit(f"two_reader_vectors: {name}: no later record changes when the "
                         f"fallback sectors' sums are applied, so the scenario cannot test "
                         f"no_sums")
    print(f"two_reader_vectors: {name}: applying the fallback sectors' sums would change the "
          f"records of reads {later}", flush=True)


def record_lines(rec):
    """Status word and data words of an expected record, as the sink compares them."""
    words = () if rec.words is None else tuple(int(w) for w in rec.words)
    return rec.status(), rec.mask(), words


def asperities(out, cfg):
    """Asperities in a two-reader zone: on the secondary alone, on both readers, and on both
    readers over SM1."""
    glb = top_vectors.default_glb()
    glb["ta_enable"] = 1
    zone = two_zone(cfg, 3, (3, 0.25))
    zone.update(ASPERITY)
    data_at = zone["preamble_len"] + 2 * glb["sm_len"] + zone["gap_len"]
    sm1_at = zone["preamble_len"]
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    bump = (data_at + 4000,) + BUMP
    sm1 = (sm1_at - 8,) + BUMP
    for index, case in enumerate((((), (bump,)), ((bump,), (bump,)), ((sm1,), (sm1,)))):
        plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, SEED + 60 + index, lead=(3, 0.25),
                          asperities=case))
    write_two_scenario(out, plan, "asperities")
    fallback_causes(plan, "asperities", set())
    return "asperities"


def primary_swaps(out, cfg):
    """Commits that swap the primary between two entries, the readers four and a quarter bits
    apart, with a two-reader read on each side."""
    glb = top_vectors.default_glb()
    lead = (4, 0.25)
    first = two_zone(cfg, 4, lead)
    second = dict(first, primary=1)
    plan = TwoPlan(cfg, first, glb, ZONE_INDEX)
    plan.read(TwoRead(cfg, first, glb, ZONE_INDEX, SEED + 70, lead=lead))
    plan.commit(second, glb, OTHER_INDEX, 2)
    plan.read(TwoRead(cfg, second, glb, OTHER_INDEX, SEED + 71, lead=lead))
    plan.commit(first, glb, ZONE_INDEX, 3)
    plan.read(TwoRead(cfg, first, glb, ZONE_INDEX, SEED + 72, lead=lead))
    write_two_scenario(out, plan, "primary_swaps", decoded={0, 1, 2})
    return "primary_swaps"


def rewrites(out, cfg):
    """A two-reader entry rewritten in place to one-reader mode on the other reader, and back."""
    glb = top_vectors.default_glb()
    lead = (2, 0.5)
    two = two_zone(cfg, 2, lead)
    one = one_zone(two, primary=1)
    plan = TwoPlan(cfg, two, glb, ZONE_INDEX)
    plan.read(TwoRead(cfg, two, glb, ZONE_INDEX, SEED + 80, lead=lead))
    plan.rewrite(one, glb, ZONE_INDEX, 2)
    plan.read(TwoRead(cfg, one, glb, ZONE_INDEX, SEED + 81, lead=lead))
    plan.rewrite(two, glb, ZONE_INDEX, 3)
    plan.read(TwoRead(cfg, two, glb, ZONE_INDEX, SEED + 82, lead=lead))
    write_two_scenario(out, plan, "rewrites", decoded={0, 2})
    return "rewrites"


def tones(out, cfg):
    """The 0.125, 0.375 and 0.25 tones over three quarters of the data field in a two-reader
    zone, then a random sector."""
    glb = top_vectors.default_glb()
    zone = two_zone(cfg, 3, (3, 0.25))
    zone.update(tone_window=corner_vectors.TONE_WINDOW, eq_mu_acq=corner_vectors.TONE_MU,
                eq_mu_trk=corner_vectors.TONE_MU)
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    field = corner_vectors.tone_field(corner_vectors.TONE_21DB_BITS)
    plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, SEED + 90, lead=(3, 0.25), data_bits=field))
    plan.read(TwoRead(cfg, zone, glb, ZONE_INDEX, SEED + 91, lead=(3, 0.25)))
    write_two_scenario(out, plan, "tones", decoded={1})
    return "tones"


SCENARIOS = {"back_to_back": back_to_back, "primary_swaps": primary_swaps, "rewrites": rewrites,
             "tones": tones, "delays": delays, "mode_swaps": mode_swaps,
             "fallbacks": fallbacks, "fallbacks_adapt": fallbacks_adapt,
             "asperities": asperities}


def write_one(job):
    """Run one scenario's writer and list its folders; for a worker process."""
    out, name = job
    print(f"two_reader_vectors: running scenario {name} in the closed-loop model", flush=True)
    try:
        names = SCENARIOS[name](out, eq_model.LARGE)
    except SystemExit as error:
        # Hand the scenario's objection back as an error, to avoid a worker that exits and
        # leaves the pool waiting for its result
        raise RuntimeError(str(error)) from None
    names = [names] if isinstance(names, str) else names
    (out / f"{name}_large.txt").write_text("\n".join(names) + "\n")
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    chosen = [name for name in SCENARIOS if args.only is None or name in args.only]
    with multiprocessing.Pool(args.jobs) as pool:
        lists = pool.map(write_one, [(out, name) for name in chosen], chunksize=1)
    top_vectors.write_list(out, "large", [n for names in lists for n in names])
    print(f"two_reader_vectors: wrote {out}")


if __name__ == "__main__":
    main()
