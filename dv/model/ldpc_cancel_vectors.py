#!/usr/bin/env python3
"""Decoder cancels around the start of the write-back."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import ldpc_model, ldpc_vectors, schedule, vecio  # noqa: E402

SEED = 7310
DISTANCES = range(152, 145, -1)
ITER_LOCAL = 8
OFFSET = 1
MODE_FINISH = 4
MODE_ABORT = 5

# Schedule scenario: four captures fill the large build's slots and iterate, and a fifth reclaims
# sector 0
CAPTURE = 100
FIRSTS = [0, 100, 200, 300]


def replay(run_locals, reclaim=None):
    firsts = FIRSTS + ([] if reclaim is None else [reclaim])
    locals_ = [run_locals] + [[4] * schedule.ITER_GLOBAL] * (len(firsts) - 1)
    return schedule.Listed("large", firsts, CAPTURE, locals_).replay()


def reclaim_outcome(run_locals, target, distance):
    """Whether sector 0's run number target finishes, and the sector's record, when its cancel
    comes distance clocks before the run's done."""
    alone = replay(run_locals)
    start, end = alone.sectors[0].runs[target]

    # Reclaim in the clock before the cancel
    reclaim = end - distance - 1
    if reclaim <= start or reclaim <= FIRSTS[-1]:
        sys.exit(f"ldpc_cancel_vectors: no room for a reclaim {distance} clocks before {end}")
    result = replay(run_locals, reclaim)
    sector = result.sectors[0]
    if result.reclaims != 1 or len(sector.runs) != target + 1:
        sys.exit(f"ldpc_cancel_vectors: the reclaim at {reclaim} does not hit the run "
                 f"{start}-{end}")
    finished = sector.runs[-1][1] == end
    if not finished and sector.runs[-1][1] != reclaim + 2:
        sys.exit(f"ldpc_cancel_vectors: run aborted at {sector.runs[-1][1]}, not in the clock "
                 f"after the cancel")
    return finished, f"{sector.outcome}, {sector.gi} global"


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    cases = []

    # One noisy codeword for every distance
    _, chn = ldpc_vectors.channel(rng, 4.2, 2.0)
    result = ldpc_model.decode(chn, ITER_LOCAL, OFFSET)

    for distance in DISTANCES:
        # Ask the schedule model whether the run finishes, on a sector's first and second run
        first_finished, first_record = reclaim_outcome([4, 4], 0, distance)
        second_finished, second_record = reclaim_outcome([1, 4, 4], 1, distance)
        if first_finished != second_finished:
            sys.exit(f"ldpc_cancel_vectors: {distance} clocks: the model ends the first and "
                     f"the second run differently")
        name = f"cancel_end{distance}"
        mode = MODE_FINISH if first_finished else MODE_ABORT
        vecio.write_llr_words(out / f"{name}.chn", chn)
        vecio.write_llr_words(out / f"{name}.ext", result["ext"])
        vecio.write_bit_words(out / f"{name}.res", result["decisions"])
        cases.append(f"{name} {ITER_LOCAL} {OFFSET} {mode} {distance} "
                     f"{result['local_iters']} {int(result['converged'])}")
        print(f"ldpc cancel vectors: {name}: cancel {distance} clocks before done, run "
              f"{'finishes' if first_finished else 'aborts'}; reclaimed on its first run the "
              f"sector leaves {first_record}, on its second run {second_record}")

    vecio.write_lines(out / "cases.txt", cases)
    print(f"ldpc cancel vectors: {len(cases)} cases written, limit {ITER_LOCAL}, "
          f"{result['local_iters']} iterations, converged {int(result['converged'])}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
