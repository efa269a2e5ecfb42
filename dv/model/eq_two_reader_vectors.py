#!/usr/bin/env python3
"""Two-reader vectors for the eq unit test, large build, from eq_model."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import eq_model  # noqa: E402

SEED = 5151
PIPELINE = 4
CURSOR = 4
TOP = (1 << (eq_model.ACC_W - 1)) - 1
BOTTOM = -TOP - 1


def make_set(g, mu_acq, mu_trk, leak, gear, thresh, limit, tone_window, two_reader,
             primary=0, rd_delay=0, scale=(64, 64)):
    tap_init = [0] * 10
    tap_init[CURSOR] = 128
    tap_init[CURSOR + 1] = -20
    tap_init[CURSOR - 2] = 12
    pri = [0] * 10
    pri[CURSOR] = scale[0]
    pri[CURSOR + 1] = -10
    pri[CURSOR - 2] = 6
    sec = [0] * 10
    sec[CURSOR] = scale[1]
    sec[CURSOR - 1] = 9
    sec[CURSOR + 1] = -14
    sec[CURSOR + 3] = 3
    return {"g0": g[0], "g1": g[1], "g2": g[2], "eq_mu_acq": mu_acq, "eq_mu_trk": mu_trk,
            "eq_leak": leak, "eq_gear": gear, "eq_err_thresh": thresh, "eq_err_limit": limit,
            "tone_window": tone_window, "tone_miss": eq_model.TONE_DEFAULTS["tone_miss"],
            "tone_hyst": eq_model.TONE_DEFAULTS["tone_hyst"], "eq_freeze": 0,
            "tap_init": tap_init, "two_reader": two_reader, "primary": primary,
            "rd_delay": rd_delay, "comb_tap_pri": pri, "comb_tap_sec": sec}


SETS = [
    # Two readers, moderate steps, a gearshift
    make_set((8, 16, 8), 8, 10, 0, 400, 14, 255, 0, 1, primary=1, rd_delay=5),
    # Two readers with leakage and large steps
    make_set((6, 16, 10), 4, 5, 2, 200, 14, 255, 0, 1, rd_delay=11, scale=(80, 40)),
    # One-reader zone: its combination taps are ignored and the secondary input is cut
    make_set((8, 16, 8), 6, 8, 1, 300, 14, 255, 0, 0, primary=1, rd_delay=7),
    # Two readers at the largest steps, to drive every free tap to both rails
    make_set((8, 16, 8), 0, 0, 0, 65535, 255, 255, 0, 1, scale=(32, 32)),
    # Two readers with strong leakage at small steps
    make_set((-8, 20, 4), 9, 11, 1, 100, 20, 255, 0, 1, rd_delay=3),
]


class Plan:
    """Per-clock control and data choices."""

    def __init__(self):
        self.rows = []
        self.set = 0
        self.fallback = 0

    def clock(self, **fields):
        row = {"set": self.set, "set_load": 0, "gate": 0, "start": 0, "locked": 0,
               "data_field": 0, "hold": 0, "restore": 0, "tap_hold": 0, "ta_active": 0,
               "ta_erase": 0, "dfe_valid": 1, "fallback_start": 0,
               "known": 0, "noise": 1.0, "erase": 0.01, "sec_erase": 0.01,
               "force_ref": None, "constant": None, "sec_mode": "channel"}
        row.update(fields)

        # The fallback register as dsg_rd_ctl keeps it
        row["fallback"] = self.fallback
        if row["fallback_start"]:
            self.fallback = 1
        if not row["gate"] or row["set_load"]:
            self.fallback = 0
        self.rows.append(row)


def sector(plan, first, last, start, known_end, **extra):
    """One gate from first to last with the start at start and training up to known_end."""
    for t in range(first, last):
        fields = {"gate": 1, "start": int(t == start), "locked": int(t >= start + 30)}
        if start <= t < known_end:
            fields["known"] = 1
        elif t >= known_end + 40:
            fields["data_field"] = 1
        for name, rule in extra.items():
            fields[name] = rule(t)
        plan.clock(**fields)


def build_plan(rng):
    plan = Plan()

    # Reset and idle, then the first two-reader set
    for _ in range(5):
        plan.clock(dfe_valid=0)
    plan.set = 0
    plan.clock(set_load=1)
    for _ in range(14):
        plan.clock()

    # Two-reader sector: training, data field, holds, erase spans and gaps in the samples
    sector(plan, 20, 1300, 24, 400,
           hold=lambda t: int(100 <= t < 110),
           tap_hold=lambda t: int(200 <= t < 230),
           ta_active=lambda t: int(150 <= t < 156),
           ta_erase=lambda t: int(151 <= t < 154 or t == 700),
           dfe_valid=lambda t: int(rng.random() > 0.1))
    for _ in range(10):
        plan.clock()

    # The next sector starts from the carried-over taps, with independent secondary data
    sector(plan, 1310, 1700, 1314, 1500,
           sec_mode=lambda t: "random" if 1400 <= t < 1450 else "channel")
    for _ in range(10):
        plan.clock()

    # Fallback: the secondary shows no tone, the one-reader taps run, then the gate fall
    # restores the combination's taps
    sector(plan, 1710, 2300, 1716, 1900, fallback_start=lambda t: int(t == 1716),
           sec_mode=lambda t: "random", sec_erase=lambda t: 0.05)
    for _ in range(12):
        plan.clock()

    # A two-reader sector after the fallback
    sector(plan, 2312, 2700, 2316, 2500)
    for _ in range(10):
        plan.clock()

    # Leakage at large steps, a restore and a commit inside the gate
    plan.set = 1
    plan.clock(set_load=1)
    for _ in range(9):
        plan.clock()
    sector(plan, 2720, 3600, 2724, 3000, restore=lambda t: int(t == 3300),
           noise=lambda t: 6.0 if t >= 3400 else 1.0)
    for t in range(3600, 3605):
        plan.clock()
    sector(plan, 3605, 3900, 3608, 3700,
           set_load=lambda t: int(t == 3750))
    for _ in range(10):
        plan.clock()

    # A fallback whose start meets updates in flight, then a set load in the fallback
    plan.set = 1
    sector(plan, 3910, 4300, 3912, 4100, fallback_start=lambda t: int(t == 3990))
    for _ in range(6):
        plan.clock()
    sector(plan, 4306, 4500, 4308, 4400, fallback_start=lambda t: int(t == 4308),
           set_load=lambda t: int(t == 4420))
    for _ in range(10):
        plan.clock()

    # One-reader zone with a live secondary input and its own erasure marks
    plan.set = 2
    plan.clock(set_load=1)
    for _ in range(9):
        plan.clock(sec_erase=0.2)
    sector(plan, 4520, 5400, 4524, 4800, sec_mode=lambda t: "random",
           sec_erase=lambda t: 0.1)
    for _ in range(10):
        plan.clock(sec_erase=0.2)

    # Strong leakage on two readers
    plan.set = 4
    plan.clock(set_load=1)
    for _ in range(9):
        plan.clock()
    sector(plan, 5420, 6300, 5424, 5800)
    for _ in range(10):
        plan.clock()

    # Unreachable known levels on constant inputs push every free tap up, then down; the
    # secondary's input has the other sign for a while, so its taps cross the other way
    plan.set = 3
    plan.clock(set_load=1)
    for _ in range(9):
        plan.clock()
    for t in range(6320, 9000):
        force = 63 if t < 7600 else -64
        sec = 1 if t < 7000 or 7600 <= t < 8300 else -1
        plan.clock(gate=1, start=int(t == 6322), known=int(t >= 6322), force_ref=force,
                   constant=(1, sec), erase=0.0, sec_erase=0.0)
    for _ in range(20):
        plan.clock()
    return plan.rows


def resolve(row, name, t):
    value = row[name]
    return value(t) if callable(value) else value


def samples_for(rows, lanes, rng):
    """Bits, both readers' samples and, four clocks later, the reference levels."""
    history = [1, 0, 1]
    levels = []
    index = []
    for t, row in enumerate(rows):
        for name in ("noise", "erase", "sec_erase", "sec_mode"):
            row[name] = resolve(row, name, t)
        zone = SETS[row["set"]]
        row["first"] = len(levels)
        row["sample"] = []
        row["erasure"] = []
        row["sec_sample"] = []
        row["sec_erasure"] = []
        for _ in range(lanes):
            bit = int(rng.integers(0, 2))
            history.append(bit)
            a = [2 * b - 1 for b in history[-4:]]
            level = eq_model.target_level(zone["g0"], zone["g1"], zone["g2"], history[-3:])
            x = 2 * level + 3 * a[0] - 2 * a[3] + rng.normal(0.0, row["noise"])

            # The secondary reads the same bits through another response and its own noise
            if row["sec_mode"] == "random":
                xs = rng.integers(-128, 128)
            else:
                xs = 2 * level - 4 * a[1] + 5 * a[3] + rng.normal(0.0, 2.0 * row["noise"])
            if row["constant"] is not None:
                x, xs = row["constant"]
            row["sample"].append(eq_model.sat(int(round(x)), 8))
            row["sec_sample"].append(eq_model.sat(int(round(xs)), 8))
            row["erasure"].append(int(rng.random() < row["erase"]))
            row["sec_erasure"].append(int(rng.random() < row["sec_erase"]))
            if row["dfe_valid"]:
                levels.append(level)
        index.append(row["first"] if row["dfe_valid"] else None)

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


def run_model(cfg, rows):
    eq = eq_model.Eq(cfg)
    records = []
    for row in rows:
        zone = SETS[row["set"]]
        ctl = eq_model.Ctl(**{name: row[name] for name in eq_model.CTL_FIELDS})
        records.append(eq.step(zone, {"eq_freeze": 0}, row["set_load"], ctl, row["ta_active"],
                               row["dfe_valid"], row["sample"], row["erasure"],
                               row["ref_valid"], row["ref_level"], row["ta_erase"],
                               sec_sample=row["sec_sample"], sec_erasure=row["sec_erasure"],
                               fallback_start=row["fallback_start"],
                               fallback=row["fallback"]))
    return records


def fmt(values):
    return " ".join(str(v) for v in values)


def signed(values):
    return " ".join(f"{v:+d}" for v in values)


def coverage(rows, records, taps):
    """Check that the vectors reach what the test is for; return the failures."""
    failures = []
    fixed = {(taps - 1) // 2 - 1, (taps - 1) // 2, (taps - 1) // 2 + 1}
    pri = np.array([r["acc"] for r in records])
    sec = np.array([r["acc_sec"] for r in records])
    for name, accs, free in (("primary", pri, [i for i in range(taps) if i not in fixed]),
                             ("secondary", sec, list(range(taps)))):
        top = [int(np.sum(accs[:, i] == TOP)) for i in range(taps)]
        bottom = [int(np.sum(accs[:, i] == BOTTOM)) for i in range(taps)]
        print(f"eq_two_reader_vectors: {name} tap-clocks at the upper rail {top}, "
              f"at the lower rail {bottom}")
        for i in free:
            if not top[i] or not bottom[i]:
                failures.append(f"{name} tap {i} misses a rail")

    # The secondary's constrained positions adapt and leak
    moved = np.any(np.diff(sec, axis=0) != 0, axis=0)
    print(f"eq_two_reader_vectors: secondary taps that moved: {moved.astype(int).tolist()}")
    if not all(moved):
        failures.append("a secondary tap never moved")

    # Leakage alone moves a tap in an update with a zero gradient on two readers
    leak_sets = {i for i, z in enumerate(SETS) if z["eq_leak"] and z["two_reader"]}
    leak_clocks = sum(1 for row in rows if row["set"] in leak_sets and row["gate"])
    print(f"eq_two_reader_vectors: {leak_clocks} gate clocks on two-reader sets with leakage")
    if not leak_clocks:
        failures.append("no leakage on two readers")

    # The one-reader zone keeps the secondary taps at zero with a live input
    one = [t for t, row in enumerate(rows) if not SETS[row["set"]]["two_reader"]
           and not row["set_load"] and any(row["sec_sample"]) and records[t]["eq_valid"]]
    print(f"eq_two_reader_vectors: {len(one)} output clocks in the one-reader zone with a "
          f"nonzero secondary input")
    if not one or any(any(records[t]["acc_sec"]) for t in one):
        failures.append("one-reader zone not covered or secondary taps nonzero in it")

    # Fallback starts and restores at the gate fall
    starts = [t for t, row in enumerate(rows) if row["fallback_start"]]
    falls = [t for t, row in enumerate(rows) if t and row["fallback"] and not row["gate"]]
    print(f"eq_two_reader_vectors: fallback starts in clocks {starts}, restores in {falls}")
    if not starts or not falls:
        failures.append("no fallback start or no restore")

    # Each restore returns both tap sets to their values at the gate rise
    for fall in falls:
        rise = max(t for t in range(fall) if rows[t]["gate"] and not rows[t - 1]["gate"])
        for name in ("acc", "acc_sec"):
            if records[fall + 1][name] != records[rise][name]:
                failures.append(f"{name} after the restore in clock {fall} differs from "
                                f"clock {rise}")
    enabled = sum(r["lms_enable"] for r in records)
    print(f"eq_two_reader_vectors: adaptation enabled in {enabled} clocks, runaway in "
          f"{sum(r['runaway'] for r in records)}, tone freeze in "
          f"{sum(r['tone'] for r in records)}")
    return failures


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    cfg = eq_model.LARGE
    lanes = cfg["lanes"]
    rng = np.random.default_rng(SEED)
    rows = samples_for(build_plan(rng), lanes, rng)
    print(f"eq_two_reader_vectors: running the model over {len(rows)} clocks", flush=True)
    records = run_model(cfg, rows)

    # Zone sets, the one-reader fields then the two-reader ones
    with open(out / "sets_two.txt", "w") as handle:
        for z in SETS:
            head = [z["g0"], z["g1"], z["g2"]]
            rest = [z[name] for name in ("eq_mu_acq", "eq_mu_trk", "eq_leak", "eq_gear",
                                         "eq_err_thresh", "eq_err_limit", "tone_window",
                                         "tone_miss", "tone_hyst", "eq_freeze")]
            two = [z["two_reader"], z["primary"], z["rd_delay"]]
            handle.write(" ".join([signed(head), fmt(rest), signed(z["tap_init"]), fmt(two),
                                   signed(z["comb_tap_pri"]), signed(z["comb_tap_sec"])])
                         + "\n")

    # Stimulus: the one-reader line, then the fallback flags and the secondary input
    with open(out / "stim_two.txt", "w") as handle:
        for r in rows:
            head = [r["set"], r["set_load"], r["gate"], r["start"], r["locked"],
                    r["data_field"], r["hold"], r["restore"], r["tap_hold"], r["ta_active"],
                    r["ta_erase"], r["dfe_valid"]]
            handle.write(" ".join([fmt(head), fmt(r["erasure"]), signed(r["sample"]),
                                   fmt(r["ref_valid"]), signed(r["ref_level"]),
                                   fmt([r["fallback_start"], r["fallback"]]),
                                   fmt(r["sec_erasure"]), signed(r["sec_sample"])]) + "\n")

    # Expected: the one-reader line, then the secondary taps
    with open(out / "exp_two.txt", "w") as handle:
        for e in records:
            handle.write(" ".join([str(e["eq_valid"]), fmt(e["eq_erasure"]),
                                   signed(e["eq_sample"]), signed(e["eq_level"]),
                                   signed(e["eq_err"]), signed(e["acc"]),
                                   fmt([e["tone"], e["runaway"]]), signed(e["acc_sec"])])
                         + "\n")

    failures = coverage(rows, records, cfg["taps"])

    # The same run with the secondary input zeroed in the one-reader zone gives the same results
    quiet = [dict(row) for row in rows]
    for row in quiet:
        if not SETS[row["set"]]["two_reader"]:
            row["sec_sample"] = [0] * lanes
            row["sec_erasure"] = [0] * lanes
    if run_model(cfg, quiet) != records:
        failures.append("the secondary input of the one-reader zone changes the results")
    for failure in failures:
        print(f"eq_two_reader_vectors: not reached: {failure}")
    print(f"eq_two_reader_vectors: wrote {out}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
