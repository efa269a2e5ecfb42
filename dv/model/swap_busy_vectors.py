#!/usr/bin/env python3
"""Vectors for a zone swap while sectors of the old zone still iterate."""

import functools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (backend, code, det_model, ldpc_model, records, schedule,  # noqa: E402
                   top_vectors, zone_vectors)

NAME = "swap_busy"
SEED = 9800
OLD = zone_vectors.SWAP_FROM
NEW, NEW_PPM = zone_vectors.TOP
OLD_ITER_GLOBAL = schedule.ITER_GLOBAL
OLD_READS = 3

# With three slots a second hard sector of the old zone would be reclaimed by
# the captures of the new zone, so the small build reads only the last one at 20 dB
OLD_SNR_DB = {"large": (21.0, 20.0, 20.0), "small": (22.0, 22.0, 20.0)}
NEW_SNR_DB = (22.0, 22.0, 22.0)

# Clocks that the skipped read's gate stays up after SM2's window has closed
TIMEOUT_SLACK = 200

# Pass and run lengths from the detector and decoder chapters
DET_PASS_EXTRA = 121
RUN_LOAD = 299
RUN_ITER = 590

# The sink takes a word in 80 % of the 180 MHz host clocks
HOST_MHZ = 144

# Every overlap must hold by this many clocks, so that a few clocks of
# difference between the design and the replay cannot undo it
MARGIN = 500


class Sector:
    """A captured read with what the back end needs of it."""

    def __init__(self, index, read, beats, reload):
        self.index = index
        self.read = read
        self.first_beat = beats[0]["clock"]
        self.samples, self.erasures = top_vectors.beat_samples(beats)
        self.sm2_framed = bool(beats[0]["sm2_framed"])
        self.desc = backend.descriptor(read.zone, read.glb, read.zone_index, reload)


class Timeline(schedule.Replay):
    """The buffer's grants over the captured sectors, each run as long as in the model."""

    def __init__(self, build, lanes, engines, sectors, runs):
        det_pass = engines + code.CODE_BITS // engines + DET_PASS_EXTRA
        super().__init__(build, "lend", [len(r) for r in runs], host_mhz=HOST_MHZ,
                         det_pass=det_pass, capture=code.SLOT_BITS // lanes)
        for replayed, sector in zip(self.sectors, sectors):
            replayed.capture = sector.first_beat
        self.lengths = [[RUN_LOAD + RUN_ITER * local for local in r] for r in runs]

    def run_clocks(self, sector):
        return self.lengths[sector.seq][len(sector.runs) - 1]


def iterate_in_order(timeline, sectors, engines, fault=None):
    """Run the passes in the order the timeline starts them, each with its decoder run.

    fault "no_reload" drops the reload mark of the new zone's sectors, so the
    running set is never reloaded. fault "running_set" gives every later pass
    that starts after a reload the running set in place of its slot copy. A
    sector that a fault leaves unfinished takes its further passes at the end.
    """
    det = det_model.DetectorSet(engines)
    order = sorted((span[0], replayed.seq, g)
                   for replayed in timeline.sectors for g, span in enumerate(replayed.passes))
    states = [{"prior": np.zeros(code.CODE_BITS, dtype=np.int64), "history": [],
               "done": False, "sums_applied": False, "loads": 0} for _ in sectors]

    def one_pass(position, g):
        sector, state = sectors[position], states[position]
        slot = timeline.sectors[position].slot
        desc = dict(sector.desc, global_iter=g)
        if fault == "no_reload" and sector.read.zone_index == NEW:
            desc.update(reload=0)
        if fault == "running_set" and g > 0 and det.loads != state["loads"]:
            det.copies[slot] = det._source()
        chn, applied = det.run_pass(sector.samples, sector.erasures, state["prior"], desc, slot)
        if g == 0:
            state["loads"] = det.loads
        result = ldpc_model.decode(chn.reshape(code.BLOCK_COLS, code.CIRC), desc["iter_local"],
                                   desc["ldpc_offset"])
        if g == 0:
            state["sums_applied"] = applied
        state["history"].append(result)
        state["prior"] = result["ext"].reshape(-1)
        bound = max(int(desc["iter_global"]), 1)
        state["done"] = bool(result["converged"]) or len(state["history"]) >= bound

    for _, position, g in order:
        if not states[position]["done"]:
            one_pass(position, g)
    for position, state in enumerate(states):
        while not state["done"]:
            one_pass(position, len(state["history"]))

    results = []
    for state in states:
        last = state["history"][-1]
        results.append({"info": last["decisions"].reshape(-1).astype(np.uint8),
                        "converged": bool(last["converged"]),
                        "global_iters": len(state["history"]),
                        "local_iters": last["local_iters"],
                        "sums_applied": bool(state["sums_applied"])})
    return results


def record_of(sector, result):
    # Every gate of the plan is accepted, so the sequence number is the read's index
    return records.decoded(sector.index, sector.read.zone_index, None, result,
                           sm2_framed=sector.sm2_framed)


def same_record(a, b):
    return a.status() == b.status() and np.array_equal(a.words, b.words)


def span_text(spans):
    return " ".join(f"{start}-{end}" for start, end in spans)


def build_plan(cfg, build_name, old_snr=None, new_snr=NEW_SNR_DB):
    lanes = cfg["lanes"]
    old_snr = OLD_SNR_DB[build_name] if old_snr is None else old_snr
    glb, first, second = zone_vectors.swap_zones(lanes)
    old = zone_vectors.detector_on(first)
    old["iter_global"] = OLD_ITER_GLOBAL
    new = zone_vectors.detector_on(second)
    plan = top_vectors.Plan(cfg, old, glb, OLD)
    for k, snr in enumerate(old_snr):
        plan.read(top_vectors.Read(cfg, old, glb, OLD, SEED + 16 * k + lanes, snr_db=snr))
    plan.commit(new, glb, NEW, epoch=2)

    # The first read of the new zone has both marks inverted and ends soon after SM2's window
    cut = (new["preamble_len"] + 2 * glb["sm_len"] + new["gap_len"] + new["sync_window"]
           + TIMEOUT_SLACK * lanes)
    for k, snr in enumerate(new_snr):
        plan.read(top_vectors.Read(cfg, new, glb, NEW, SEED + 16 * (OLD_READS + k) + lanes,
                                   snr_db=snr, freq_ppm=NEW_PPM,
                                   marks_flipped=(1, 2) if k == 0 else (),
                                   sector_cut=cut if k == 0 else None))
    return plan


def build(args, old_snr=None, new_snr=NEW_SNR_DB):
    out, cfg = args
    lanes = cfg["lanes"]
    build_name = "large" if lanes == 8 else "small"
    engines = 16 if lanes == 8 else 8
    tag = f"{NAME} {build_name}"

    def log(text):
        print(f"swap_busy_vectors: {tag}: {text}", flush=True)

    def fail(text):
        raise top_vectors.VectorError(f"{tag}: {text}")

    plan = build_plan(cfg, build_name, old_snr, new_snr)
    outcomes = top_vectors.write_plan_scenario(out, plan, NAME)

    # Check the reads themselves
    skipped = OLD_READS
    for index, outcome in enumerate(outcomes):
        if index == skipped:
            if outcome["reason"] != records.END_SYNC_TIMEOUT:
                fail(f"read {index} is not ended by a sync timeout")
        elif not outcome.get("decoded"):
            fail(f"read {index} does not decode")

    # Replay the buffer's schedule over the captured sectors
    sectors = []
    runs = []
    captures = [top_vectors.read_capture(plan, read) for read in plan.reads]
    marks = top_vectors.reload_marks(plan, [not closes for _, closes in captures])
    for index, read in enumerate(plan.reads):
        beats, closes = captures[index]
        if closes:
            continue
        sectors.append(Sector(index, read, beats, marks[index]))
        runs.append(outcomes[index]["runs"])
    timeline = Timeline(build_name, lanes, engines, sectors, runs).replay()
    for replayed, sector in zip(timeline.sectors, sectors):
        log(f"read {sector.index} zone {sector.read.zone_index} slot {replayed.slot}: "
            f"first beat {replayed.capture}, passes {span_text(replayed.passes)}, "
            f"runs {span_text(replayed.runs)}, {replayed.outcome} at {replayed.done}")
    if timeline.reclaims or timeline.dropped or any(s.outcome != "ok" for s in timeline.sectors):
        fail("the schedule reclaims or refuses a sector")

    # Let no record leave before its sector can have finished in the replay
    with open(out / NAME / f"plan_{build_name}.txt", "a") as handle:
        for replayed, sector in zip(timeline.sectors, sectors):
            handle.write(f"E {sector.index} {replayed.done - MARGIN}\n")

    # Find the sectors of the old zone that iterate across the whole commit window
    commit_start, commit_end = plan.commits[0][:2]
    old_sectors = [(r, s) for r, s in zip(timeline.sectors, sectors)
                   if s.read.zone_index == OLD]
    busy = [s.index for r, s in old_sectors
            if r.capture < commit_start and r.done > commit_end + MARGIN]
    log(f"zone {NEW} committed in clocks {commit_start}-{commit_end}; zone {OLD} still "
        f"iterating: " + (", ".join(f"read {i}" for i in busy) or "none"))
    log(f"read {skipped} (zone {NEW}) is not captured: sync timeout")
    if not busy:
        fail("no sector of the old zone iterates across the commit")

    # Find the later passes of the old zone that start after the reload
    first_new = next(r for r, s in zip(timeline.sectors, sectors) if s.read.zone_index == NEW)
    reload_at = first_new.passes[0][0]
    late = [(s.index, p, r.runs[p - 1][1] + 1) for r, s in old_sectors
            for p in range(1, len(r.passes)) if r.passes[p][0] > reload_at]
    log(f"read {sectors[first_new.seq].index} reloads the running set at clock {reload_at}; "
        f"later passes of zone {OLD} after it: "
        + (", ".join(f"read {i} pass {p + 1} (ready at {ready})" for i, p, ready in late)
           or "none"))

    # With fewer than four slots a later pass that becomes ready during the capture of the
    # reloading sector is held back until that sector's first pass, unless a pass ends in
    # between, so it counts as after the reload when it is ready MARGIN clocks into the capture
    held_from = first_new.capture if len(timeline.slots) < 4 else reload_at
    pass_ends = [span[1] for r in timeline.sectors for span in r.passes]

    def after_reload(ready):
        if ready >= reload_at + MARGIN:
            return True
        return (ready >= held_from + MARGIN
                and not any(ready - MARGIN <= end < reload_at for end in pass_ends))

    if not any(after_reload(ready) for _, _, ready in late):
        fail(f"no later pass of the old zone is ready {MARGIN} clocks after the reload "
             f"or held back until it")

    # Check that the replayed order gives the records of the sector order
    written = [rec for rec in plan.expected.records if rec.has_data]
    if len(written) != len(sectors):
        fail("the records do not match the captured reads")
    in_order = [record_of(s, r) for s, r in zip(sectors, iterate_in_order(timeline, sectors,
                                                                         engines))]
    for sector, rec, want in zip(sectors, in_order, written):
        if not same_record(rec, want):
            fail(f"read {sector.index} ends differently in the order of the schedule")

    # Check that each fault changes a record of its zone, so that the test would see it
    for fault, zone_index in (("no_reload", NEW), ("running_set", OLD)):
        faulty = iterate_in_order(timeline, sectors, engines, fault)
        changed = [s for s, r, want in zip(sectors, faulty, in_order)
                   if not same_record(record_of(s, r), want)]
        log(f"the fault {fault} would change the records of reads "
            f"{', '.join(str(s.index) for s in changed) or 'none'}")
        if not any(s.read.zone_index == zone_index for s in changed):
            fail(f"the fault {fault} changes no record of zone {zone_index}")
    return build_name, {NAME: [NAME]}


def main(old_snr=None, new_snr=NEW_SNR_DB, tag="swap_busy_vectors"):
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, functools.partial(build, old_snr=old_snr, new_snr=new_snr), [],
                           tag)


if __name__ == "__main__":
    main()
