#!/usr/bin/env python3
"""Vectors for the acquisition target on the large build: initial phases and gain errors."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import eq_model, eq_target, top_vectors  # noqa: E402

SEED = 9300
TRAINING_SEED = 9299
PW50 = 2.5
SNR_DB = 21.0
PREAMBLE_BITS = 200
LIMIT_BITS = 200

# A few points for CI: both gain errors, phases spread over the bit
CI_POINTS = [(0, -6.0), (40, 6.0), (80, -6.0), (120, 6.0)]


def training_taps():
    """Initial taps for the zone from the Wiener taps of a training sector at PW50 and SNR_DB.

    The three center taps never adapt, and the PR4 taps of the default zone hold
    them far from the shape this channel wants, which leaves the level decisions
    on SM1 with too many errors for sync_tol.
    """
    training = top_vectors.Scenario(eq_model.LARGE, TRAINING_SEED, pw50=PW50, snr_db=SNR_DB,
                                    preamble_len=PREAMBLE_BITS)
    return eq_target.training_taps(eq_model.LARGE, training)


def write_points(out, points, pr4=False):
    """One scenario a point; returns the model's lock time in bits for each.

    With pr4 the zone keeps the PR4 taps of the default zone.
    """
    names = []
    results = []
    taps = None if pr4 else training_taps()
    if taps is None:
        print("acq_vectors: the default zone's PR4 taps", flush=True)
    else:
        print(f"acq_vectors: initial taps from the training sector {taps}", flush=True)
    for index, (phase, gain_error_db) in enumerate(points):
        name = f"acq_{index:02d}"
        scenario = top_vectors.Scenario(eq_model.LARGE, SEED + index, pw50=PW50, snr_db=SNR_DB,
                                        gain_error_db=gain_error_db, phase=phase,
                                        preamble_len=PREAMBLE_BITS)
        if taps is not None:
            scenario.zone["tap_init"] = list(taps)
        print(f"acq_vectors: {name}: phase {phase}/128 bit, gain error {gain_error_db:+.0f} dB")
        events = top_vectors.write_scenario(out / name, scenario, check_data=False,
                                            check_records=False, gate_drop_bits=512,
                                            require_mark=False, registers=False)
        lock_bits = (events["lock"] - scenario.preamble_clock) * 8 if "lock" in events else None
        results.append((name, phase, gain_error_db, lock_bits, events.get("mark")))
        names.append(name)
    top_vectors.write_list(out, "large", names)
    locks = [r[3] for r in results if r[3] is not None]
    print(f"acq_vectors: model locks in {len(locks)} of {len(results)} points"
          + (f", worst {max(locks)} bits" if locks else ""))
    return results


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    write_points(out, CI_POINTS)
    print(f"acq_vectors: wrote {out}")


if __name__ == "__main__":
    main()
