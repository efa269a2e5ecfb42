#!/usr/bin/env python3
"""Check the servo model's arithmetic against floating point and the chapter's figures."""

import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import srv_model  # noqa: E402
import srv_wedge  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import regmap  # noqa: E402

GAIN = 1.646760
# ATAN and the default template as the Servo demodulator chapter lists them
CHAPTER_ATAN = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41,
                20, 10, 5]
CHAPTER_TEMPLATE = [96, 86, 72, 57, 45, 34, 24, 15, 6, -5, -19, -36, -57, -83, -109, -127]


def check(condition, what, failures):
    if not condition:
        failures.append(what)
        print(f"check_srv: FAIL {what}")


def main():
    failures = []
    rng = np.random.default_rng(4242)

    # Tables
    check(srv_model.ATAN == CHAPTER_ATAN, "CORDIC angles differ from the chapter", failures)
    check(srv_model.DEFAULT_TEMPLATE == CHAPTER_TEMPLATE + CHAPTER_TEMPLATE[::-1],
          "default template differs from the chapter", failures)
    print("check_srv: tables match the chapter")

    # CORDIC against atan2 and the gain, over random vectors and the octant boundaries
    worst_angle = 0
    worst_gain = 0.0
    vectors = [(int(i), int(q)) for i, q in rng.integers(-(1 << 25), 1 << 25, size=(20000, 2))]
    for size in (1 << 16, 1 << 20, (1 << 25) - 1):
        for i, q in ((1, 0), (1, 1), (0, 1), (-1, 1), (-1, 0), (-1, -1), (0, -1), (1, -1)):
            vectors.append((i * size, q * size))
    vectors.append((-(1 << 25), -(1 << 25)))
    for i, q in vectors:
        mag, angle = srv_model.cordic(i, q)
        length = math.hypot(i, q)
        # Below 2^16 the truncated shifts cost more than 2 units of angle
        if length < 1 << 16:
            continue
        turn = (math.atan2(q, i) / (2 * math.pi)) % 1.0
        error = (angle - round(turn * 65536)) % 65536
        error = min(error, 65536 - error)
        worst_angle = max(worst_angle, error)
        worst_gain = max(worst_gain, abs(mag / (GAIN * length) - 1.0))
    check(worst_angle <= 2, f"CORDIC angle off by {worst_angle} units", failures)
    check(worst_gain <= 1e-4, f"CORDIC gain off by {worst_gain:.2e}", failures)
    mag, angle = srv_model.cordic(0, 0)
    check(mag == 0, "zero vector has a magnitude", failures)
    print(f"check_srv: CORDIC over {len(vectors)} vectors, worst angle error {worst_angle} units "
          f"of 2^-16 turn, worst gain error {worst_gain:.1e}, zero vector angle {angle}")

    # Preamble magnitude of a pure tone against 1.6468 x 127.5 N A
    for step in (0x4000, 0x3000, 0x1000):
        for amplitude in (10.0, 40.0):
            k = np.arange(64 * 65536 // step)
            pos = (k * step) & srv_model.POS_MASK
            x = np.rint(amplitude * np.cos(2 * np.pi * (pos / 65536.0) / 4 - 0.7)).astype(np.int64)
            phi = (pos >> 10) & 255
            i_sum = int(np.sum(x * srv_model.cosv(phi)))
            q_sum = int(np.sum(x * srv_model.sinv(phi)))
            mag, angle = srv_model.cordic(i_sum, q_sum)
            expected = 1.6468 * 127.5 * k.size * amplitude
            check(abs(mag / expected - 1.0) < 0.02,
                  f"tone magnitude {mag} against {expected:.0f} at step {step:#x}", failures)
            # Samples on the table's step bounds read the step's centre, half a step away
            turn = 0.7 / (2 * math.pi)
            check(abs(angle / 65536 - turn) < 1 / 256, f"tone angle {angle} at step {step:#x}",
                  failures)
    print("check_srv: preamble magnitude within 2 % of 1.6468 x 127.5 N A and angle within one "
          "table step at three steps")

    # Rule of SRV_SAM against its formula, for every length, window and tolerance
    refused = 0
    for length in range(8, 17):
        for window in range(16):
            for tol in range(4):
                fmt = {"sam_len": length, "sam_window": window, "sam_tol": tol}
                expected = length >= 2 * math.floor((window + 2) / 4) + 2 * tol + 1
                refused += not expected
                check(regmap.srv_sam_accepted(fmt) == expected,
                      f"SRV_SAM rule at length {length} window {window} tolerance {tol}",
                      failures)
    defaults = srv_model.DEFAULT_FMT
    check(regmap.srv_sam_accepted(defaults), "reset values break the SRV_SAM rule", failures)
    reach = (defaults["sam_window"] + 2) // 4
    check(defaults["pre_len"] >= defaults["settle"] + defaults["dft_len"] + 4 * reach + 2,
          "reset values break the shortest preamble", failures)
    print(f"check_srv: SRV_SAM rule refuses {refused} of 576 combinations, reset values keep "
          "it and the shortest preamble")

    # Gate errors across the window: the SAM at the whole tone periods nearest to the error
    for lanes, step, spb in ((8, 0x4000, 4.0), (4, 0x3000, 16.0 / 3.0)):
        for error in np.arange(-defaults["sam_window"], defaults["sam_window"] + 0.01, 0.75):
            # Half a tone period is a tie between two places
            if abs((error % 4.0) - 2.0) < 0.25:
                continue
            bits = srv_wedge.wedge_bits_total(defaults) + 8
            clocks = int(np.ceil((bits - error) * spb / lanes))
            x, _ = srv_wedge.samples(defaults, spb, clocks * lanes, track=99, start=error)
            wedge = srv_model.Wedge(defaults, step, lanes, x.reshape(clocks, lanes),
                                    np.ones(clocks, dtype=np.int64))
            place = defaults["pre_len"] - 4 * int(np.floor(error / 4 + 0.5))
            found = wedge.sam is not None and wedge.sam["b"] == place
            check(found and wedge.result["track"] == 99,
                  f"gate {error:+.2f} servo bits off: SAM not at {place}", failures)
            check(-2 << 16 <= wedge.beta < 2 << 16, f"beta {wedge.beta} outside [-2, 2)",
                  failures)

            # Weak flags from the threshold, every candidate at a place
            dec = wedge.decisions
            threshold = (wedge.pre["mag"] * defaults["weak"]) >> 16
            check(wedge.threshold == threshold and np.array_equal(
                dec["weak"], (np.abs(dec["sums"]) < threshold).astype(np.int64)),
                "weak flags differ from the threshold", failures)
            check(all((b - defaults["pre_len"]) % 4 == 0 and abs(k) <= reach
                      for _, k, _, b, _, _ in wedge.candidates()),
                  "candidate outside the places", failures)
            plain = srv_model.Wedge(dict(defaults, weak=0), step, lanes,
                                    x.reshape(clocks, lanes), np.ones(clocks, dtype=np.int64))
            check(not plain.decisions["weak"].any(), "a weak symbol with srv_weak 0", failures)
    print("check_srv: gate errors across the window find the SAM at the nearest whole tone "
          "period, weak flags follow the threshold, srv_weak 0 makes no symbol weak")

    if failures:
        print(f"check_srv: {len(failures)} checks failed")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
