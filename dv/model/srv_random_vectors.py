#!/usr/bin/env python3
"""Servo wedges in random legal formats for tb_srv, both builds, from the model of dsg_srv.

Usage: srv_random_vectors.py VEC_DIR
Writes srv_large.txt and srv_small.txt in the format of srv_vectors.py. Every case
draws a format within the register ranges, the rule of SRV_SAM and the rules that tie
fields together (the shortest preamble and the 20 servo bits before burst A's window),
a weak threshold that is usually at most the default and a quarter, a step between
0x1000 and 0x4000 that need not divide 65,536, and a few wedges with random tracks,
head offsets, start phases, frequency offsets, noise, early gate falls, gates that rise
again within a wedge, gates that rise in the first clocks the unit is idle again, levels
of the idle and valid inputs outside the rise clock, and round trips of the crossing.
Some cases load a random template or srv_phase_ofs, so that decisions and windows fall
where the channel does not put them.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import srv_model  # noqa: E402
import srv_vectors  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import regmap  # noqa: E402

CASES = 24
SEED = 7100


def random_format(rng):
    fmt = {}
    fmt["settle"] = int(rng.integers(10, 40))
    fmt["dft_len"] = 4 * int(rng.integers(2, 17))
    while True:
        fmt["sam_window"] = int(rng.integers(0, 16))
        fmt["sam_len"] = int(rng.integers(8, 17))
        fmt["sam_tol"] = int(rng.integers(0, 4))
        if regmap.srv_sam_accepted(fmt):
            break
    reach = regmap.srv_sam_places(fmt["sam_window"])
    least = fmt["settle"] + fmt["dft_len"] + 4 * reach + 2
    fmt["pre_len"] = int(rng.integers(max(32, least), max(33, least + 1) + 40))
    fmt["sam"] = int(rng.integers(0, 1 << fmt["sam_len"]))
    default = srv_model.DEFAULT_FMT["weak"]
    fmt["weak"] = (int(rng.integers(0, 4096)) if rng.random() < 0.15
                   else int(rng.integers(0, default + default // 4 + 1)))
    fmt["burst_len"] = int(rng.integers(16, 65))
    fmt["burst_gap"] = int(rng.integers(0, 32))
    fmt["burst_edge"] = int(rng.integers(1, 8))
    while True:
        fmt["track_bits"] = int(rng.integers(1, 25))
        fmt["wedge_bits"] = int(rng.integers(0, 13))
        if (2 * fmt["track_bits"] + 2 * fmt["wedge_bits"] + fmt["burst_gap"]
                + fmt["burst_edge"]) >= 20:
            break
    fmt["gain"] = int(rng.integers(0, 256))
    if rng.random() < 0.2:
        fmt["phase_ofs"] = int(rng.integers(0, 1 << 16))
    if rng.random() < 0.2:
        fmt["template"] = [int(v) for v in rng.integers(-128, 128, 32)]
    return fmt


def random_case(lanes, index):
    rng = np.random.default_rng(SEED + 1000 * lanes + index)
    fmt = random_format(rng)
    step = int(rng.integers(0x1000, 0x4001))
    case = srv_vectors.Case(f"random_{index:02d}", lanes, fmt=fmt,
                            rate=(65536.0 / step, step), seed=SEED + index)
    case.round_trip = int(rng.integers(1, 12))
    for _ in range(int(rng.integers(2, 5))):
        track = int(rng.integers(0, 1 << fmt["track_bits"]))
        wave = {"track": track, "wedge_no": int(rng.integers(0, 1 << fmt["wedge_bits"])),
                "offset": float(rng.random()), "start": float(rng.uniform(-1.5, 0.5)),
                "ppm": float(rng.uniform(-200.0, 200.0)),
                "snr_db": None if rng.random() < 0.5 else float(rng.uniform(15.0, 30.0)),
                "seed": int(rng.integers(1, 1 << 30))}
        words, _ = case.wedge_samples(**wave)
        count = len(words)
        gate = [1] * count
        if rng.random() < 0.3:
            fall = int(rng.integers(1, count))
            gate = [int(j < fall) for j in range(count)]
            if rng.random() < 0.5:
                back = int(rng.integers(fall, count))
                gate = [int(j < fall or j >= back) for j in range(count)]
        lag = srv_vectors.SYNC_CLOCKS
        for j in range(count + lag):
            word = words[j - lag] if j >= lag else None
            levels = {}
            if j > srv_vectors.RISE_CLOCKS:
                levels = {"acq_idle": int(rng.random() < 0.8), "wr_idle": int(rng.random() < 0.8),
                          "set_valid": int(rng.random() < 0.9)}
            case.push(gate=gate[j] if j < count else 0, word=word, **levels)
        end = case.clock
        case.idle(int(rng.integers(70, 140)))

        # Cut the gap so that the next gate rises in the first clocks the unit is idle
        if rng.random() < 0.5:
            case.run()
            idle = [t for t in range(end, case.clock) if case.unit_idle(t)]
            if idle:
                case.truncate(idle[0] + int(rng.integers(-1, 3)))
        if rng.random() < 0.3:
            case.force_busy(case.clock - int(rng.integers(20, 90)), int(rng.integers(1, 60)))

    def check():
        srv_vectors.expect(case.unit.wedges, f"{case.name}: no wedge taken")
    return case, check


def build_cases(lanes):
    return [random_case(lanes, index) for index in range(CASES)]


if __name__ == "__main__":
    sys.exit(srv_vectors.write_builds("srv_random_vectors", build_cases))
