#!/usr/bin/env python3
"""Servo wedges at 21 dB in the model of dsg_srv, both builds, against the decoding targets.

Usage: srv_wedges.py [--wedges N] [--wrong N] [--centre N] [--jobs N] [--snr DB] [--seed N]
Each build plays N wedges, spread evenly over 4, 16/3, 8 and 16 samples per servo bit,
with the head spread evenly across the track, a random start phase within one servo bit
of the gate and a frequency offset of up to 200 ppm. The targets are a SAM found in every
wedge, the wedge number exact, the track number exact wherever the head lies within a
quarter track of a centre line and one of the two nearest tracks elsewhere, and no wedge
with an OK status and a wrong track or wedge number. --wrong further wedges of each kind
carry the SAM written inverted or damaged at srv_sam_tol + 1 symbols, and every one of
them must end with SRV_SAM_MISSED. The position error (A - B) / (A + B) is then measured
on --centre further wedges a build with the head on a centre line, and its standard
deviation is reported without a target. The script exits with 1 when a target is missed.
"""

import argparse
import concurrent.futures
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import srv_model  # noqa: E402
import srv_wedge  # noqa: E402

BUILDS = (("large", 8), ("small", 4))
RATES = (("4", 4.0), ("16/3", 16.0 / 3.0), ("8", 8.0), ("16", 16.0))
STEPS = {"4": 0x4000, "16/3": 0x3000, "8": 0x2000, "16": 0x1000}
PEAK = 40.0
PPM = 200.0
EXTRA_BITS = 8


def written_sam(fmt, kind, rng):
    """SAM pattern as written: as it is, inverted, or damaged at srv_sam_tol + 1 symbols."""
    sam = fmt["sam"]
    if kind == "inverted":
        sam ^= (1 << fmt["sam_len"]) - 1
    elif kind == "damaged":
        for symbol in rng.choice(fmt["sam_len"], fmt["sam_tol"] + 1, replace=False):
            sam ^= 1 << int(symbol)
    return sam


def play(job):
    """Model one wedge; returns what the targets need."""
    lanes, rate, spb, offset, seed, snr_db, kind = job
    rng = np.random.default_rng(seed)
    fmt = dict(srv_model.DEFAULT_FMT)
    track = int(rng.integers(0, (1 << fmt["track_bits"]) - 1))
    wedge_no = int(rng.integers(0, 1 << fmt["wedge_bits"]))
    start = float(rng.uniform(-1.0, 0.0))
    ppm = float(rng.uniform(-PPM, PPM))
    sam = written_sam(fmt, kind, rng)
    bits = srv_wedge.wedge_bits_total(fmt) + EXTRA_BITS
    clocks = int(np.ceil((bits - start) * spb / lanes))
    x, _ = srv_wedge.samples(fmt, spb, clocks * lanes, track, wedge_no, offset, start, ppm, PEAK,
                             snr_db, seed, sam)
    wedge = srv_model.Wedge(fmt, STEPS[rate], lanes, x.reshape(clocks, lanes),
                            np.ones(clocks, dtype=np.int64))
    res = wedge.result
    burst_a, burst_b = res["burst"][0], res["burst"][1]
    total = burst_a + burst_b
    return {"rate": rate, "offset": offset, "track": track, "wedge": wedge_no, "kind": kind,
            "status": res["status"] if res else -1, "valid": res["valid"] if res else 0,
            "got_track": res["track"] if res else -1, "got_wedge": res["wedge"] if res else -1,
            "pes": (burst_a - burst_b) / total if total else float("nan")}


def jobs_of(lanes, count, wrong, centre, snr_db, seed):
    jobs = []
    for n in range(count):
        rate, spb = RATES[n % len(RATES)]
        offset = ((n // len(RATES)) + 0.5) / (count // len(RATES) + 1)
        jobs.append((lanes, rate, spb, offset, seed + n, snr_db, "written"))
    wrong_jobs = []
    for n in range(2 * wrong):
        rate, spb = RATES[(n // 2) % len(RATES)]
        offset = ((n // (2 * len(RATES))) + 0.5) / (wrong // len(RATES) + 1)
        wrong_jobs.append((lanes, rate, spb, offset, seed + count + centre + n, snr_db,
                           ("inverted", "damaged")[n % 2]))
    centre_jobs = []
    for n in range(centre):
        rate, spb = RATES[n % len(RATES)]
        centre_jobs.append((lanes, rate, spb, 0.0, seed + count + n, snr_db, "written"))
    return jobs, wrong_jobs, centre_jobs


def near_track(row):
    """Whether the track number is one of the two tracks the head lies between."""
    offset = row["offset"]
    return row["got_track"] in (row["track"], (row["track"] + (1 if offset > 0 else 0)) & 0xFFFF)


def judge(row):
    """Whether the track number meets its target for the head's place."""
    if row["status"] != srv_model.SRV_OK:
        return False
    offset = row["offset"]
    near = (row["track"] + (1 if offset >= 0.5 else 0)) & 0xFFFF
    if offset <= 0.25 or offset >= 0.75:
        return row["got_track"] == near
    return row["got_track"] in (row["track"], (row["track"] + 1) & 0xFFFF)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--wedges", type=int, default=1000)
    parser.add_argument("--wrong", type=int, default=100)
    parser.add_argument("--centre", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--snr", type=float, default=21.0)
    parser.add_argument("--seed", type=int, default=500000)
    args = parser.parse_args()

    missed = []
    begin = time.time()
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for build, lanes in BUILDS:
            jobs, wrong_jobs, centre_jobs = jobs_of(lanes, args.wedges, args.wrong, args.centre,
                                                    args.snr, args.seed + 10_000_000 * lanes)
            every = jobs + wrong_jobs + centre_jobs
            print(f"srv_wedges: {build} build, {len(jobs)} wedges spread across the track, "
                  f"{len(wrong_jobs)} with the SAM inverted or damaged and {len(centre_jobs)} "
                  f"on the centre line at {args.snr:g} dB", flush=True)
            rows = []
            for n, row in enumerate(pool.map(play, every, chunksize=8)):
                rows.append(row)
                if (n + 1) % 200 == 0:
                    print(f"srv_wedges: {build} {n + 1} of {len(every)} wedges, "
                          f"{time.time() - begin:.0f} s", flush=True)
            spread = rows[:len(jobs)]
            wrong = rows[len(jobs):len(jobs) + len(wrong_jobs)]
            centre = rows[len(jobs) + len(wrong_jobs):]

            # Targets over the wedges spread across the track
            sam = sum(1 for r in spread if r["valid"] & srv_model.VALID_SAM)
            wedge_ok = sum(1 for r in spread if r["got_wedge"] == r["wedge"])
            track_ok = sum(1 for r in spread if judge(r))
            for label, count in (("SAM found", sam), ("wedge number exact", wedge_ok),
                                 ("track number as required", track_ok)):
                verdict = "meets" if count == len(spread) else "MISSES"
                print(f"srv_wedges: {build}: {label} in {count} of {len(spread)} wedges, "
                      f"{verdict} the target", flush=True)
                if count != len(spread):
                    missed.append(f"{build} {label}")
            # No OK status with a wrong number, and no OK from a wrong SAM
            misread = sum(1 for r in spread + centre if r["status"] == srv_model.SRV_OK
                          and (r["got_wedge"] != r["wedge"] or not near_track(r)))
            verdict = "meets" if misread == 0 else "MISSES"
            print(f"srv_wedges: {build}: OK status with a wrong track or wedge number in "
                  f"{misread} of {len(spread) + len(centre)} wedges, {verdict} the target of 0",
                  flush=True)
            if misread:
                missed.append(f"{build} OK with a wrong number")
            for kind in ("inverted", "damaged"):
                part = [r for r in wrong if r["kind"] == kind]
                ended = sum(1 for r in part if r["status"] == srv_model.SRV_SAM_MISSED)
                verdict = "meets" if ended == len(part) else "MISSES"
                print(f"srv_wedges: {build}: SAM {kind}: SRV_SAM_MISSED in {ended} of "
                      f"{len(part)} wedges, OK in "
                      f"{sum(1 for r in part if r['status'] == srv_model.SRV_OK)}, {verdict} "
                      f"the target", flush=True)
                if ended != len(part):
                    missed.append(f"{build} SAM {kind} not missed")
            for rate, _ in RATES:
                part = [r for r in spread if r["rate"] == rate]
                bad = sum(1 for r in part if not (judge(r) and r["got_wedge"] == r["wedge"]))
                print(f"srv_wedges: {build} at {rate} samples per servo bit: {len(part)} wedges, "
                      f"{bad} with a target missed", flush=True)

            # Position error on the centre line, reported
            for rate, _ in RATES + (("all", 0.0),):
                pes = np.array([r["pes"] for r in centre if rate in ("all", r["rate"])])
                print(f"srv_wedges: {build} centre line at {rate} samples per servo bit: "
                      f"(A - B) / (A + B) mean {np.nanmean(pes):+.4f}, standard deviation "
                      f"{np.nanstd(pes):.4f} over {pes.size} wedges", flush=True)
    print(f"srv_wedges: {time.time() - begin:.0f} s")
    if missed:
        print("srv_wedges: targets missed: " + ", ".join(missed))
        return 1
    print("srv_wedges: every target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
