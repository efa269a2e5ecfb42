#!/usr/bin/env python3
"""Split the equalizer's excess MSE over the Wiener optimum into its parts.

Usage: eq_excess.py [--training-taps] [--mu-trk N] [--gear N] [--leak N] [--build B]
Runs the eq_target scenario on the model of each build and removes one effect
at a time from the measured MSE: output rounding, tap motion (misadjustment),
the bias of the mean taps, tap quantization and the three fixed center taps.
"""

import argparse
import pathlib
import sys

import numpy as np
import scipy.linalg

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import acq_model, code, eq_model, frontend  # noqa: E402
from model import eq_target  # noqa: E402

SCALE = 256.0


def collect(cfg, s):
    """Windows, desired levels, model outputs and the taps in use, per data-field sample."""
    lanes, taps = cfg["lanes"], cfg["taps"]
    dfe = {}
    for r in s.records:
        if r["dfe_valid"]:
            for lane in range(lanes):
                dfe[r["clock"] * lanes + lane] = r["dfe_sample"][lane]
    info = [e for e in s.model.acq.log if e["found"] is not None]
    if not info:
        raise SystemExit("eq_excess: the model never framed the data field")
    framing = info[-1]["found"]
    start = (framing["m"] - frontend.LEAD_CLOCKS) * lanes + framing["r"]
    cw = code.encode(code.info_bits(s.host_words))
    g = (s.zone["g0"], s.zone["g1"], s.zone["g2"])
    acc_by_clock = {r["clock"]: r["eq"]["acc"] for r in s.records}
    windows, desired, outputs, used = [], [], [], []
    for r in s.records:
        eq = r["eq"]
        if not (eq["eq_valid"] and r["ctl"].data_field):
            continue
        # The output of clock c left the FIR stage of clock c - 4 with that clock's taps
        acc = acc_by_clock.get(r["clock"] - 4)
        if acc is None:
            continue
        for lane in range(lanes):
            j = r["clock"] * lanes + lane - start
            if j < 2 or j >= cw.size:
                continue
            source = (r["clock"] - 4) * lanes + lane
            window = [dfe.get(source - i) for i in range(taps)]
            if None in window:
                continue
            windows.append(window)
            desired.append(eq_model.target_level(*g, (int(cw[j - 2]), int(cw[j - 1]),
                                                       int(cw[j]))))
            outputs.append(eq["eq_sample"][lane])
            used.append([a >> eq_model.ACC_FRAC for a in acc])
    return (np.array(windows, dtype=float), np.array(desired, dtype=float),
            np.array(outputs, dtype=float), np.array(used, dtype=float))


def constrained(x, d, fixed, values):
    """Least-squares taps with the fixed taps held at their values."""
    free = [i for i in range(x.shape[1]) if i not in fixed]
    rest = d - x[:, sorted(fixed)] @ np.array([values[i] for i in sorted(fixed)])
    r_matrix = x[:, free].T @ x[:, free] / len(d)
    p_vector = x[:, free].T @ rest / len(d)
    h_free = scipy.linalg.solve(r_matrix, p_vector, assume_a="pos")
    h = np.zeros(x.shape[1])
    h[free] = h_free
    for i in fixed:
        h[i] = values[i]
    return h


def mse(x, d, h):
    return float(np.mean((x @ h - d) ** 2))


def analyse(build, cfg, args):
    taps = None
    if args.training_taps:
        taps = eq_target.training_taps(cfg)
    s = eq_target.scenario(cfg, taps)
    if args.mu_trk is not None:
        s.zone["eq_mu_trk"] = args.mu_trk
    if args.gear is not None:
        s.zone["eq_gear"] = args.gear
    if args.leak is not None:
        s.zone["eq_leak"] = args.leak
    s.run()
    if s.model.events.get("mark") is None:
        print(f"eq_excess: {build}: no sync mark in the model run")
        return
    x, d, y, taps = collect(cfg, s)
    half = len(d) // 2
    x, d, y, taps = x[half:], d[half:], y[half:], taps[half:]
    center = (cfg["taps"] - 1) // 2
    fixed = {center - 1, center, center + 1}

    # Optimum taps, unconstrained and with the center taps fixed
    r_matrix = x.T @ x / len(d)
    p_vector = x.T @ d / len(d)
    h_wiener = scipy.linalg.solve(r_matrix, p_vector, assume_a="pos")
    wiener = mse(x, d, h_wiener)
    mean_taps = taps.mean(axis=0) / SCALE
    h_fixed = constrained(x, d, fixed, {i: mean_taps[i] for i in fixed})
    h_fixed_init = constrained(x, d, fixed, {i: s.zone["tap_init"][i] / SCALE for i in fixed})

    # Peel the effects off one at a time
    measured = float(np.mean((y - d) ** 2))
    float_out = float(np.mean(((x * taps).sum(axis=1) / SCALE - d) ** 2))
    averaged = mse(x, d, mean_taps)
    quantized = mse(x, d, np.round(h_fixed * SCALE) / SCALE)
    fixed_opt = mse(x, d, h_fixed)
    fixed_init = mse(x, d, h_fixed_init)

    def db(a, b):
        return 10 * np.log10(a / b)

    print(f"eq_excess: {build}: tap_init {s.zone['tap_init'][:cfg['taps']]}")
    print(f"eq_excess: {build}: {len(d)} samples, mu_trk {s.zone['eq_mu_trk']}, "
          f"gear {s.zone['eq_gear']}, leak {s.zone['eq_leak']}")
    rows = [
        ("measured MSE", measured, db(measured, wiener)),
        ("output rounding and saturation", measured - float_out, db(measured, float_out)),
        ("tap motion (LMS misadjustment)", float_out - averaged, db(float_out, averaged)),
        ("mean taps off the fixed-center optimum", averaged - quantized, db(averaged, quantized)),
        ("tap quantization (1/256)", quantized - fixed_opt, db(quantized, fixed_opt)),
        ("fixed center taps, as adapted", fixed_opt - wiener, db(fixed_opt, wiener)),
        ("fixed center taps, at tap_init", fixed_init - wiener, db(fixed_init, wiener)),
        ("Wiener MSE", wiener, 0.0),
    ]
    for name, value, gap in rows:
        print(f"eq_excess: {build}:   {name:<40} {value:8.4f}  {gap:+.3f} dB")
    print(f"eq_excess: {build}:   mean taps x256 {np.round(mean_taps * SCALE, 1).tolist()}")
    print(f"eq_excess: {build}:   Wiener taps x256 {np.round(h_wiener * SCALE, 1).tolist()}",
          flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--training-taps", action="store_true",
                        help="start from the taps of the training sector, as eq_target does")
    parser.add_argument("--mu-trk", type=int)
    parser.add_argument("--gear", type=int)
    parser.add_argument("--leak", type=int)
    parser.add_argument("--build", choices=["large", "small", "both"], default="both")
    args = parser.parse_args()
    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        if args.build in (build, "both"):
            analyse(build, cfg, args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
