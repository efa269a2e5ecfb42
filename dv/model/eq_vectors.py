#!/usr/bin/env python3
"""Vectors for the eq unit test, both builds, from eq_model."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import eq_model  # noqa: E402

SEED = 4242
CLOCKS = 12000
PIPELINE = 4
# Main cursor of every set, tap 4 (the large build's center, the small build's C+1)
CURSOR = 4


def make_set(g, mu_acq, mu_trk, leak, gear, thresh, limit, tone_window, freeze, center_gain,
             tone_miss=eq_model.TONE_DEFAULTS["tone_miss"],
             tone_hyst=eq_model.TONE_DEFAULTS["tone_hyst"]):
    taps = [0] * 10
    taps[CURSOR] = center_gain
    taps[CURSOR + 1] = -20
    taps[CURSOR - 2] = 12
    return {"g0": g[0], "g1": g[1], "g2": g[2], "eq_mu_acq": mu_acq, "eq_mu_trk": mu_trk,
            "eq_leak": leak, "eq_gear": gear, "eq_err_thresh": thresh, "eq_err_limit": limit,
            "tone_window": tone_window, "tone_miss": tone_miss, "tone_hyst": tone_hyst,
            "eq_freeze": freeze, "tap_init": taps}


SETS = [
    # Full adaptation, moderate steps
    make_set((8, 16, 8), 8, 11, 0, 300, 12, 200, 0, 0, 128),
    # Large steps to reach the rails, leakage, tone and runaway guards
    make_set((6, 16, 10), 0, 1, 2, 50, 4, 60, 24, 0, 128, tone_miss=16, tone_hyst=16),
    # Frozen by the global bit
    make_set((8, 16, 8), 3, 3, 0, 100, 12, 255, 0, 1, 64),
    # Small steps with strong leakage and a late gearshift
    make_set((-8, 20, 4), 9, 12, 1, 100, 20, 255, 8, 0, 128, tone_miss=0, tone_hyst=0),
    # Largest steps, never shifting, to drive sign-sign taps to both rails
    make_set((8, 16, 8), 0, 0, 0, 65535, 255, 255, 0, 0, 64),
]


class Plan:
    """Per-clock control and data choices for one build."""

    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.rng = rng
        self.rows = []
        self.bits = []
        self.set = 0

    def clock(self, **fields):
        row = {"set": self.set, "set_load": 0, "gate": 0, "start": 0, "locked": 0,
               "data_field": 0, "hold": 0, "restore": 0, "tap_hold": 0, "ta_active": 0,
               "ta_erase": 0,
               "dfe_valid": 1,
               "known": 0, "pattern": None, "noise": 1.0, "erase": 0.01,
               "force_ref": None, "constant": None}
        row.update(fields)
        self.rows.append(row)


def build_plan(lanes, rng):
    plan = Plan(lanes, rng)

    # Reset and idle
    for _ in range(5):
        plan.clock(dfe_valid=0)
    plan.set = 0
    plan.clock(set_load=1)
    for _ in range(14):
        plan.clock()

    # Sector on set 0: training, sync mark, data field, then restore
    for t in range(20, 1200):
        fields = {"gate": 1, "start": int(t == 24), "locked": int(t >= 60)}
        if 24 <= t < 300:
            fields["known"] = 1
        elif t >= 340:
            fields["data_field"] = 1
        fields["hold"] = int(100 <= t < 110)
        fields["tap_hold"] = int(200 <= t < 230 or 500 <= t < 504)
        fields["ta_active"] = int(150 <= t < 156)
        # Erase spans: one inside the hold of the loops, a single clock and a short run on
        # the data field, where the clocks without a valid sample make the reach uneven
        fields["ta_erase"] = int(151 <= t < 154 or t == 620 or 900 <= t < 903)
        fields["dfe_valid"] = int(rng.random() > 0.1)
        plan.clock(**fields)
    for t in range(1200, 1210):
        plan.clock(restore=int(t == 1205))

    # Sector on set 1: rails, leakage, tone freeze, runaway revert at the gate fall
    plan.set = 1
    plan.clock(set_load=1)
    for t in range(1211, 1220):
        plan.clock()
    for t in range(1220, 2000):
        fields = {"gate": 1, "start": int(t == 1222), "locked": int(t >= 1240)}
        if 1222 <= t < 1400:
            fields["known"] = 1
            fields["noise"] = 12.0
        elif t >= 1400:
            fields["data_field"] = 1
            if 1700 <= t < 1900:
                fields["pattern"] = (1, 1, 0, 0)
            if t >= 1900:
                fields["noise"] = 20.0
        plan.clock(**fields)
    for t in range(2000, 2010):
        plan.clock()

    # Sector on set 2: frozen taps
    plan.set = 2
    plan.clock(set_load=1)
    for t in range(2011, 2020):
        plan.clock()
    for t in range(2020, 2300):
        plan.clock(gate=1, start=int(t == 2022), known=int(t >= 2022))
    for t in range(2300, 2310):
        plan.clock()

    # Sector on set 3: strong leakage, gearshift, short tone window
    plan.set = 3
    plan.clock(set_load=1)
    for t in range(2311, 2320):
        plan.clock()
    for t in range(2320, 3200):
        fields = {"gate": 1, "start": int(t == 2325)}
        if 2325 <= t < 2600:
            fields["known"] = 1
        elif t >= 2600:
            fields["data_field"] = 1
            fields["tap_hold"] = int(2700 <= t < 2740)
            if 2900 <= t < 2960:
                fields["pattern"] = (1, 0)
        plan.clock(**fields)
    for t in range(3200, 3300):
        plan.clock()

    # A commit and a restore while the gate is high drop the updates in flight
    for t in range(3300, 4000):
        fields = {"gate": int(t < 3950), "start": int(t == 3350), "known": int(t >= 3350)}
        if t == 3500:
            plan.set = 0
            fields["set_load"] = 1
        fields["restore"] = int(t == 3700)
        fields["hold"] = int(3800 <= t < 3803)
        plan.clock(**fields)

    # Unreachable known levels on a constant small input push every free tap up, then down
    plan.set = 4
    plan.clock(set_load=1)
    for t in range(4001, 4010):
        plan.clock()
    for t in range(4010, CLOCKS - 50):
        force = 63 if t < 6600 else -64
        plan.clock(gate=1, start=int(t == 4012), known=int(t >= 4012), force_ref=force,
                   constant=1)
    for t in range(CLOCKS - 50, CLOCKS):
        plan.clock()
    return plan.rows


def samples_for(rows, lanes, rng):
    """Bits, dfe samples and, four clocks later, the reference levels of every clock."""
    history = [1, 0, 1]
    pattern_phase = 0
    levels = []
    index = []
    for row in rows:
        zone = SETS[row["set"]]
        row["sample"] = []
        row["erasure"] = []
        row["first"] = len(levels)
        for _ in range(lanes):
            if row["pattern"] is not None:
                bit = row["pattern"][pattern_phase % len(row["pattern"])]
                pattern_phase += 1
            else:
                bit = int(rng.integers(0, 2))
            history.append(bit)
            a = [2 * b - 1 for b in history[-4:]]
            level = eq_model.target_level(zone["g0"], zone["g1"], zone["g2"], history[-3:])
            x = 2 * level + 3 * a[0] - 2 * a[3] + rng.normal(0.0, row["noise"])
            if row["constant"] is not None:
                x = row["constant"]
            row["sample"].append(eq_model.sat(int(round(x)), 8))
            row["erasure"].append(int(rng.random() < row["erase"]))
            if row["dfe_valid"]:
                levels.append(level)
        index.append(row["first"] if row["dfe_valid"] else None)

    # Known levels follow the output, which trails the input by the pipeline and the cursor
    for t, row in enumerate(rows):
        row["ref_valid"] = [0] * lanes
        row["ref_level"] = [0] * lanes
        source = index[t - PIPELINE] if t >= PIPELINE else None
        for lane in range(lanes):
            k = None if source is None else source + lane - CURSOR
            if row["known"] and k is not None and k >= 0 and rng.random() > 0.05:
                row["ref_valid"][lane] = 1
                row["ref_level"][lane] = levels[k]
                if row["force_ref"] is not None:
                    row["ref_level"][lane] = row["force_ref"]
    return rows


def fmt(values):
    return " ".join(str(v) for v in values)


def signed(values):
    return " ".join(f"{v:+d}" for v in values)


def write_build(out, name, cfg, rng):
    lanes = cfg["lanes"]
    rows = samples_for(build_plan(lanes, rng), lanes, rng)
    print(f"eq_vectors: {name}: running the model over {len(rows)} clocks")
    records = eq_model.run(cfg, SETS, rows)

    with open(out / f"stim_{name}.txt", "w") as handle:
        for r in rows:
            head = [r["set"], r["set_load"], r["gate"], r["start"], r["locked"],
                    r["data_field"], r["hold"], r["restore"], r["tap_hold"], r["ta_active"],
                    r["ta_erase"], r["dfe_valid"]]
            handle.write(" ".join([fmt(head), fmt(r["erasure"]), signed(r["sample"]),
                                   fmt(r["ref_valid"]), signed(r["ref_level"])]) + "\n")
    with open(out / f"exp_{name}.txt", "w") as handle:
        for e in records:
            handle.write(" ".join([str(e["eq_valid"]), fmt(e["eq_erasure"]),
                                   signed(e["eq_sample"]), signed(e["eq_level"]),
                                   signed(e["eq_err"]), signed(e["acc"]),
                                   fmt([e["tone"], e["runaway"]])]) + "\n")

    # Report what the vectors reach
    accs = np.array([e["acc"] for e in records])
    top = (1 << 23) - 1
    moved = np.any(np.diff(accs, axis=0) != 0, axis=0)
    print(f"eq_vectors: {name}: taps at the upper rail in {int(np.sum(accs == top))} "
          f"tap-clocks, at the lower rail in {int(np.sum(accs == -top - 1))}")
    print(f"eq_vectors: {name}: taps that moved: {moved.astype(int).tolist()}")
    runaway = [t for t, e in enumerate(records) if e["runaway"]]
    tone = [t for t, e in enumerate(records) if e["tone"]]
    enabled = sum(e["lms_enable"] for e in records)
    print(f"eq_vectors: {name}: runaway in {len(runaway)} clocks"
          + (f" from {runaway[0]} to {runaway[-1]}" if runaway else ""))
    print(f"eq_vectors: {name}: tone freeze in {len(tone)} clocks"
          + (f" from {tone[0]} to {tone[-1]}" if tone else ""))
    print(f"eq_vectors: {name}: adaptation enabled in {enabled} clocks")
    return records


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "sets.txt", "w") as handle:
        for z in SETS:
            head = [z["g0"], z["g1"], z["g2"]]
            rest = [z[name] for name in ("eq_mu_acq", "eq_mu_trk", "eq_leak", "eq_gear",
                                         "eq_err_thresh", "eq_err_limit", "tone_window",
                                         "tone_miss", "tone_hyst", "eq_freeze")]
            handle.write(" ".join([signed(head), fmt(rest), signed(z["tap_init"])]) + "\n")
    write_build(out, "large", eq_model.LARGE, np.random.default_rng(SEED))
    write_build(out, "small", eq_model.SMALL, np.random.default_rng(SEED + 1))
    print(f"eq_vectors: wrote {out}")


if __name__ == "__main__":
    main()
