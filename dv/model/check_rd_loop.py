#!/usr/bin/env python3
"""Check the closed-loop model's two-reader reads of the large build."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import backend, eq_model, frontend, records, regmap, top_vectors  # noqa: E402
from model import waveform  # noqa: E402

CFG = eq_model.LARGE
SEED = 9300
SNR_DB = 25.0
PW50 = 2.5
# Mean |dfe_sample| of random data at the nominal gain, in half ADC steps
AMP_TARGET = 17
# Bits from the first preamble bit by which a two-reader read must have locked
LOCK_BITS = 200


def two_zone(zone, delay, primary=0, **extra):
    """The default zone combining both readers with half the one-reader taps each."""
    half = [int(round(v / 2)) for v in top_vectors.PR4_TAPS]
    out = dict(zone, two_reader=1, primary=primary, rd_delay=delay, comb_tap_pri=half,
               comb_tap_sec=half, sec_gain_init=zone["gain_init"], sec_asym_a=0,
               sec_agc_shift=9, sec_ofs_shift=9, sec_amp_target=AMP_TARGET)
    out.update(extra)
    return out


def read(scenario, zone, glb, waves):
    """Run one sector; return the records and the figures that the checks use."""
    s = scenario
    recs, model = frontend.run(CFG, zone, glb, waves, s.phase_offset, s.gate_rise, s.gate_fall,
                               s.clocks)
    lanes = CFG["lanes"]
    beats = [r for r in recs if r["cap"]["beat"]]
    status = frontend.sector_readers(recs)
    out = {"events": dict(model.events), "status": status, "decoded": False,
           "closed": any(r["cap"]["close"] for r in recs)}
    lock = model.events.get("lock")
    out["lock_bits"] = None if lock is None else (lock - s.preamble_clock) * lanes
    if beats and beats[-1]["cap"]["last"]:
        values = np.array([v for r in beats for v in r["cap"]["cap_sample"]], dtype=np.int64)
        samples = ((values & 0x7F) ^ 0x40) - 0x40
        erasures = ((values >> 7) & 1).astype(bool)
        result = backend.run_sector(samples, erasures, (zone["g0"], zone["g1"], zone["g2"]),
                                    glb["sm2"] & 0xF, zone["iter_local"], zone["iter_global"],
                                    zone["ldpc_offset"], 16)
        rec = records.decoded(0, top_vectors.ZONE_INDEX, s.host_words, result)
        out["decoded"] = bool(rec.crc_ok and rec.converged)
        out["erasures"] = int(erasures.sum())
    out["words"] = [regmap.last_readers_word(x["rd_info"], lanes) for x in status]
    return recs, out


def check(condition, what, failures):
    if not condition:
        failures.append(what)
        print(f"check_rd_loop: FAIL {what}")


def main():
    failures = []
    s = top_vectors.Scenario(CFG, SEED, snr_db=SNR_DB)
    glb = s.glb
    print("check_rd_loop: one-reader reference read")
    base, _ = frontend.run(CFG, s.zone, glb, s.wave, s.phase_offset, s.gate_rise, s.gate_fall,
                           s.clocks)

    # One-reader zones read exactly as the one-reader model, whatever the other reader plays
    primary_wave, secondary_wave = waveform.make_two_reader(s.bits, PW50, (SNR_DB, 10.0),
                                                            lead=(5, 0.5), seed=SEED)
    for first in (0, 1):
        zone = dict(two_zone(s.zone, 5, first), two_reader=0, sec_gain_init=77)
        waves = waveform.by_reader(s.wave, secondary_wave, first)
        print(f"check_rd_loop: one-reader zone with reader {first} as the primary")
        recs, _ = frontend.run(CFG, zone, glb, waves, s.phase_offset, s.gate_rise,
                               s.gate_fall, s.clocks)
        same = all(a["fe_phase"] == b["fe_phase"] and a["cap"] == b["cap"]
                   and a["ctl"] == b["ctl"] and a["fe_gain"] == b["fe_gain_rd"][first]
                   and a["fe_pole"] == b["fe_pole_rd"][first]
                   and b["fe_gain_rd"][1 - first] == 77
                   and b["fe_pole_rd"][1 - first] == zone["pole_code"]
                   for a, b in zip(base, recs))
        check(len(recs) == len(base) and same,
              f"one-reader zone of reader {first} differs from the one-reader model", failures)

    # Two-reader reads at 25 dB, whole and fractional leads, either reader primary
    cases = [("whole lead", (3, 0.0), 0), ("fractional lead", (8, 0.375), 0),
             ("reader 1 primary", (5, 0.0), 1), ("longest delay", (15, 0.25), 0)]
    for index, (name, lead, first) in enumerate(cases):
        waves = waveform.make_two_reader(s.bits, PW50, (SNR_DB, SNR_DB), lead=lead,
                                         seed=SEED + index)
        zone = two_zone(s.zone, lead[0], first)
        _, out = read(s, zone, glb, waveform.by_reader(*waves, first))
        print(f"check_rd_loop: {name}: lock at {out['lock_bits']} bits, mark "
              f"{out['events'].get('mark')}, decoded {out['decoded']}, "
              f"LAST_READERS {out['words'][0]:08x}")
        check(out["lock_bits"] is not None and out["lock_bits"] <= LOCK_BITS,
              f"{name}: no lock within {LOCK_BITS} bits", failures)
        check(out["events"].get("mark") == 1, f"{name}: SM1 not found", failures)
        check(out["decoded"], f"{name}: sector not decoded", failures)
        info = out["status"][0]["rd_info"]
        check(info["two_reader"] == 1 and info["primary"] == first and not info["fallback"],
              f"{name}: reader status {info}", failures)

    # Fallbacks: a silent secondary, a railing one and one that clips with a tone
    asperity_glb = dict(glb, ta_enable=1)
    falls = [
        ("silent secondary", {"level": (1.0, 0.0)}, glb, {}),
        ("railing secondary", {"asperities": ((), ((s.lead_bits - 200, 3.0, 4, 20000),))},
         asperity_glb, {"ta_level": 20, "ta_clip_count": 16, "ta_hold": 2}),
        ("clipping secondary", {"gain_error_db": (0.0, 12.0)}, asperity_glb,
         {"ta_level": 255, "ta_clip_count": 8, "ta_hold": 2}),
    ]
    for name, channel, read_glb, fields in falls:
        waves = waveform.make_two_reader(s.bits, PW50, (SNR_DB, SNR_DB), lead=(3, 0.0),
                                         seed=SEED, **channel)
        zone = two_zone(s.zone, 3, **fields)
        recs, out = read(s, zone, read_glb, list(waves))
        start = out["events"].get("start")
        info = out["status"][0]["rd_info"] if out["status"] else {}
        print(f"check_rd_loop: {name}: fallback in clock {out['events'].get('fallback')}, "
              f"decoded {out['decoded']}, LAST_READERS {out['words'][0]:08x}")
        check(start is not None and out["events"].get("fallback") == start,
              f"{name}: no fallback in the start clock", failures)
        check(out["decoded"], f"{name}: sector not decoded", failures)
        check(info.get("fallback") == 1 and out["status"][0]["no_sums"] == 1,
              f"{name}: reader status {info}", failures)
        last = next(r["clock"] for r in recs if r["cap"]["last"] or r["cap"]["close"])
        taps = recs[last - 1]["eq"]
        check(not any(taps["acc_sec"]), f"{name}: secondary taps not cleared", failures)
        check(recs[-1]["eq"]["acc_sec"] == [v << 14 for v in zone["comb_tap_sec"]],
              f"{name}: secondary taps not restored at the gate fall", failures)

    if failures:
        print(f"check_rd_loop: {len(failures)} checks failed")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
