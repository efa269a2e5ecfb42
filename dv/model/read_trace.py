#!/usr/bin/env python3
"""Trace the sync search of one read of the asperity scenario at 21 dB, model only.

Usage: read_trace.py [--build B] [--read N] [--seed S ..] [--seeds K] [--trained-taps]
                     [--pr4-taps] [--fresh] [--set NAME=VALUE ..] [--glb NAME=VALUE ..]
"""

import argparse
import copy
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_model, asperity_21db_vectors, asperity_vectors, code  # noqa: E402
from model import eq_model, frontend, sync_reads, top_21db_vectors, top_vectors  # noqa: E402

BUILDS = {"large": eq_model.LARGE, "small": eq_model.SMALL}
# Clocks from the gate rise by which a read has taken its marks or timed out
SYNC_CLOCKS = 450
# Bits after SM2's place that the recount of hits still covers, and the hits printed
HIT_REACH = 200
SHOWN_HITS = 8

STATE = {}


def scenario_seed(cfg, index):
    return asperity_vectors.SEED + 10 * index + cfg["lanes"]


def scenario_plan(cfg):
    """The reads of top_asperity_21db, laid out as its vector script lays them out."""
    lanes = cfg["lanes"]
    zone, glb = asperity_vectors.asperity_zone(lanes), asperity_vectors.asperity_glb()
    zone.update(asperity_21db_vectors.detector_zone(lanes))
    plan = top_vectors.Plan(cfg, zone, glb, asperity_vectors.ZONE_INDEX)
    cases = asperity_vectors.cases(zone, glb)
    for index, (_, start, (ratio, rise, decay), _) in enumerate(cases):
        plan.read(top_vectors.Read(cfg, zone, glb, asperity_vectors.ZONE_INDEX,
                                   scenario_seed(cfg, index),
                                   snr_db=top_21db_vectors.SNR_DB,
                                   asperities=[(start, ratio, rise, decay)]))
        if index + 1 < len(cases):
            plan.clock += asperity_21db_vectors.SETTLE_CLOCKS
    return plan


def gate(plan, t):
    return int(any(r.gate_rise <= t < r.gate_fall for r in plan.reads))


def state_before(plan, index):
    """The model just before the play clock of read index."""
    first = plan.reads[0]
    model = frontend.ReadFrontEnd(plan.cfg, plan.zone, plan.glb, first.wave, first.phase_offset)
    starts = {r.play_clock: (r.wave, r.phase_offset) for r in plan.reads}
    for t in range(-frontend.LEAD_CLOCKS, plan.reads[index].play_clock):
        model.step(gate(plan, t), set_load=(t == -frontend.LEAD_CLOCKS), play=starts.get(t))
    return model


def written_bits(read, seed):
    """The bits that Read played, drawn again from its seed."""
    rng = np.random.default_rng(seed)
    host_words = code.random_host_words(rng)
    sector = code.sector_bits(host_words, read.zone, read.glb).astype(np.uint8)
    lead = rng.integers(0, 2, read.lead_bits)
    tail = rng.integers(0, 2, top_vectors.TAIL_CLOCKS * read.cfg["lanes"])
    return np.concatenate([lead, sector, tail]).astype(np.uint8)


def window_errors(samples, marks, end, exp, margin):
    """Error count of the window that ends at sample end, as the sync search counts it."""
    return sum(int(bool(marks[end - j]) or abs(int(samples[end - j]) - exp[j]) > margin)
               for j in range(len(exp)))


def flatten(records):
    """Eq outputs one sample a row, with each sample's clock and the sequencer's state."""
    first, samples, levels, marks, clocks, states = {}, [], [], [], [], []
    state = None
    for r in records:
        lanes = len(r["eq"]["eq_sample"])
        if r["eq"]["eq_valid"]:
            first[r["clock"]] = len(samples)
            samples += r["eq"]["eq_sample"]
            levels += r["eq"]["eq_level"]
            marks += [int(bool(x)) for x in r["eq"]["eq_erasure"]]
            clocks += [r["clock"]] * lanes
            states += [state] * lanes
        state = r["state"]
    return first, np.array(samples), np.array(levels), np.array(marks), clocks, states


def trace(records, model, read, bits):
    """Figures of one read's sync search, in bits from each mark's place."""
    zone, glb = model.zone, model.glb
    lanes = read.cfg["lanes"]
    n = glb["sm_len"]
    first, samples, decided, marks, clocks, states = flatten(records)
    want = sync_reads.target_levels(zone, bits)
    sm1_end = read.lead_bits + read.sm1_at + n - 1
    sm2_end = read.lead_bits + read.sm2_at + n - 1

    # Align the samples to the written bits by the decided levels over the marks and the gap
    span = np.arange(sm1_end - n + 1, sm2_end + 1)
    best = max((int(np.sum(decided[span + s] == want[span])), s)
               for s in range(-int(span[0]), samples.size - int(span[-1]) - 1))
    shift = best[1]
    ends = {1: sm1_end + shift, 2: sm2_end + shift}
    exp = {k: acq_model.mark_expectation(zone, glb, k) for k in (1, 2)}
    margin, tol = zone["sync_margin"], zone["sync_tol"]
    out = {"alignment": f"{best[0]} of {span.size}", "sync_tol": tol}

    # Count, error RMS, marks and codes at each mark's place
    by_clock = {r["clock"]: r for r in records}
    for k, bit_end in ((1, sm1_end), (2, sm2_end)):
        e = ends[k]
        out[f"sm{k}_counts"] = [window_errors(samples, marks, e + d, exp[k], margin)
                                for d in range(-3, 4)]
        error = samples[e - n + 1:e + 1] - want[bit_end - n + 1:bit_end + 1]
        out[f"sm{k}_rms"] = float(np.sqrt(np.mean(error ** 2)))
        out[f"sm{k}_beyond"] = [int(v) for v in error if abs(v) > margin]
        out[f"sm{k}_marked"] = int(marks[e - n - 1:e + 1].sum())
        r = by_clock[clocks[e]]
        out[f"sm{k}_gain_phase_pole"] = (r["fe_gain"], r["fe_phase"], r["fe_pole"])
    out["marked_to_sm2"] = int(marks[:ends[2] + 1].sum())
    out["expected_ok"] = all(list(want[end - np.arange(n)]) == exp[k]
                             for k, end in ((1, sm1_end), (2, sm2_end)))

    # Start, lock and the first asperity clock, from the gate rise
    def after_gate(name):
        hit = [r["clock"] for r in records if name(r)]
        return hit[0] - read.gate_rise if hit else None

    out["start"] = after_gate(lambda r: r["ctl"].start)
    out["lock"] = after_gate(lambda r: r["ctl"].locked)
    lock_clock = None if out["lock"] is None else out["lock"] + read.gate_rise
    out["lock_bit"] = (first[lock_clock] - shift - read.lead_bits
                       if lock_clock in first else None)
    out["ta_active_from"] = after_gate(lambda r: r["ta_active"])

    # What the search took, in bits from each mark's place
    record = model.acq.sync_record
    offset = model.acq.clock - model.clock

    def bit_of(position):
        return first[position // lanes - offset] + position % lanes - shift

    out["found"] = None
    if record is not None:
        out["found"] = record["mark"]
        out["found_sm1"] = None if record["sm1"] is None else bit_of(record["sm1"]) - sm1_end
        out["found_sm2"] = None if record["sm2"] is None else bit_of(record["sm2"]) - sm2_end
        out["data_offset"] = bit_of(record["start"]) - (sm2_end + 1)

        # Recount SM2's window where the SM1 that was taken puts it
        if record["sm1"] is not None:
            e = ends[1] + out["found_sm1"] + zone["gap_len"] + n
            if e + 2 < samples.size:
                out["sm2_window_counts"] = [window_errors(samples, marks, e + d, exp[2], margin)
                                            for d in range(-2, 3)]

    # Recount every window that ends in a SEARCH clock
    hits = []
    for e in range(n + 2, min(samples.size - 1, ends[2] + HIT_REACH) + 1):
        if states[e] != acq_model.SEARCH:
            continue
        for k in (1, 2):
            count = window_errors(samples, marks, e, exp[k], margin)
            if count <= tol:
                hits.append((k, e - ends[k], count))
    out["hits"] = hits[:SHOWN_HITS]
    return out


def set_taps(model, taps, count):
    acc = [v << eq_model.ACC_FRAC for v in taps[:count]]
    model.eq.acc = list(acc)
    model.eq.saved = list(acc)


def start_worker(build, index):
    cfg = BUILDS[build]
    plan = scenario_plan(cfg)
    STATE.update(cfg=cfg, plan=plan, index=index, model=state_before(plan, index),
                 trained=sync_reads.acquisition_taps(cfg))


def play(job):
    """One read on its own seed, with the zone, global and tap changes of the job."""
    seed, zone_set, glb_set, taps, fresh = job
    cfg, plan, index = STATE["cfg"], STATE["plan"], STATE["index"]
    model = copy.deepcopy(STATE["model"])
    zone = dict(model.zone, **zone_set)
    glb = dict(model.glb, **glb_set)
    old = plan.reads[index]
    _, start, (ratio, rise, decay), _ = asperity_vectors.cases(zone, glb)[index]
    read = top_vectors.Read(cfg, zone, glb, plan.zone_index, seed,
                            snr_db=top_21db_vectors.SNR_DB,
                            asperities=[(start, ratio, rise, decay)])
    read.play_clock, read.gate_rise = old.play_clock, old.gate_rise
    read.gate_fall = old.play_clock + read.gate_offset
    taps = STATE["trained"] if taps == "trained" else taps

    # Load the zone just before the play for a read without the earlier reads' state
    if fresh:
        model = frontend.ReadFrontEnd(cfg, zone, glb, read.wave, read.phase_offset)
        for t in range(read.play_clock - frontend.LEAD_CLOCKS, read.play_clock):
            model.clock = t
            model.step(0, set_load=(t == read.play_clock - frontend.LEAD_CLOCKS))
    model.zone, model.glb = zone, glb
    if taps is not None:
        set_taps(model, taps, cfg["taps"])

    records = []
    for t in range(read.play_clock, read.gate_rise + SYNC_CLOCKS):
        records.append(model.step(int(read.gate_rise <= t < read.gate_fall),
                                  play=(read.wave, read.phase_offset)
                                  if t == read.play_clock else None))
    out = trace(records, model, read, written_bits(read, seed))
    out["seed"] = seed
    out["taps_at_gate_rise"] = [a >> eq_model.ACC_FRAC for a in model.eq.saved]
    return out


def line(out):
    found = "nothing found" if out["found"] is None else (
        f"took SM{out['found']} (SM1 at {out['found_sm1']}, SM2 at {out['found_sm2']}, data "
        f"field at {out['data_offset']})")
    return (f"seed {out['seed']}: SM1 count {out['sm1_counts'][3]} (-3..+3 {out['sm1_counts']}), "
            f"SM2 count {out['sm2_counts'][3]} (-3..+3 {out['sm2_counts']}), error rms "
            f"{out['sm1_rms']:.2f} and {out['sm2_rms']:.2f}, lock {out['lock']} clocks after the "
            f"gate rise (bit {out['lock_bit']}), {found}")


def classify(out):
    at_place = out["found"] == 1 and abs(out["found_sm1"]) <= 2
    placed = out["found"] is not None and out["data_offset"] == 0
    return at_place, placed


def parse_fields(items):
    fields = {}
    for item in items:
        name, value = item.split("=")
        fields[name] = int(value)
    return fields


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--read", type=int, default=4, help="read of the scenario, from 0")
    parser.add_argument("--seed", type=int, nargs="*", default=[],
                        help="waveform seeds to trace, by default the scenario's")
    parser.add_argument("--seeds", type=int, default=0,
                        help="seeds after the last traced one whose misses are counted")
    parser.add_argument("--trained-taps", action="store_true",
                        help="start the read from the taps of the training sector")
    parser.add_argument("--pr4-taps", action="store_true",
                        help="start the read from the default zone's PR4 taps")
    parser.add_argument("--fresh", action="store_true",
                        help="load the zone before the read instead of keeping the state")
    parser.add_argument("--set", nargs="*", default=[], metavar="NAME=VALUE",
                        help="zone fields to change; gain_init takes effect only with --fresh")
    parser.add_argument("--glb", nargs="*", default=[], metavar="NAME=VALUE",
                        help="global fields to change")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    # Prepare the scenario's state in each worker
    print(f"read_trace: {args.build} build, read {args.read}: playing the reads before it",
          flush=True)
    taps = "trained" if args.trained_taps else (
        list(top_vectors.default_zone(BUILDS[args.build]["lanes"])["tap_init"])
        if args.pr4_taps else None)
    zone_set, glb_set = parse_fields(args.set), parse_fields(args.glb)
    traced = args.seed or [scenario_seed(BUILDS[args.build], args.read)]
    jobs = [(s, zone_set, glb_set, taps, args.fresh)
            for s in traced + [traced[-1] + 1 + k for k in range(args.seeds)]]
    started = time.time()
    results = []
    with multiprocessing.Pool(args.jobs, initializer=start_worker,
                              initargs=(args.build, args.read)) as pool:
        for done, out in enumerate(pool.imap(play, jobs)):
            results.append(out)
            if done < len(traced):
                for name, value in out.items():
                    print(f"read_trace:   {name}: {value}", flush=True)
            print(f"read_trace: {line(out)} ({time.time() - started:.0f} s)", flush=True)

    # Count the other seeds' outcomes
    others = results[len(traced):]
    if others:
        missed = sum(not classify(o)[0] for o in others)
        wrong = sum(not classify(o)[1] for o in others)
        framed2 = sum(o["found"] == 2 and o["data_offset"] == 0 for o in others)
        neither = sum(min(o["sm1_counts"][1:6]) > o["sync_tol"]
                      and min(o["sm2_counts"][1:6]) > o["sync_tol"] for o in others)
        rms = np.median([o["sm1_rms"] for o in others])
        print(f"read_trace: {len(others)} other seeds: SM1 missed at its place {missed}, "
              f"framed by SM2 {framed2}, data field placed wrongly or not at all {wrong}, "
              f"no window within 2 bits of either place at sync_tol {neither}, "
              f"median SM1 error rms {rms:.2f}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
