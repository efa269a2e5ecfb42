#!/usr/bin/env python3
"""Vectors for the top-level closed-loop tests of both builds."""

import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import backend, code, eq_model, frontend, records, regmap, sync_defaults  # noqa: E402
from model import waveform  # noqa: E402

SEED = 9100
ZONE_INDEX = 3
# The end-to-end sector runs above the acquisition target's SNR, so that a wrong
# record points at the design and not at the noise
SECTOR_SNR_DB = 30.0

# Equalizer taps for the target (8, 0, -8) on the Lorentzian channel at PW50/T 2.5
PR4_TAPS = [-1, -2, 5, -80, 199, -80, 5, -2, 0, -1]


def default_zone(lanes, preamble_len=200):
    taps = list(PR4_TAPS)
    if lanes == 4:
        # Eight taps, with the main cursor on tap 3
        taps = PR4_TAPS[1:9] + [0, 0]
    return {
        "g0": 8, "g1": 0, "g2": -8,
        "preamble_len": preamble_len, "gap_len": 64, "sync_tol": sync_defaults.SYNC_TOL,
        "sync_margin": sync_defaults.SYNC_MARGIN, "sync_window": sync_defaults.SYNC_WINDOW,
        "lock_timeout": 400,
        "iter_local": 4, "iter_global": 2, "ldpc_offset": 1,
        "tap_init": taps,
        "eq_mu_acq": 10, "eq_mu_trk": 12, "eq_leak": 0, "eq_gear": 400,
        "eq_err_thresh": 10, "eq_err_limit": 255,
        "gain_init": 128, "agc_acq": 4, "agc_trk": 7, "agc_gear": 200,
        "tim_kp_acq": 6, "tim_kp_trk": 8, "tim_ki_acq": 12, "tim_ki_trk": 14, "tim_gear": 200,
        "tim_freq": 0, "dfe_acq": 6, "dfe_trk": 9, "asym_a": 0,
        "ta_level": 255, "ta_clip_count": 255, "ta_release": 0, "ta_hold": 0,
        "pole_code": 4, "pole_ta": 12,
        "tone_window": 0, **eq_model.TONE_DEFAULTS,
        "det_level": [eq_model.target_level(8, 0, -8, (b & 1, (b >> 1) & 1, (b >> 2) & 1))
                      for b in range(8)],
        "precomp": [0] * 8,
    }


def default_glb():
    return {"sm1": sync_defaults.SM1, "sm2": sync_defaults.SM2, "sm_len": sync_defaults.SM_LEN,
            "eq_freeze": 0, "loop_freeze": 0, "ta_enable": 0}


class Scenario:
    """One sector behind a lead-in, with its waveform, gate and expected values."""

    def __init__(self, cfg, seed, pw50=2.5, snr_db=21.0, gain_error_db=0.0, phase=0,
                 preamble_len=200, lead_clocks=48, freq_ppm=0.0, gate_delay=0):
        self.cfg = cfg
        lanes = cfg["lanes"]
        self.zone = default_zone(lanes, preamble_len)
        self.glb = default_glb()
        rng = np.random.default_rng(seed)
        self.host_words = code.random_host_words(rng)
        sector = code.sector_bits(self.host_words, self.zone, self.glb)

        # Play starts 16 bits into the waveform and the preamble reaches the port in gate_rise
        self.start_bit = 16
        self.lead_bits = self.start_bit + lanes * lead_clocks
        lead = rng.integers(0, 2, self.lead_bits)
        tail = rng.integers(0, 2, 64 * lanes)
        self.bits = np.concatenate([lead, sector, tail])
        self.sector_bits = sector.size
        self.wave = waveform.make(self.bits, pw50, snr_db, gain_ref=self.zone["gain_init"],
                                  gain_error_db=gain_error_db, freq_ppm=freq_ppm, seed=seed)
        self.phase_offset = 128 * self.start_bit + phase
        self.preamble_clock = lead_clocks + 1
        self.gate_rise = self.preamble_clock + gate_delay
        end_clock = self.preamble_clock + (sector.size + lanes - 1) // lanes
        self.gate_fall = end_clock + 16
        self.clocks = self.gate_fall + 16

    def run(self):
        self.records, self.model = frontend.run(self.cfg, self.zone, self.glb, self.wave,
                                                self.phase_offset, self.gate_rise,
                                                self.gate_fall, self.clocks)
        return self.model.events


ZONE_FIELDS = ("g0", "g1", "g2", "preamble_len", "gap_len", "sync_tol", "sync_margin",
               "lock_timeout", "sync_window", "iter_local", "iter_global", "ldpc_offset", "eq_mu_acq",
               "eq_mu_trk", "eq_leak", "eq_gear", "eq_err_thresh", "eq_err_limit", "gain_init",
               "agc_acq", "agc_trk", "agc_gear", "tim_kp_acq", "tim_kp_trk", "tim_ki_acq",
               "tim_ki_trk", "tim_gear", "tim_freq", "dfe_acq", "dfe_trk", "asym_a", "ta_level",
               "ta_clip_count", "ta_release", "ta_hold", "pole_code", "pole_ta", "ta_retrip",
               "ta_gap_step", "tone_window", "tone_miss", "tone_hyst")
GLB_FIELDS = ("sm1", "sm2", "sm_len", "eq_freeze", "loop_freeze", "ta_enable")


def write_zone(path, zone, glb):
    """The zone set as name-value lines, for a testbench that drives the set directly."""
    with open(path, "w") as handle:
        for name in ZONE_FIELDS:
            value = (eq_model.zone_field(zone, name) if name in eq_model.TONE_DEFAULTS
                     else zone.get(name, regmap.SYNC_DEFAULTS.get(name, 0)))
            handle.write(f"{name} {value}\n")
        for i, value in enumerate(zone["tap_init"]):
            handle.write(f"tap_init{i} {value}\n")
        for i, value in enumerate(zone["det_level"]):
            handle.write(f"det_level{i} {value}\n")
        for i, value in enumerate(zone["precomp"]):
            handle.write(f"precomp{i} {value}\n")
        for name in GLB_FIELDS:
            handle.write(f"{name} {glb[name]}\n")


def write_scenario(out, s, check_data, check_records=True, gate_drop_bits=None,
                   require_mark=True, registers=True):
    """Run the model and write one scenario's files into out/<name>... for one build."""
    lanes = s.cfg["lanes"]
    build = "large" if lanes == 8 else "small"
    out.mkdir(parents=True, exist_ok=True)
    if gate_drop_bits is not None:
        # End the read soon after the data field starts
        s.gate_fall = s.preamble_clock + (s.zone["preamble_len"] + 2 * s.glb["sm_len"]
                                     + s.zone["gap_len"] + gate_drop_bits) // lanes
        s.clocks = s.gate_fall + 16
    events = s.run()
    beats = sum(r["cap"]["beat"] for r in s.records)
    last = [r["clock"] for r in s.records if r["cap"]["last"]]
    print(f"top_vectors: {out.name} {build}: events {events}, {beats} beats")
    if gate_drop_bits is None and not last:
        sys.exit(f"top_vectors: {out.name} {build}: the model captured no complete sector")
    if require_mark and events.get("mark") != 1:
        sys.exit(f"top_vectors: {out.name} {build}: SM1 was not found in the model")

    waveform.write_hex(out / f"wave_{build}.hex", s.wave)
    with open(out / f"loop_{build}.txt", "w") as handle:
        for r in s.records:
            c = r["cap"]
            k = r["ctl"]
            ref_mask = sum(v << lane for lane, v in enumerate(r["ref_valid"]))
            fields = [r["fe_phase"], r["fe_gain"], r["fe_pole"], c["open"], c["beat"],
                      c["first"], c["last"], c["close"], c["reason"], c["sm2_framed"],
                      k.locked, k.gate, k.start, k.data_field, k.restore, ref_mask]
            fields += [v & 0xFF for v in c["cap_sample"]]
            handle.write(" ".join(str(v) for v in fields) + "\n")

    # One record: sequence 0, this zone, captured and decoded
    status = (ZONE_INDEX << records.FIELDS["zone_id"][0]) | (1 << 24)
    mask = records.field_mask("seq", "zone_id", "reason", "has_data")
    with open(out / f"records_{build}.txt", "w") as handle:
        if check_data:
            status |= (1 << 25) | (1 << 26)
            mask |= (1 << 25) | (1 << 26) | (1 << 31)
            handle.write(f"R 1023 1 {status:08x} {mask:08x}\n")
            handle.write("\n".join(f"{int(w):08x}" for w in s.host_words) + "\n")
        else:
            handle.write(f"R 1023 0 {status:08x} {mask:08x}\n")

    write_zone(out / f"zone_{build}.txt", s.zone, s.glb)
    if registers:
        with open(out / f"apb_{build}.txt", "w") as handle:
            for line in regmap.commit_zone(ZONE_INDEX, s.zone, s.glb, lanes):
                handle.write(line + "\n")
    with open(out / f"meta_{build}.txt", "w") as handle:
        handle.write(f"{s.wave.size} {s.phase_offset} {s.clocks} {s.gate_rise} {s.gate_fall} "
                     f"200000 {int(check_records)} {s.preamble_clock}\n")
    return events


def write_list(out, build, names):
    with open(out / f"scenarios_{build}.txt", "w") as handle:
        handle.write("\n".join(names) + "\n")


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        print(f"top_vectors: {build}: running the closed-loop model over one sector")
        write_scenario(out / "sector", Scenario(cfg, SEED, snr_db=SECTOR_SNR_DB), check_data=True)
        write_list(out, build, ["sector"])
    print(f"top_vectors: wrote {out}")


if __name__ == "__main__":
    main()


# Sectors of a scenario with several reads
class VectorError(Exception):
    """A scenario that the model shows to be unusable; raised so that worker pools end."""


def guarded(job):
    """Run one build's writer, handing back the model's objection instead of raising it."""
    build, args = job
    try:
        return build(args)
    except VectorError as error:
        return ("large" if args[1]["lanes"] == 8 else "small", error)


def run_builds(out, build, names, tag, partial=False):
    """Run build(out, cfg) for both builds in two processes and list the scenarios.

    build returns the build's name, or the name and its own lists as a dict of
    list name and scenario names. With partial, which takes the first form only,
    a build that the model shows to be unusable gets no scenario list, so its
    testbench fails, while the other build's list is still written.
    """
    jobs = [(build, (out, eq_model.LARGE)), (build, (out, eq_model.SMALL))]
    failed = []
    with multiprocessing.Pool(2) as pool:
        for result in pool.imap_unordered(guarded, jobs):
            if isinstance(result, tuple) and isinstance(result[1], VectorError):
                if not partial:
                    sys.exit(f"{tag}: {result[1]}")
                (out / f"scenarios_{result[0]}.txt").unlink(missing_ok=True)
                failed.append(str(result[1]))
            elif isinstance(result, tuple):
                build_name, lists = result
                for list_name, scenarios in lists.items():
                    with open(out / f"{list_name}_{build_name}.txt", "w") as handle:
                        handle.write("\n".join(scenarios) + "\n")
            else:
                write_list(out, result, names)
    for error in failed:
        print(f"{tag}: {error}; no scenario list is written for that build, so its test fails")
    print(f"{tag}: wrote {out}")


PLAY_MARGIN = 40
COMMIT_WINDOW = 700
TAIL_CLOCKS = 64
GATE_HOLD = 16
PHASE_CODES_PER_BIT = 128
FREQ_FRAC = 4096


def freq_code(ppm, lanes):
    """tim_freq that matches a frequency offset of ppm in the waveform."""
    return int(round(ppm * 1e-6 * PHASE_CODES_PER_BIT * lanes * FREQ_FRAC))


def tone_bits(count, pattern):
    """A pattern repeated over count bits."""
    reps = -(-count // len(pattern))
    return np.array(list(pattern) * reps, dtype=np.uint8)[:count]


def corner_zone(lanes, preamble_len=200):
    """The default zone with every detector field at 0."""
    zone = default_zone(lanes, preamble_len)
    zone["det_level"] = [0] * 8
    return zone


class Read:
    """One read sector behind its own lead-in, played from its own waveform.

    Positions of asperities, defects and tones are in bits from the first
    preamble bit. marks_flipped names the sync marks (1, 2) whose bits are
    inverted in the waveform, data_bits replaces the data field, and
    sector_cut keeps only that many bits of the sector, the gate falling soon
    after them.
    """

    def __init__(self, cfg, zone, glb, zone_index, seed, pw50=2.5, snr_db=SECTOR_SNR_DB,
                 freq_ppm=0.0, asperities=(), asymmetry=0.0, marks_flipped=(), data_bits=None,
                 burst=None, phase=0, lead_clocks=48, sector_cut=None):
        self.cfg, self.zone, self.glb, self.zone_index = cfg, zone, glb, zone_index
        lanes = cfg["lanes"]
        rng = np.random.default_rng(seed)
        self.host_words = code.random_host_words(rng)
        sector = code.sector_bits(self.host_words, zone, glb).astype(np.uint8)
        n = glb["sm_len"]
        self.sm1_at = zone["preamble_len"]
        self.sm2_at = self.sm1_at + n + zone["gap_len"]
        self.data_at = self.sm2_at + n
        for mark in marks_flipped:
            where = self.sm1_at if mark == 1 else self.sm2_at
            sector[where:where + n] ^= 1
        if data_bits is not None:
            sector[self.data_at:self.data_at + len(data_bits)] = data_bits
        if sector_cut is not None:
            sector = sector[:sector_cut]
        self.start_bit = 16
        self.lead_bits = self.start_bit + lanes * lead_clocks
        lead = rng.integers(0, 2, self.lead_bits)
        tail = rng.integers(0, 2, TAIL_CLOCKS * lanes)
        bits = np.concatenate([lead, sector, tail])
        self.sector_bits = sector.size
        shifted = [(self.lead_bits + start, ratio, rise, decay)
                   for start, ratio, rise, decay in asperities]
        self.wave = waveform.make(bits, pw50, snr_db, gain_ref=zone["gain_init"],
                                  freq_ppm=freq_ppm, asperities=shifted, asymmetry=asymmetry,
                                  burst=None if burst is None else
                                  (self.lead_bits + burst[0], burst[1], burst[2]), seed=seed)
        self.phase_offset = 128 * self.start_bit + phase
        self.preamble_offset = lead_clocks + 1
        self.gate_offset = self.preamble_offset + (sector.size + lanes - 1) // lanes + GATE_HOLD
        self.play_clocks = (bits.size - self.start_bit) // lanes


class Plan:
    """Reads and commits of one scenario, laid out in clocks from the first play."""

    def __init__(self, cfg, zone, glb, zone_index):
        self.cfg, self.zone, self.glb, self.zone_index = cfg, zone, glb, zone_index
        self.reads = []
        self.commits = []
        self.clock = 0
        self.extra_entries = []

    def read(self, read):
        read.play_clock = self.clock
        read.gate_rise = self.clock + read.preamble_offset
        read.gate_fall = self.clock + read.gate_offset
        self.reads.append(read)
        self.clock += read.play_clocks + PLAY_MARGIN

    def commit(self, zone, glb, zone_index, epoch):
        """Commit another entry between two reads; the model loads it mid-window."""
        start = self.clock
        self.commits.append((start, start + COMMIT_WINDOW, zone, glb, zone_index, epoch))
        self.extra_entries.append((zone_index, zone))
        self.clock += COMMIT_WINDOW + PLAY_MARGIN

    def run(self):
        self.clocks = self.clock
        plays = [(r.play_clock, r.wave, r.phase_offset) for r in self.reads]
        gates = [(r.gate_rise, r.gate_fall) for r in self.reads]
        loads = [((start + end) // 2, zone, glb) for start, end, zone, glb, _, _ in self.commits]
        self.records, self.model = frontend.run_plan(self.cfg, self.zone, self.glb, self.clocks,
                                                     plays, gates, loads)
        return self.records


def read_capture(plan, read):
    """The capture requests of one read in the model: its beats and its closes."""
    span = plan.records[read.gate_rise:read.gate_fall + read.preamble_offset + 40]
    beats = [dict(r["cap"], clock=r["clock"]) for r in span if r["cap"]["beat"]]
    closes = [r["cap"] for r in span if r["cap"]["close"]]
    return beats, closes


def beat_samples(beats):
    """Samples and erasure flags that the beats write into the slot."""
    lanes_all = np.array([v for c in beats for v in c["cap_sample"]], dtype=np.int64)
    samples = ((lanes_all & 0x7F) ^ 0x40) - 0x40
    erasures = (lanes_all >> 7) & 1
    return samples, erasures.astype(bool)


def reload_marks(plan, captured):
    """The buffer's reload mark of each read, from which reads were captured.

    The mark goes to the first read captured after a commit (or after reset),
    and a read that is not captured hands it on to the next one.
    """
    marks = []
    pending = True
    last_play = -1
    for read, taken in zip(plan.reads, captured):
        if any(last_play < commit[0] < read.play_clock for commit in plan.commits):
            pending = True
        last_play = read.play_clock
        marks.append(bool(taken and pending))
        if taken:
            pending = False
    return marks


def sector_outcomes(plan):
    """Per read: the model's capture or close, and its expected record."""
    lanes = plan.cfg["lanes"]
    engines = 16 if lanes == 8 else 8
    expected = records.Scenario()
    outcomes = []

    # Carry the detector's running set across the reads when a zone adapts it
    adaptive = any(r.zone.get("det_np_enable", 0) or r.zone.get("det_level_adapt", 0)
                   for r in plan.reads)
    chain = backend.Backend(engines) if adaptive else None
    captures = [read_capture(plan, read) for read in plan.reads]
    marks = reload_marks(plan, [not closes for _, closes in captures])
    for index, read in enumerate(plan.reads):
        beats, closes = captures[index]
        firsts = [c for c in beats if c["first"]]
        outcome = {"beats": len(beats), "sm2_framed": 0, "reason": None}
        if closes:
            # A read framed by SM2 keeps the flag when it closes before the capture ends
            framed = firsts[0]["sm2_framed"] if firsts else 0
            outcome.update(reason=closes[0]["reason"], sm2_framed=framed)
            expected.missed(read.zone_index, closes[0]["reason"], sm2_framed=bool(framed))
        elif firsts and beats[-1]["last"]:
            samples, erasures = beat_samples(beats)
            zone, glb = read.zone, read.glb
            if chain is not None:
                desc = backend.descriptor(zone, glb, read.zone_index, marks[index])
                result = chain.sector(samples, erasures, desc, index % 3)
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
                           runs=[h["local_iters"] for h in result["history"]])
        else:
            raise VectorError(f"read at clock {read.play_clock} neither closed nor captured")
        outcomes.append(outcome)
    return outcomes, expected


def write_plan_scenario(out, plan, name):
    """Run a plan in the model and write its scenario folder for one build."""
    lanes = plan.cfg["lanes"]
    build = "large" if lanes == 8 else "small"
    folder = out / name
    folder.mkdir(parents=True, exist_ok=True)
    plan.run()
    outcomes, expected = sector_outcomes(plan)
    plan.expected = expected
    for index, outcome in enumerate(outcomes):
        print(f"top_vectors: {name} {build}: read {index}: {outcome}", flush=True)

    # Waveforms and the plan of plays, gates and commits
    lines = []
    for index, read in enumerate(plan.reads):
        wave_name = f"wave_{build}_{index}.hex"
        waveform.write_hex(folder / wave_name, read.wave)
        lines.append(f"P {read.play_clock} {wave_name} {read.wave.size} {read.phase_offset}")
        lines.append(f"G {read.gate_rise} {read.gate_fall}")
    for index, (start, end, zone, glb, zone_index, epoch) in enumerate(plan.commits):
        script = f"commit_{build}_{index}.txt"
        status = regmap.STATUS_VALID | zone_index | (epoch << 12)
        mask = regmap.STATUS_VALID | regmap.STATUS_BUSY | 0x1F | (0xF << 12)
        (folder / script).write_text(
            f"W {regmap.ZONE_SEL:03x} {zone_index:08x}\n"
            f"P {regmap.ZONE_STATUS:03x} {status:08x} {mask:08x} {regmap.POLL_LIMIT}\n")
        lines.append(f"A {start} {end} {script}")
    (folder / f"plan_{build}.txt").write_text("\n".join(lines) + "\n")

    write_loop(folder / f"loop_{build}.txt", plan.records)
    expected.write(folder / f"records_{build}.txt")
    write_zone(folder / f"zone_{build}.txt", plan.zone, plan.glb)

    # Write every entry first, then commit the first zone
    script = []
    for zone_index, zone in plan.extra_entries:
        base = regmap.ZONE_BASE + regmap.ZONE_STRIDE * zone_index
        for w, word in enumerate(regmap.zone_words(zone)):
            script.append(f"W {base + 4 * w:03x} {word:08x}")
    script += regmap.commit_zone(plan.zone_index, plan.zone, plan.glb, lanes)
    (folder / f"apb_{build}.txt").write_text("\n".join(script) + "\n")
    first = plan.reads[0]
    with open(folder / f"meta_{build}.txt", "w") as handle:
        handle.write(f"{first.wave.size} {first.phase_offset} {plan.clocks} {first.gate_rise} "
                     f"{first.gate_fall} 400000 1 {first.gate_rise}\n")
    return outcomes


def write_loop(path, model_records):
    with open(path, "w") as handle:
        for r in model_records:
            c = r["cap"]
            k = r["ctl"]
            ref_mask = sum(v << lane for lane, v in enumerate(r["ref_valid"]))
            fields = [r["fe_phase"], r["fe_gain"], r["fe_pole"], c["open"], c["beat"],
                      c["first"], c["last"], c["close"], c["reason"], c["sm2_framed"],
                      k.locked, k.gate, k.start, k.data_field, k.restore, ref_mask]
            fields += [v & 0xFF for v in c["cap_sample"]]
            handle.write(" ".join(str(v) for v in fields) + "\n")
