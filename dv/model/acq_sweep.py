#!/usr/bin/env python3
"""Acquisition sweep on the large build: every 1/16 bit of initial phase at -6 and +6 dB.

Usage: acq_sweep.py BUILD_DIR [--phases N] [--pr4]
Writes the scenarios, runs the closed-loop front-end testbench on all of them
in one simulation, and prints the lock time and the framing mark of every point.
The zone takes the taps of a training sector, or with --pr4 the default zone's
PR4 taps, for which no target is stated.
"""

import argparse
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_vectors  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build")
    parser.add_argument("--phases", type=int, default=16)
    parser.add_argument("--pr4", action="store_true", help="keep the default zone's PR4 taps")
    args = parser.parse_args()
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
