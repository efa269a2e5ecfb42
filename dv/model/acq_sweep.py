#!/usr/bin/env python3
"""Acquisition sweep on the large build: every 1/16 bit of initial phase at -6 and +6 dB.

Usage: acq_sweep.py BUILD_DIR [--phases N] [--pr4] [--two-reader [--jobs N]]
Writes the scenarios, runs the closed-loop front-end testbench on all of them
in one simulation, and prints the lock time and the framing mark of every point.
The zone takes the taps of a training sector, or with --pr4 the default zone's
PR4 taps, for which no target is stated. With --two-reader the sweep runs both
readers combined in the closed-loop model alone, at rd_delay 0, 8 and 15 and
every pair of -6 and +6 dB gain errors of the two readers.
"""

import argparse
import itertools
import multiprocessing
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_vectors, eq_model, eq_target, two_reader_sector  # noqa: E402

DELAYS = (0, 8, 15)
# Fraction of a bit that the secondary leads by beyond rd_delay
LEAD_FRACTION = 0.375
GAIN_PAIRS = list(itertools.product((-6.0, 6.0), repeat=2))

ROOT = pathlib.Path(__file__).resolve().parents[2]


def two_reader_point(job):
    """Lock time in bits, framing mark and events of one two-reader point in the model."""
    index, delay, phase, gains, combination = job
    pri, sec, amp = combination
    s = two_reader_sector.Sector(eq_model.LARGE, acq_vectors.SEED + index, pw50=acq_vectors.PW50,
                                 snr_db=acq_vectors.SNR_DB, gain_error_db=gains, phase=phase,
                                 preamble_len=acq_vectors.PREAMBLE_BITS,
                                 lead=(delay, LEAD_FRACTION))
    s.combine(delay, pri, sec, amp)

    # End the read soon after the data field starts
    s.gate_fall = s.preamble_clock + (s.zone["preamble_len"] + 2 * s.glb["sm_len"]
                                      + s.zone["gap_len"] + 512) // s.cfg["lanes"]
    s.clocks = s.gate_fall + 16
    events = s.run()
    return index, two_reader_sector.lock_bits(s), events.get("mark"), events


def two_reader_sweep(args):
    """Every phase, delay and pair of gain errors with both readers, closed-loop model only."""
    points = [(delay, p * 128 // args.phases, gains) for delay in DELAYS for gains in GAIN_PAIRS
              for p in range(args.phases)]
    print(f"acq_sweep: two readers, {len(points)} points, PW50/T {acq_vectors.PW50}, "
          f"{acq_vectors.SNR_DB} dB per reader, secondary ahead by rd_delay + {LEAD_FRACTION} "
          f"bits, closed-loop model only, {args.jobs} processes", flush=True)

    # Combination taps of each delay from its own training sector
    combinations = {}
    for delay in DELAYS:
        pri, sec, amp, _ = eq_target.two_reader_training(
            eq_model.LARGE, acq_vectors.PW50, acq_vectors.SNR_DB, (delay, LEAD_FRACTION), delay,
            seed=acq_vectors.TRAINING_SEED, preamble_len=acq_vectors.PREAMBLE_BITS)
        combinations[delay] = (pri, sec, amp)
        print(f"acq_sweep: rd_delay {delay}: comb_tap_pri {pri}, comb_tap_sec {sec}, "
              f"sec_amp_target {amp}", flush=True)

    # Run the points
    jobs = [(index, delay, phase, gains, combinations[delay])
            for index, (delay, phase, gains) in enumerate(points)]
    found = {}
    with multiprocessing.Pool(args.jobs) as pool:
        for index, lock, mark, events in pool.imap_unordered(two_reader_point, jobs):
            found[index] = (lock, mark, events)
            if len(found) % 32 == 0:
                print(f"acq_sweep: {len(found)} of {len(points)} points run", flush=True)

    # Report each point
    print(f"{'point':>5} {'delay':>5} {'phase':>5} {'gain dB':>11} {'lock bits':>9} "
          f"{'framed by':>9} {'fallback':>8}")
    missed = []
    locks = []
    for index, (delay, phase, gains) in enumerate(points):
        lock, mark, events = found[index]
        framed = {1: "SM1", 2: "SM2"}.get(mark, "none")
        fallback = "yes" if "fallback" in events else "no"
        if lock is None or lock > acq_vectors.LIMIT_BITS or mark != 1:
            missed.append(index)
        if lock is not None:
            locks.append(lock)
        print(f"{index:5d} {delay:5d} {phase:5d} {gains[0]:+5.0f},{gains[1]:+5.0f} "
              f"{str(lock):>9} {framed:>9} {fallback:>8}")
    for delay in DELAYS:
        own = [found[i][0] for i, point in enumerate(points)
               if point[0] == delay and found[i][0] is not None]
        if own:
            print(f"acq_sweep: rd_delay {delay}: lock best {min(own)}, worst {max(own)} bits, "
                  f"{sum(points[i][0] == delay for i in missed)} points miss")
    print(f"acq_sweep: {len(missed)} of {len(points)} points miss the target of lock and SM1 "
          f"within {acq_vectors.LIMIT_BITS} bits of preamble" + (f", points {missed}"
                                                                  if missed else ""))
    print("TEST PASSED" if not missed else "TEST FAILED")
    return 1 if missed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build")
    parser.add_argument("--phases", type=int, default=None,
                        help="phases per bit, 16 for one reader and 32 for two by default")
    parser.add_argument("--pr4", action="store_true", help="keep the default zone's PR4 taps")
    parser.add_argument("--two-reader", action="store_true",
                        help="sweep both readers combined in the closed-loop model")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    if args.two_reader:
        args.phases = args.phases or 32
        return two_reader_sweep(args)
    args.phases = args.phases or 16
    build = pathlib.Path(args.build).resolve()
    vec = build / "vec"
    vec.mkdir(parents=True, exist_ok=True)

    # Write one scenario a point
    points = [(p * 128 // args.phases, g) for g in (-6.0, 6.0) for p in range(args.phases)]
    print(f"acq_sweep: {len(points)} points, writing scenarios into {vec}", flush=True)
    model = acq_vectors.write_points(vec, points, pr4=args.pr4)

    # Run them all in one simulation
    log = build / "sim.log"
    cmd = ["bash", str(ROOT / "tools" / "sim.sh"), str(build / "sim"), "tb_frontend", "1",
           str(ROOT / "dv" / "tb" / "tb_frontend.f"), f"+vec={vec}",
           f"+acq_limit_bits={acq_vectors.LIMIT_BITS}"]
    print("acq_sweep: running the closed-loop front-end testbench", flush=True)
    with open(log, "w") as out:
        code = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT).returncode
    text = log.read_text(errors="replace")

    # Report each point
    found = {}
    for match in re.finditer(r"scenario (\d+): ACQ lock_bits (-?\d+) first_beat_clock (-?\d+) "
                             r"sm2_framed (\d+)", text):
        found[int(match.group(1))] = (int(match.group(2)), int(match.group(4)))
    for match in re.finditer(r"scenario (\d+): ACQ no lock", text):
        found[int(match.group(1))] = (None, None)
    exact = len(re.findall(r"scenario \d+: compared \d+ clocks, \d+ beats, 0 mismatches", text))
    print(f"{'point':>5} {'phase':>5} {'gain dB':>7} {'model lock':>10} {'lock bits':>9} "
          f"{'framed by':>9}")
    worst = 0
    missed = 0
    for index, (name, phase, gain, model_lock, _) in enumerate(model):
        lock, sm2 = found.get(index, (None, None))
        framed = "none" if sm2 is None else ("SM2" if sm2 else "SM1")
        if lock is None or lock > acq_vectors.LIMIT_BITS or sm2 != 0:
            missed += 1
        if lock is not None:
            worst = max(worst, lock)
        print(f"{index:5d} {phase:5d} {gain:+7.0f} {str(model_lock):>10} {str(lock):>9} "
              f"{framed:>9}")
    print(f"acq_sweep: {exact} of {len(points)} points equal to the model in every clock")
    print(f"acq_sweep: worst lock {worst} bits, {missed} of {len(points)} points miss the "
          f"target of lock and SM1 within {acq_vectors.LIMIT_BITS} bits of preamble")
    if len(found) != len(points):
        print(f"acq_sweep: only {len(found)} of {len(points)} points reported; see {log}")
        return 1
    return 1 if (missed or exact != len(points)) else 0


if __name__ == "__main__":
    sys.exit(main())
