#!/usr/bin/env python3
"""Vectors for the shortest locking preamble through dsg_top at 21 dB."""

import functools
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (asperity_vectors, sync_reads, sync_window_vectors, top_vectors,  # noqa: E402
                   zone_vectors)

SEED = 9800
ZONE_INDEX = 10
SNR_DB = sync_reads.SNR_DB
# Shortest preamble_len at which every read of make lock-rate locked, by lane count
SHORTEST_LOCKED = {8: 144, 4: 72}
# SM1 bits flipped on the medium, counted from the first bit sent. Each flip moves two of the
# mark's expected samples by 16 codes, so SM1 shows about eight errors against sync_tol 2. The
# first bits are kept because they can continue the preamble's pattern, on which a read at a
# short preamble may lock.
SM1_FLIPS = (4, 7, 10, 13)


def damaged_glb(glb):
    n = glb["sm_len"]
    mask = sum(1 << (n - 1 - position) for position in SM1_FLIPS)
    return dict(glb, sm1=glb["sm1"] ^ mask)


def preamble_zone(cfg):
    """The lock-rate zone, trained taps and default marks, with the detector adapting."""
    zone = sync_reads.read_zone(cfg, sync_reads.acquisition_taps(cfg))
    zone["preamble_len"] = SHORTEST_LOCKED[cfg["lanes"]]
    return zone_vectors.detector_on(zone)


def judge(plan, case, outcome, build_name):
    problems = []
    placed = sync_window_vectors.placement(plan, case)
    if placed is None:
        problems.append(f"no data field captured (reason {outcome['reason']})")
    elif placed != 0:
        problems.append(f"data field placed {placed} bits off")
    if outcome["sm2_framed"] != 1:
        problems.append(f"sm2_framed {outcome['sm2_framed']}, want 1")
    if not outcome.get("decoded"):
        problems.append(f"not decoded ({outcome})")
    verdict = "; ".join(problems) if problems else "framed by SM2 and decoded"
    print(f"sync_preamble_vectors: {build_name}: {case.name}: {verdict}", flush=True)
    return [f"{build_name}: {case.name}: {p}" for p in problems]


def build(args):
    out, cfg = args
    lanes = cfg["lanes"]
    build_name = "large" if lanes == 8 else "small"
    zone = preamble_zone(cfg)
    glb = top_vectors.default_glb()
    written = damaged_glb(glb)
    print(f"sync_preamble_vectors: {build_name}: preamble_len {zone['preamble_len']}, taps "
          f"{zone['tap_init'][:cfg['taps']]}, SM1 {glb['sm1']:#06x} written as "
          f"{written['sm1']:#06x}, {SNR_DB} dB", flush=True)

    # Write SM1 damaged and read with the real marks
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    read = top_vectors.Read(cfg, zone, written, ZONE_INDEX, SEED + lanes, snr_db=SNR_DB)
    read.layout, read.flipped = zone, ()
    plan.read(read)
    case = sync_window_vectors.Case(f"preamble_len {zone['preamble_len']}, SM1 damaged", read)

    # Run the model, then let the testbench fail on the model's objections
    outcomes = top_vectors.write_plan_scenario(out, plan, "preamble_lock")
    problems = judge(plan, case, outcomes[0], build_name)
    asperity_vectors.model_failures(out, plan, "preamble_lock", problems)
    return build_name


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, functools.partial(build), ["preamble_lock"],
                           "sync_preamble_vectors")


if __name__ == "__main__":
    main()
