#!/usr/bin/env python3
"""Sync-mark reads in the closed-loop model at PW50/T 2.5 and 21 dB.

Usage: sync_reads.py [--reads N] [--jobs N] [--builds large,small] [--taps trained,pr4]
Each read plays a lead-in, the preamble, both 16-bit marks, the gap and the first
data bits at one of the acquisition sweep's phases and gain errors, and the
model runs until the first beats of the data field. A read is counted when it
misses SM1, misses both marks or places its data field wrongly. The zone taps
of the acquisition figure are held to the targets; the default zone's PR4 taps
are only reported.
"""

import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_vectors, code, eq_model, frontend, top_vectors, waveform  # noqa: E402

PW50 = acq_vectors.PW50
SNR_DB = acq_vectors.SNR_DB
PREAMBLE_BITS = acq_vectors.PREAMBLE_BITS
BASE_SEED = 31000
START_BIT = 16
LEAD_CLOCKS = 48
DATA_BITS = 512
# Data bits compared with the first beats, and the shifts tried against them
CHECK_BITS = 256
CHECK_SHIFTS = 6
TAIL_CLOCKS = 64
# Mean distance of the captured samples from the written levels above which the data field
# is taken as farther off than CHECK_SHIFTS, reported as FAR
FAR_COST = 8.0
FAR = 99

# Targets over 1,000 reads of each build with the taps of the acquisition figure
LIMIT_SM1_MISSED = 10
LIMIT_BOTH_MISSED = 0
LIMIT_MISPLACED = 0

BUILDS = {"large": eq_model.LARGE, "small": eq_model.SMALL}


def sweep_points(phases=16):
    """The acquisition sweep's points: every 1/16 bit of phase at -6 and +6 dB."""
    return [(p * 128 // phases, g) for g in (-6.0, 6.0) for p in range(phases)]


def acquisition_taps(cfg):
    """Zone taps of the acquisition figure: Wiener taps of the training sector of this build."""
    training = top_vectors.Scenario(cfg, acq_vectors.TRAINING_SEED, pw50=PW50, snr_db=SNR_DB,
                                    preamble_len=PREAMBLE_BITS)
    return acq_vectors.eq_target.training_taps(cfg, training)


def target_levels(zone, bits):
    """Target level of every bit, from the bit and the two before it."""
    g = (zone["g0"], zone["g1"], zone["g2"])
    b = [int(v) for v in bits]
    return np.array([0, 0] + [eq_model.target_level(*g, (b[k - 2], b[k - 1], b[k]))
                              for k in range(2, len(b))], dtype=np.int64)


class SyncRead:
    """One read from the lead-in to the first data bits, behind the default lead of a sector."""

    def __init__(self, cfg, zone, glb, seed, phase, gain_error_db, snr_db=SNR_DB, pw50=PW50):
        self.cfg, self.zone, self.glb = cfg, zone, glb
        self.seed, self.phase, self.gain_error_db = seed, phase, gain_error_db
        lanes = cfg["lanes"]
        n = glb["sm_len"]
        rng = np.random.default_rng(seed)
        lead = rng.integers(0, 2, START_BIT + lanes * LEAD_CLOCKS)
        data = rng.integers(0, 2, DATA_BITS)
        tail = rng.integers(0, 2, TAIL_CLOCKS * lanes)
        sector = np.concatenate([code.tone(zone["preamble_len"]), code.mark_bits(glb["sm1"], n),
                                 code.prbs7(zone["gap_len"]), code.mark_bits(glb["sm2"], n),
                                 data])
        self.bits = np.concatenate([lead, sector, tail]).astype(np.uint8)
        self.sm1_end = lead.size + zone["preamble_len"] + n - 1
        self.sm2_end = self.sm1_end + zone["gap_len"] + n
        self.data_at = self.sm2_end + 1
        self.levels = target_levels(zone, self.bits)
        self.wave = waveform.make(self.bits, pw50, snr_db, gain_ref=zone["gain_init"],
                                  gain_error_db=gain_error_db, seed=seed)
        self.phase_offset = 128 * START_BIT + phase
        self.gate_rise = LEAD_CLOCKS + 1
        self.clocks = self.gate_rise + (self.data_at - lead.size + CHECK_BITS) // lanes + 24

    def run(self):
        self.records, self.model = frontend.run(self.cfg, self.zone, self.glb, self.wave,
                                                self.phase_offset, self.gate_rise,
                                                self.clocks + 1, self.clocks)
        lanes = self.cfg["lanes"]

        # Flatten the eq outputs and note the sample index of each eq clock
        self.first_sample = {}
        samples, decided = [], []
        for r in self.records:
            if r["eq"]["eq_valid"]:
                self.first_sample[r["clock"]] = len(samples)
                samples += r["eq"]["eq_sample"]
                decided += r["eq"]["eq_level"]
        self.samples = np.array(samples, dtype=np.int64)
        self.decided = np.array(decided, dtype=np.int64)
        self.shift = self.alignment()

        # Capture: the samples of the beats and the flag of the first one
        beats = [r["cap"] for r in self.records if r["cap"]["beat"]]
        self.sm2_framed = beats[0]["sm2_framed"] if beats else None
        captured = [v for c in beats for v in c["cap_sample"]]
        self.captured = ((np.array(captured, dtype=np.int64) & 0x7F) ^ 0x40) - 0x40
        self.lanes = lanes
        return self

    def alignment(self):
        """Sample index minus bit index, from the decided levels over the marks and the gap."""
        span = np.arange(self.sm1_end - self.glb["sm_len"] + 1, self.sm2_end + 1)
        best = None
        for shift in range(-self.sm1_end, self.decided.size - self.sm2_end):
            hits = int(np.sum(self.decided[span + shift] == self.levels[span]))
            if best is None or hits > best[0]:
                best = (hits, shift)
        return best[1]

    def sample_errors(self, which):
        """Sample minus target level over one mark."""
        end = self.sm1_end if which == 1 else self.sm2_end
        span = np.arange(end - self.glb["sm_len"] + 1, end + 1)
        return self.samples[span + self.shift] - self.levels[span]

    def placement(self):
        """Shift of the captured data field against the written one, or None without beats."""
        count = min(CHECK_BITS, self.captured.size)
        if count == 0:
            return None
        want = self.levels[self.data_at - CHECK_SHIFTS:self.data_at + count + CHECK_SHIFTS]
        cost = [np.mean(np.abs(self.captured[:count]
                               - want[CHECK_SHIFTS + s:CHECK_SHIFTS + s + count]))
                for s in range(-CHECK_SHIFTS, CHECK_SHIFTS + 1)]
        # A data field placed farther off than the shifts tried matches none of them
        if min(cost) > FAR_COST:
            return FAR
        return int(np.argmin(cost)) - CHECK_SHIFTS

    def sm1_offset(self):
        """Where the search found SM1 against where it is, in bits, or None if not found."""
        found = self.model.acq.sync_record
        if found is None or found.get("sm1") is None:
            return None
        # The sequencer counts its clocks from the zone load, the records from play start
        clock = found["sm1"] // self.lanes - (self.model.acq.clock - self.model.clock)
        return self.first_sample[clock] + found["sm1"] % self.lanes - self.shift - self.sm1_end

    def outcome(self):
        placed = self.placement()
        sm1 = self.sm1_offset()
        return {"seed": self.seed, "phase": self.phase, "gain_db": self.gain_error_db,
                "sm1": sm1, "sm2_framed": self.sm2_framed, "placed": placed,
                "sm1_rms": float(np.sqrt(np.mean(self.sample_errors(1) ** 2)))}


def read_zone(cfg, taps, sync_margin=None):
    zone = top_vectors.default_zone(cfg["lanes"], PREAMBLE_BITS)
    if taps is not None:
        zone["tap_init"] = list(taps)
    if sync_margin is not None:
        zone["sync_margin"] = sync_margin
    return zone


def one_read(job):
    build, taps, index, base_seed = job
    cfg = BUILDS[build]
    points = sweep_points()
    phase, gain_db = points[index % len(points)]
    zone = read_zone(cfg, taps)
    glb = top_vectors.default_glb()
    result = SyncRead(cfg, zone, glb, base_seed + index, phase, gain_db).run().outcome()
    result["index"] = index
    return result


def classify(result):
    """SM1 missed (not found at its place), both marks missed, data field placed wrongly."""
    both = result["placed"] is None
    misplaced = result["placed"] not in (None, 0)
    sm1_missed = result["sm1"] != 0
    return sm1_missed, both, misplaced


def run_set(build, taps_name, taps, reads, jobs, base_seed):
    """Reads of one build and tap set in a pool; prints progress and returns the counts."""
    work = [(build, taps, index, base_seed) for index in range(reads)]
    counts = {"sm1_missed": 0, "sm1_off": 0, "sm2_framed": 0, "both": 0, "misplaced": 0}
    cases = []
    started = time.time()
    with multiprocessing.Pool(jobs) as pool:
        for done, result in enumerate(pool.imap_unordered(one_read, work, chunksize=4), 1):
            sm1_missed, both, misplaced = classify(result)
            counts["sm1_missed"] += sm1_missed
            counts["sm1_off"] += result["sm1"] not in (None, 0)
            counts["sm2_framed"] += bool(result["sm2_framed"])
            counts["both"] += both
            counts["misplaced"] += misplaced
            if sm1_missed or both or misplaced:
                cases.append(result)
            if done % 100 == 0 or done == reads:
                print(f"sync_reads: {build} {taps_name}: {done} of {reads} reads, SM1 missed "
                      f"{counts['sm1_missed']}, both missed {counts['both']}, misplaced "
                      f"{counts['misplaced']} ({time.time() - started:.0f} s)", flush=True)
    return counts, sorted(cases, key=lambda r: r["index"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reads", type=int, default=1000)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--taps", default="trained,pr4")
    parser.add_argument("--base-seed", type=int, default=BASE_SEED)
    args = parser.parse_args()
    glb = top_vectors.default_glb()
    failed = []
    for build in args.builds.split(","):
        cfg = BUILDS[build]
        for taps_name in args.taps.split(","):
            taps = acquisition_taps(cfg) if taps_name == "trained" else None
            zone = read_zone(cfg, taps)
            print(f"sync_reads: {build} build, {taps_name} taps {zone['tap_init'][:cfg['taps']]}, "
                  f"sm1 {glb['sm1']:#06x}, sm2 {glb['sm2']:#06x}, sync_tol {zone['sync_tol']}, "
                  f"sync_margin {zone['sync_margin']}, {args.reads} reads", flush=True)
            counts, cases = run_set(build, taps_name, taps, args.reads, args.jobs,
                                    args.base_seed)
            for case in cases:
                print(f"sync_reads: {build} {taps_name}: read {case['index']} (seed "
                      f"{case['seed']}, phase {case['phase']}, gain {case['gain_db']:+.0f} dB): "
                      f"SM1 offset {case['sm1']}, sm2_framed {case['sm2_framed']}, placement "
                      f"{case['placed']}, SM1 sample error rms {case['sm1_rms']:.2f}", flush=True)
            print(f"sync_reads: {build} {taps_name}: of {args.reads} reads, SM1 missed "
                  f"{counts['sm1_missed']} ({counts['sm1_off']} of them found off its place), "
                  f"framed by SM2 {counts['sm2_framed']}, both missed {counts['both']}, data "
                  f"field misplaced {counts['misplaced']}", flush=True)
            if taps_name == "trained":
                met = (counts["sm1_missed"] <= LIMIT_SM1_MISSED
                       and counts["both"] <= LIMIT_BOTH_MISSED
                       and counts["misplaced"] <= LIMIT_MISPLACED)
                verdict = "met" if met else "MISSED"
                print(f"sync_reads: {build}: target (SM1 missed at most {LIMIT_SM1_MISSED}, "
                      f"none missing both or misplaced) {verdict}", flush=True)
                if not met:
                    failed.append(build)
            else:
                print(f"sync_reads: {build} {taps_name}: no target stated", flush=True)
    if failed:
        print(f"sync_reads: target missed in {', '.join(failed)}")
        return 1
    print("sync_reads: target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
