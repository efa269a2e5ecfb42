#!/usr/bin/env python3
"""Equalization target: converged output MSE against the Wiener optimum of the same tap count."""

import argparse
import pathlib
import subprocess
import sys

import numpy as np
import scipy.linalg

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_model, code, eq_model, frontend, top_vectors  # noqa: E402
from model import two_reader_sector, two_reader_wiener  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]

PW50 = 2.0
SNR_DB = 25.0
LIMIT_DB = 0.5
SEED = 9500
TRAINING_SEED = 9501
# PR4 taps at PW50/T 2.0, main cursor on tap 4
TAPS_PW20 = [-1, -1, -1, -62, 197, -62, -1, -2, -1, -1]


def pr4_taps(cfg):
    taps = list(TAPS_PW20)
    if cfg["lanes"] == 4:
        taps = TAPS_PW20[1:9] + [0, 0]
    return taps


def scenario(cfg, taps=None, seed=SEED):
    s = top_vectors.Scenario(cfg, seed, pw50=PW50, snr_db=SNR_DB)
    s.zone["tap_init"] = list(taps) if taps is not None else pr4_taps(cfg)
    return s


def training_taps(cfg, s=None):
    """Initial taps from the Wiener taps of a training sector with its own seed and data.

    The three center taps never adapt, so the zone must bring their shape, and a
    training run at the same PW50/T and SNR gives it. s is the training scenario,
    by default this script's own.
    """
    if s is None:
        s = scenario(cfg, seed=TRAINING_SEED)
    s.run()
    x, d, _ = samples(cfg, s)
    half = len(d) // 2
    r_matrix = x[half:].T @ x[half:] / (len(d) - half)
    p_vector = x[half:].T @ d[half:] / (len(d) - half)
    h = scipy.linalg.solve(r_matrix, p_vector, assume_a="pos")
    taps = [int(round(256 * value)) for value in h]
    return taps + [0] * (10 - len(taps))


def measure(cfg, s):
    """Converged MSE of the model run and the Wiener optimum on the same samples and bits."""
    x, d, errors = samples(cfg, s)
    half = len(d) // 2
    r_matrix = x[half:].T @ x[half:] / (len(d) - half)
    p_vector = x[half:].T @ d[half:] / (len(d) - half)
    h = scipy.linalg.solve(r_matrix, p_vector, assume_a="pos")
    wiener = float(np.mean((x[half:] @ h - d[half:]) ** 2))
    converged = float(np.mean(errors[half:] ** 2))
    return converged, wiener


def samples(cfg, s):
    """FIR windows, desired levels and output errors of every data-field sample."""
    lanes, taps = cfg["lanes"], cfg["taps"]
    found = [r for r in s.records if r["state"] in (acq_model.WAIT, acq_model.DATA)]
    if not found or s.model.events.get("mark") is None:
        raise SystemExit("eq_target: no sync mark in the model run")

    # Absolute sample numbers of eq outputs and dfe inputs (the FIR keeps the sample index)
    dfe = {}
    for r in s.records:
        if r["dfe_valid"]:
            for lane in range(lanes):
                dfe[r["clock"] * lanes + lane] = r["dfe_sample"][lane]
    info = [e for e in s.model.acq.log if e["found"] is not None]
    framing = info[-1]["found"] if info else None
    if framing is None:
        raise SystemExit("eq_target: the model never framed the data field")
    # The sequencer counts clocks from the zone load, LEAD_CLOCKS before clock 0
    start = (framing["m"] - frontend.LEAD_CLOCKS) * lanes + framing["r"]
    cw = code.encode(code.info_bits(s.host_words))

    # Desired level and FIR window of every data-field output, eq pipeline of 4 clocks
    g = (s.zone["g0"], s.zone["g1"], s.zone["g2"])
    windows, desired, errors = [], [], []
    for r in s.records:
        eq = r["eq"]
        if not (eq["eq_valid"] and r["ctl"].data_field):
            continue
        for lane in range(lanes):
            k = r["clock"] * lanes + lane
            j = k - start
            if j < 2 or j >= cw.size:
                continue
            source = (r["clock"] - 4) * lanes + lane
            window = [dfe.get(source - i) for i in range(taps)]
            if None in window:
                continue
            windows.append(window)
            desired.append(eq_model.target_level(*g, (int(cw[j - 2]), int(cw[j - 1]),
                                                       int(cw[j]))))
            errors.append(eq["eq_sample"][lane] - desired[-1])
    return (np.array(windows, dtype=float), np.array(desired, dtype=float),
            np.array(errors, dtype=float))


def run_rtl(vec, build):
    """Run the closed-loop front-end testbench on the scenario; True if equal in every clock."""
    listing = "tb_frontend.f" if build == "large" else "tb_frontend_small.f"
    log = vec / f"sim_{build}.log"
    cmd = ["bash", str(ROOT / "tools" / "sim.sh"), str(vec / f"sim_{build}"), "tb_frontend", "1",
           str(ROOT / "dv" / "tb" / listing), f"+vec={vec}"]
    with open(log, "w") as out:
        code = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT).returncode
    text = log.read_text(errors="replace")
    return code == 0 and "TEST PASSED" in text


def two_reader_training(cfg, pw50, snr_db, lead, rd_delay, seed=TRAINING_SEED,
                        preamble_len=200):
    """Combination taps and sec_amp_target of a two-reader zone from its training sector.

    The primary's one-reader taps come from the sector read in a one-reader
    zone, and the combination from the same sector read by both readers.
    """
    alone = two_reader_sector.Sector(cfg, seed, pw50=pw50, snr_db=snr_db, lead=lead,
                                     preamble_len=preamble_len)
    one = training_taps(cfg, alone)
    amp = two_reader_sector.magnitude(alone)
    pri, sec = two_reader_sector.training(cfg, seed, pw50, snr_db, lead, rd_delay, one, amp,
                                          preamble_len)
    return pri, sec, amp, one


def two_reader_main():
    """Converged MSE of both readers combined against the two-input Wiener optimum."""
    cfg = eq_model.LARGE
    lead = two_reader_wiener.LEAD
    rd_delay = lead[0]
    taps = cfg["taps"]
    print(f"eq_target: two readers, large build, PW50/T {PW50}, SNR {SNR_DB} dB per reader, "
          f"crosstalk {two_reader_wiener.NEIGHBOUR} of one neighbour per reader, secondary ahead "
          f"by {lead[0] + lead[1]} bits, rd_delay {rd_delay}, limit {LIMIT_DB} dB", flush=True)

    # Optimum on the generator's waveforms without the ADC and loops
    for phase in (0.0, 0.25, 0.5, 0.75):
        two, two_delay, one, one_delay, _ = two_reader_wiener.float_optimum(
            PW50, SNR_DB, taps, delay=rd_delay, lead=lead, phase=phase, seed=SEED)
        print(f"eq_target: float channel, phase {phase:.2f} bit: Wiener MSE {two:.3f} with both "
              f"readers (decision delay {two_delay}), {one:.3f} with the primary alone "
              f"(decision delay {one_delay}), {10 * np.log10(one / two):+.2f} dB", flush=True)

    # Zone taps from the training sector
    pri, sec, amp, one = two_reader_training(cfg, PW50, SNR_DB, lead, rd_delay)
    print(f"eq_target: one-reader taps of the primary {one[:taps]}", flush=True)
    print(f"eq_target: comb_tap_pri {pri[:taps]}, comb_tap_sec {sec[:taps]}, "
          f"sec_amp_target {amp}", flush=True)

    # Converged error of the measured sector
    s = two_reader_sector.Sector(cfg, SEED, pw50=PW50, snr_db=SNR_DB, lead=lead)
    s.combine(rd_delay, pri, sec, amp)
    events = s.run()
    print(f"eq_target: model events {events}", flush=True)
    rows, desired, errors = two_reader_sector.data_samples(cfg, s)
    half = len(desired) // 2
    _, wiener = two_reader_wiener.solve(rows[half:], desired[half:])
    _, alone = two_reader_wiener.solve(rows[half:, :taps], desired[half:])
    converged = float(np.mean(errors[half:] ** 2))
    gap_db = 10 * np.log10(converged / wiener)
    print(f"eq_target: two readers: MSE {converged:.3f}, two-input Wiener {wiener:.3f} "
          f"({taps} taps per reader), {gap_db:+.2f} dB; primary alone Wiener {alone:.3f}",
          flush=True)
    met = gap_db <= LIMIT_DB
    print(f"eq_target: two readers: {'meets' if met else 'misses'} the target")
    return 0 if met else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", nargs="?", default="build/eq_target")
    parser.add_argument("--two-reader", action="store_true",
                        help="measure both readers combined on the large build, model only")
    args = parser.parse_args()
    if args.two_reader:
        sys.exit(two_reader_main())
    vec = pathlib.Path(args.build).resolve()
    vec.mkdir(parents=True, exist_ok=True)
    print(f"eq_target: PW50/T {PW50}, SNR {SNR_DB} dB, limit {LIMIT_DB} dB over the Wiener MSE")
    failed = False
    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        taps = training_taps(cfg)
        print(f"eq_target: {build}: initial taps from the training sector {taps[:cfg['taps']]}",
              flush=True)
        s = scenario(cfg, taps)
        top_vectors.write_scenario(vec / "sector", s, check_data=False, check_records=True,
                                   registers=False)
        top_vectors.write_list(vec, build, ["sector"])
        converged, wiener = measure(cfg, s)
        gap_db = 10 * np.log10(converged / wiener)
        print(f"eq_target: {build}: MSE {converged:.3f}, Wiener {wiener:.3f} "
              f"({cfg['taps']} taps), {gap_db:+.2f} dB", flush=True)
        equal = run_rtl(vec, build)
        print(f"eq_target: {build}: the RTL front end "
              f"{'equals' if equal else 'differs from'} the model in every clock")
        verdict = "meets" if gap_db <= LIMIT_DB and equal else "misses"
        print(f"eq_target: {build}: {verdict} the target")
        failed |= gap_db > LIMIT_DB or not equal
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
