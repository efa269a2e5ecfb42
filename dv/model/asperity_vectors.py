#!/usr/bin/env python3
"""Vectors for the thermal asperities through dsg_top."""

import argparse
import functools
import multiprocessing
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import eq_model, top_vectors  # noqa: E402

SEED = 9400
ZONE_INDEX = 5
GAP_LEN = 512

# Asperities as (height in signal ranges, rise bits, decay bits): fast and moderate, the
# same rates at twice the height, the first height with half the rise rate and a tenth of
# the decay rate, and the fast rates at the low end of the height range
FAST = (4.0, 20, 200)
TALL = (8.0, 20, 200)
SLOW = (4.0, 40, 2000)
LOW = (2.0, 20, 200)

# Detector settings on the normal pole code of every zone: release at half the detection
# level after 1,024 quiet samples, a re-trip window of one hold time and a pole step every
# 8 clocks after a gate falls in an asperity
DETECTOR = {"ta_level": 16, "ta_clip_count": 8, "ta_release": 8, "ta_hold": 16,
            "ta_retrip": 1, "ta_gap_step": 1}

# Pole-code sequence that each asperity must give: a rise to pole_ta and a return at once,
# or, for the slow decay, a return at once, one re-trip and a return in single steps
ONCE = "once"
RETRIP = "retrip"


def asperity_zone(lanes):
    zone = top_vectors.corner_zone(lanes)
    zone.update(DETECTOR, gap_len=GAP_LEN)
    return zone


def asperity_glb():
    glb = top_vectors.default_glb()
    glb["ta_enable"] = 1
    return glb


def cases(zone, glb):
    """Each read's place, start bit from the preamble, asperity and expected pole sequence."""
    sm1_at = zone["preamble_len"]
    gap_at = sm1_at + glb["sm_len"]
    data_at = gap_at + zone["gap_len"] + glb["sm_len"]
    return (("data", data_at + 12000, SLOW, RETRIP), ("gap", gap_at + 40, FAST, ONCE),
            ("sm1", sm1_at - 8, TALL, ONCE), ("preamble", 48, FAST, ONCE),
            ("data", data_at + 4000, LOW, ONCE))


def pole_changes(records, span):
    return [t for t in span if records[t]["fe_pole"] != records[t - 1]["fe_pole"]]


def pole_sequence(records, span):
    """fe_pole at the start of span and after each change."""
    return [records[span[0] - 1]["fe_pole"]] + [records[t]["fe_pole"]
                                               for t in pole_changes(records, span)]


def expected_poles(zone, kind):
    normal, high = zone["pole_code"], zone["pole_ta"]
    if kind == ONCE:
        return [normal, high, normal]
    return [normal, high, normal, high] + list(range(high - 1, normal - 1, -1))


def erased_runs(flags):
    """(first, last) sample index of each run of erased samples."""
    runs = []
    for index, flag in enumerate(flags):
        if flag and (not runs or runs[-1][1] != index - 1):
            runs.append([index, index])
        elif flag:
            runs[-1][1] = index
    return [tuple(run) for run in runs]


def clock_runs(clocks):
    """(first, last) of each run of consecutive clocks."""
    return erased_runs([int(t in set(clocks)) for t in range(max(clocks) + 1)]) if clocks else []


def check_read(plan, index, read, kind, outcome, name):
    """Check one read of a plan in the model; return its failures and its report line."""
    records = plan.records
    zone = read.zone
    end = plan.reads[index + 1].play_clock if index + 1 < len(plan.reads) else len(records)
    span = range(max(read.play_clock, 1), end)
    active = [t for t in span if records[t]["ta_active"]]
    erase = [t for t in span if records[t]["ta_erase"]]
    failures = []
    if not active:
        return [f"{name}: the asperity was not seen"], f"{name}: no asperity seen"

    # One rise to pole_ta and one return, at once or in single steps after a re-trip
    poles = pole_sequence(records, span)
    if poles != expected_poles(zone, kind):
        failures.append(f"{name}: pole codes {poles[:16]}, expected "
                        f"{expected_poles(zone, kind)}")
    runs = clock_runs(active)
    if len(runs) != (1 if kind == ONCE else 2):
        failures.append(f"{name}: ta_active high in {len(runs)} runs of clocks {runs[:6]}")
    if any(not records[t]["ta_active"] for t in erase):
        failures.append(f"{name}: ta_erase high without ta_active")

    # An error clock with ta_active high moves neither the taps nor the gain, other than by
    # the gain step of the acquisition start
    moved = [t for t in active
             if records[t + 5]["eq"]["acc"] != records[t + 4]["eq"]["acc"]
             or (records[t + 3]["fe_gain"] != records[t + 2]["fe_gain"]
                 and not records[t]["ctl"].start)]
    if moved:
        failures.append(f"{name}: a loop moved during the asperity in clocks {moved[:8]}")

    # The pole is back at pole_code and the loops free before the gate falls
    if records[read.gate_fall - 1]["ta_active"] or \
            records[read.gate_fall - 1]["fe_pole"] != zone["pole_code"]:
        failures.append(f"{name}: the asperity lasts to the gate fall")

    # Erased outputs of the read, and those that reach the slot
    outputs = sum(sum(records[t]["eq"]["eq_erasure"]) for t in span
                  if records[t]["eq"]["eq_valid"])
    beats, _ = top_vectors.read_capture(plan, read)
    slot = erased_runs(top_vectors.beat_samples(beats)[1]) if beats else []
    hold = active[-1] - active[0] + 1 - len(erase)
    if not outcome.get("decoded"):
        failures.append(f"{name}: the sector does not decode ({outcome})")
    report = (f"{name}: ta_active in clocks {runs}, ta_erase in clocks {clock_runs(erase)}, "
              f"{hold} clocks of hold unerased, pole codes {poles[:16]}, {outputs} erased "
              f"equalizer outputs, slot erasures {outcome.get('erasures')} in runs {slot[:6]}, "
              f"decoded {outcome.get('decoded')}, framed by SM{2 if outcome['sm2_framed'] else 1}"
              f", global iterations {outcome.get('global_iters')}")
    return failures, report


def model_failures(out, plan, name, failures):
    """Hand the count of failed model checks to the testbench, which fails on any."""
    build = "large" if plan.cfg["lanes"] == 8 else "small"
    if failures:
        with open(out / name / f"plan_{build}.txt", "a") as handle:
            handle.write(f"F {len(failures)}\n")


def build(args, snr_db=top_vectors.SECTOR_SNR_DB, zone_extra=None, settle_clocks=0,
          seed=SEED, tag="asperity_vectors"):
    out, cfg = args
    lanes = cfg["lanes"]
    zone, glb = asperity_zone(lanes), asperity_glb()
    if zone_extra is not None:
        zone.update(zone_extra(lanes))
    build_name = "large" if lanes == 8 else "small"
    failures = []
    if zone["pole_code"] != top_vectors.default_zone(lanes)["pole_code"]:
        failures.append(f"{build_name}: the asperity zone reads with pole_code "
                        f"{zone['pole_code']}, not the normal code")

    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    read_cases = cases(zone, glb)
    for index, (where, start, (ratio, rise, decay), _) in enumerate(read_cases):
        print(f"{tag}: {build_name}: {where}: {ratio} ranges at bit {start}, rise {rise}, "
              f"decay {decay}, {snr_db} dB, waveform seed {seed + 10 * index + lanes}",
              flush=True)
        plan.read(top_vectors.Read(cfg, zone, glb, ZONE_INDEX, seed + 10 * index + lanes,
                                   snr_db=snr_db, asperities=[(start, ratio, rise, decay)]))
        if index + 1 < len(read_cases):
            plan.clock += settle_clocks
    outcomes = top_vectors.write_plan_scenario(out, plan, "asperity")

    # Check each read: the pole sequence, the loops held, the erasures and the sector decoded
    for index, read in enumerate(plan.reads):
        where, _, _, kind = read_cases[index]
        outcome = outcomes[index]
        name = f"{build_name} read {index} ({where})"
        if outcome["reason"]:
            failures.append(f"{name}: the read closes with reason {outcome['reason']}")
            print(f"{tag}: {name}: closed with reason {outcome['reason']}, "
                  f"{outcome['beats']} beats", flush=True)
            continue
        read_failures, report = check_read(plan, index, read, kind, outcome, name)
        failures += read_failures
        if where == "sm1" and outcome["sm2_framed"] != 1:
            failures.append(f"{name}: the read with the asperity on SM1 is not framed by SM2")
        print(f"{tag}: {report}", flush=True)
    model_failures(out, plan, "asperity", failures)
    top_vectors.write_list(out, build_name, ["asperity"])
    return build_name, failures


def main(snr_db=top_vectors.SECTOR_SNR_DB, zone_extra=None, settle_clocks=0,
         tag="asperity_vectors"):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=SEED, help="waveform seed base")
    parser.add_argument("--model-only", action="store_true",
                        help="exit with an error when a check fails in the model")
    args = parser.parse_args()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    seed = args.seed
    job = functools.partial(build, snr_db=snr_db, zone_extra=zone_extra,
                            settle_clocks=settle_clocks, seed=seed, tag=tag)

    # List the scenario of both builds, so that the testbench compares every read with the
    # model, and hand each build's failed model checks to its testbench
    failed = 0
    with multiprocessing.Pool(2) as pool:
        for build_name, failures in pool.imap_unordered(job, [(out, eq_model.LARGE),
                                                              (out, eq_model.SMALL)]):
            for failure in failures:
                print(f"{tag}: FAILED {failure}", flush=True)
            print(f"{tag}: {build_name}: {len(failures)} checks failed in the model", flush=True)
            failed += len(failures)
    print(f"{tag}: wrote {out}")
    if args.model_only and failed:
        sys.exit(f"{tag}: {failed} checks failed in the model")


if __name__ == "__main__":
    main()
