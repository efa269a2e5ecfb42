#!/usr/bin/env python3
"""Trace the samples and levels over the sync marks for points of the acquisition sweep.

Usage: acq_trace.py POINT [POINT ..] [--phases N] [--set NAME=VALUE ..] [--brief]
A point is numbered as in acq_sweep.py. The script runs the model alone and
prints, for SM1, the samples beyond sync_margin and the wrong levels, the
error of every sample and the gain and phase codes, so that a missed mark can
be put down to noise, the threshold or a loop that is still settling.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_vectors, eq_model, eq_target, top_vectors  # noqa: E402


def point_list(phases):
    return [(p * 128 // phases, g) for g in (-6.0, 6.0) for p in range(phases)]


def expected_levels(s):
    """Target level of every bit of the played sequence."""
    g = (s.zone["g0"], s.zone["g1"], s.zone["g2"])
    bits = [int(b) for b in s.bits]
    levels = [0, 0]
    for j in range(2, len(bits)):
        levels.append(eq_model.target_level(*g, (bits[j - 2], bits[j - 1], bits[j])))
    return np.array(levels)


def trace(index, phase, gain_db, overrides, brief=False, taps=None):
    s = top_vectors.Scenario(eq_model.LARGE, acq_vectors.SEED + index, pw50=acq_vectors.PW50,
                             snr_db=acq_vectors.SNR_DB, gain_error_db=gain_db, phase=phase,
                             preamble_len=acq_vectors.PREAMBLE_BITS)
    for name, value in overrides.items():
        s.zone[name] = value
    if taps is not None:
        s.zone["tap_init"] = list(taps)
    s.run()
    lanes = s.cfg["lanes"]

    # Flatten the eq outputs with the codes of their clock
    level, sample, gain, phase_code, state = [], [], [], [], []
    for r in s.records:
        if r["eq"]["eq_valid"]:
            level += r["eq"]["eq_level"]
            sample += r["eq"]["eq_sample"]
            gain += [r["fe_gain"]] * lanes
            phase_code += [r["fe_phase"]] * lanes
            state += [r["state"]] * lanes
    level = np.array(level)
    sample = np.array(sample)
    want = expected_levels(s)

    # Align the outputs to the bits on the mark, the gap and the data that follows
    sm_len = s.glb["sm_len"]
    first_mark = s.lead_bits + s.zone["preamble_len"]
    span = range(first_mark, first_mark + 2 * sm_len + s.zone["gap_len"] + 256)
    best = None
    for shift in range(-len(want), len(level)):
        idx = [j + shift for j in span]
        if idx[0] < 0 or idx[-1] >= len(level):
            continue
        hits = int(np.sum(level[idx] == want[list(span)]))
        if best is None or hits > best[0]:
            best = (hits, shift)
    if best is None:
        print(f"acq_trace: point {index}: no alignment found")
        return
    shift = best[1]

    # Report SM1 and the preamble end
    events = s.model.events
    lock_bits = (events["lock"] - s.preamble_clock) * lanes if "lock" in events else None
    print(f"acq_trace: point {index}: phase {phase}, gain {gain_db:+.0f} dB, events {events}, "
          f"alignment {best[0]} of {len(span)}")
    sm1 = [first_mark + j for j in range(sm_len)]
    misses = [j for j in sm1 if level[j + shift] != want[j]]
    err = sample[[j + shift for j in sm1]] - want[sm1]
    beyond = int(np.sum(np.abs(err) > s.zone["sync_margin"]))
    if not brief:
        print(f"acq_trace: point {index}: SM1 samples beyond sync_margin {s.zone['sync_margin']}: "
              f"{beyond} (sync_tol {s.zone['sync_tol']}), level misses {len(misses)}, sample "
              f"error mean {err.mean():+.2f} rms {err.std():.2f}")
    pre = [first_mark - 64 + j for j in range(64)]
    pre_err = sample[[j + shift for j in pre]] - want[pre]
    if brief:
        print(f"acq_trace: point {index:2d} phase {phase:3d} gain {gain_db:+.0f} dB: lock "
              f"{lock_bits} bits, framed by SM{events.get('mark')}, SM1 errors {beyond}, level "
              f"misses {len(misses)}, SM1 error rms {err.std():.2f}", flush=True)
        return
    print(f"acq_trace: point {index}: last 64 preamble bits, error mean {pre_err.mean():+.2f} "
          f"rms {pre_err.std():.2f}")
    data = [first_mark + 2 * sm_len + s.zone["gap_len"] + 64 + j for j in range(512)]
    data = [j for j in data if j + shift < len(sample)]
    data_err = sample[[j + shift for j in data]] - want[data]
    print(f"acq_trace: point {index}: data bits after the marks, error mean "
          f"{data_err.mean():+.2f} rms {data_err.std():.2f}")
    for j in sm1:
        k = j + shift
        flag = "MISS" if level[k] != want[j] else ""
        print(f"acq_trace:   bit {j - first_mark:3d}  want {want[j]:4d}  sample {sample[k]:4d}  "
              f"level {level[k]:4d}  gain {gain[k]:3d}  phase {phase_code[k]:3d}  {flag}")
    print(f"acq_trace:   gain and phase over the preamble end and the marks: "
          f"{[(gain[j + shift], phase_code[j + shift]) for j in range(first_mark - 64, first_mark + 64, 16)]}",
          flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("points", nargs="+", type=int)
    parser.add_argument("--phases", type=int, default=16)
    parser.add_argument("--brief", action="store_true", help="one line a point")
    parser.add_argument("--training-taps", action="store_true",
                        help="start from the Wiener taps of a training sector")
    parser.add_argument("--set", nargs="*", default=[], metavar="NAME=VALUE",
                        help="zone values to change")
    args = parser.parse_args()
    overrides = {}
    for item in args.set:
        name, value = item.split("=")
        overrides[name] = int(value)
    points = point_list(args.phases)
    taps = None
    if args.training_taps:
        training = top_vectors.Scenario(eq_model.LARGE, acq_vectors.TRAINING_SEED,
                                        pw50=acq_vectors.PW50, snr_db=acq_vectors.SNR_DB,
                                        preamble_len=acq_vectors.PREAMBLE_BITS)
        taps = eq_target.training_taps(eq_model.LARGE, training)
        print(f"acq_trace: training taps {taps}", flush=True)
    for index in args.points:
        phase, gain_db = points[index]
        trace(index, phase, gain_db, overrides, args.brief, taps)
    return 0


if __name__ == "__main__":
    sys.exit(main())
