#!/usr/bin/env python3
"""Lock rate against preamble_len."""

import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_model, sync_reads, top_vectors  # noqa: E402

BASE_SEED = 47000
GAIN_ERROR_DB = 6.0
PHASE_CODES = 128
REASONS = {acq_model.END_NO_TONE: "END_NO_TONE", acq_model.END_SYNC_TIMEOUT: "END_SYNC_TIMEOUT",
           acq_model.END_GATE_DROP: "END_GATE_DROP", acq_model.END_NO_ZONE: "END_NO_ZONE"}
ENDS = ("SM2 window", "SM2 window after lock", "lock_timeout", "other")


def lengths(text):
    """FIRST:LAST:STEP or a comma-separated list."""
    if ":" in text:
        first, last, step = (int(v) for v in text.split(":"))
        return list(range(first, last + 1, step))
    return [int(v) for v in text.split(",")]


def read_zone(cfg, taps, preamble_len, gap_len=None, lock_timeout=None):
    zone = sync_reads.read_zone(cfg, taps)
    zone["preamble_len"] = preamble_len
    if gap_len is not None:
        zone["gap_len"] = gap_len
    if lock_timeout is not None:
        zone["lock_timeout"] = lock_timeout
    return zone


def read_point(base_seed, lanes, preamble_len, index):
    """Waveform seed, initial phase in codes and gain error in dB of one read."""
    rng = np.random.default_rng([base_seed, lanes, preamble_len, index])
    phase = int(rng.integers(0, PHASE_CODES))
    gain_db = float(rng.uniform(-GAIN_ERROR_DB, GAIN_ERROR_DB))
    return base_seed + 10000 * preamble_len + index, phase, gain_db


def how_it_ended(model):
    """The close of the read: its state, its reason and which limit ended it."""
    acq = model.acq
    if not acq.log:
        return None
    close = acq.log[0]
    reason = REASONS.get(close["reason"], str(close["reason"]))
    limit = "other"
    if close["reason"] == acq_model.END_SYNC_TIMEOUT:
        if close["clock"] >= acq.windows.c2 + acq_model.DECISION_DELAY:
            limit = "SM2 window"
        elif close["from"] == "SETTLE":
            limit = "lock_timeout"
    return {"from": close["from"], "reason": reason, "limit": limit}


def one_read(job):
    build, taps, preamble_len, index, base_seed, gap_len, lock_timeout = job
    cfg = sync_reads.BUILDS[build]
    lanes = cfg["lanes"]
    zone = read_zone(cfg, taps, preamble_len, gap_len, lock_timeout)
    glb = top_vectors.default_glb()
    seed, phase, gain_db = read_point(base_seed, lanes, preamble_len, index)
    read = sync_reads.SyncRead(cfg, zone, glb, seed, phase, gain_db).run()
    events = read.model.events
    lock = events.get("lock")
    start = events.get("start")
    return {"index": index, "seed": seed, "phase": phase, "gain_db": gain_db,
            "start": None if start is None else start - read.gate_rise,
            "lock_bits": None if lock is None else (lock - read.gate_rise) * lanes,
            "sm2_framed": read.sm2_framed, "placed": read.placement(),
            "end": how_it_ended(read.model)}


def tally(results):
    counts = {"reads": len(results), "locked": 0, "sm1": 0, "sm2": 0, "misplaced": 0,
              "unfinished": 0, "locks": [], "starts": {}}
    counts.update({end: 0 for end in ENDS})
    counts["reasons"] = {}
    for r in results:
        if r["start"] is not None:
            counts["starts"][r["start"]] = counts["starts"].get(r["start"], 0) + 1
        if r["lock_bits"] is not None:
            counts["locked"] += 1
            counts["locks"].append(r["lock_bits"])
        if r["sm2_framed"] is not None:
            counts["sm2" if r["sm2_framed"] else "sm1"] += 1
            counts["misplaced"] += r["placed"] != 0
        elif r["end"] is None:
            counts["unfinished"] += 1
        else:
            locked = r["lock_bits"] is not None
            limit = r["end"]["limit"]
            counts[f"{limit} after lock" if locked and limit == "SM2 window" else limit] += 1
            key = (r["end"]["limit"], r["end"]["from"], r["end"]["reason"],
                   r["lock_bits"] is not None)
            counts["reasons"][key] = counts["reasons"].get(key, 0) + 1
    return counts


def run_length(pool, build, taps, preamble_len, args):
    work = [(build, taps, preamble_len, index, args.base_seed, args.gap_len, args.lock_timeout)
            for index in range(args.reads)]
    started = time.time()
    results = sorted(pool.imap_unordered(one_read, work, chunksize=8),
                     key=lambda r: r["index"])
    counts = tally(results)
    locks = counts["locks"]
    span = f", lock at {min(locks)} to {max(locks)} bits" if locks else ""
    late = sum(bits > 200 for bits in locks)
    starts = ", ".join(f"{n} in {clock}" for clock, n in sorted(counts["starts"].items()))
    print(f"lock_rate: {build} preamble_len {preamble_len}: {counts['reads']} reads, locked "
          f"{counts['locked']}, SM1 {counts['sm1']}, SM2 {counts['sm2']}, misplaced "
          f"{counts['misplaced']}, closed at SM2's window {counts['SM2 window']} unlocked and "
          f"{counts['SM2 window after lock']} locked, by lock_timeout {counts['lock_timeout']}, "
          f"other {counts['other']}{span}, {late} after 200 bits, starts by clock after the "
          f"gate's: {starts or 'none'} ({time.time() - started:.0f} s)", flush=True)
    for (limit, state, reason, locked), number in sorted(counts["reasons"].items()):
        print(f"lock_rate: {build} preamble_len {preamble_len}:   {number} closed by {limit} "
              f"from {state} with {reason}{' after lock' if locked else ''}", flush=True)
    return counts


def shortest_locked(table):
    """Shortest length from which every read locked, at it and at every longer length run."""
    shortest = None
    for preamble_len, counts in sorted(table.items(), reverse=True):
        if counts["locked"] != counts["reads"]:
            break
        shortest = preamble_len
    return shortest


def print_table(build, table):
    print(f"lock_rate: {build} build, reads closed at SM2's window unlocked (window) and "
          f"locked (window, locked), lock in bits from the gate's clock")
    print(f"{'preamble_len':>12} {'reads':>5} {'locked':>6} {'SM1':>5} {'SM2':>5} "
          f"{'misplaced':>9} {'window':>6} {'window, locked':>14} {'lock_timeout':>12} "
          f"{'other':>5} {'lock bits':>9}")
    for preamble_len, c in sorted(table.items()):
        locks = f"{min(c['locks'])}-{max(c['locks'])}" if c["locks"] else "-"
        print(f"{preamble_len:12d} {c['reads']:5d} {c['locked']:6d} {c['sm1']:5d} "
              f"{c['sm2']:5d} {c['misplaced']:9d} {c['SM2 window']:6d} "
              f"{c['SM2 window after lock']:14d} {c['lock_timeout']:12d} {c['other']:5d} "
              f"{locks:>9}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reads", type=int, default=100, help="reads a length")
    parser.add_argument("--lengths", default="64:200:8", help="FIRST:LAST:STEP or a list")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--base-seed", type=int, default=BASE_SEED)
    parser.add_argument("--gap-len", type=int, help="gap_len of the zone, default 64")
    parser.add_argument("--lock-timeout", type=int, help="lock_timeout of the zone, default 400")
    args = parser.parse_args()
    preamble_lens = lengths(args.lengths)
    if any(v % 4 for v in preamble_lens):
        sys.exit("lock_rate: every preamble_len must be a multiple of four")
    glb = top_vectors.default_glb()
    tables = {}
    failed = []
    with multiprocessing.Pool(args.jobs) as pool:
        for build in args.builds.split(","):
            cfg = sync_reads.BUILDS[build]

            # Take the taps of the acquisition sweep's training sector
            taps = sync_reads.acquisition_taps(cfg)
            zone = read_zone(cfg, taps, preamble_lens[0], args.gap_len, args.lock_timeout)
            print(f"lock_rate: {build} build, taps {zone['tap_init'][:cfg['taps']]}, gap_len "
                  f"{zone['gap_len']}, lock_timeout {zone['lock_timeout']}, sync_window "
                  f"{zone['sync_window']}, sync_tol {zone['sync_tol']}, sm1 {glb['sm1']:#06x}, "
                  f"sm2 {glb['sm2']:#06x}, PW50/T {sync_reads.PW50}, {sync_reads.SNR_DB} dB, "
                  f"gain error within +/-{GAIN_ERROR_DB:.0f} dB, {args.reads} reads at each of "
                  f"{len(preamble_lens)} lengths", flush=True)

            # Run every length
            tables[build] = {}
            for preamble_len in preamble_lens:
                counts = run_length(pool, build, taps, preamble_len, args)
                tables[build][preamble_len] = counts
                if counts["unfinished"]:
                    failed.append(f"{build} preamble_len {preamble_len}: {counts['unfinished']}"
                                  f" reads neither closed nor captured")

    # Print the tables and the shortest length
    for build, table in tables.items():
        print_table(build, table)
        shortest = shortest_locked(table)
        if shortest is None:
            failed.append(f"{build}: no length at which every read locked")
        else:
            print(f"lock_rate: {build}: every read locked at preamble_len {shortest} and at "
                  f"every longer length run")
    for problem in failed:
        print(f"lock_rate: {problem}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
