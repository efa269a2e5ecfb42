#!/usr/bin/env python3
"""Vectors for the top-level closed-loop tests of both builds."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, eq_model, frontend, regmap, waveform  # noqa: E402

SEED = 9100
ZONE_INDEX = 3
# The end-to-end sector runs above the acquisition target's SNR, so that a wrong
# record points at the design and not at the noise
SECTOR_SNR_DB = 30.0

# Equalizer taps for the target (8, 0, -8) on the Lorentzian channel at PW50/T 2.5
PR4_TAPS = [-1, -2, 5, -80, 199, -80, 5, -2, 0, -1]


def default_zone(lanes, preamble_len=200):
    taps = list(PR4_TAPS)
    if lanes == 4:
        # Eight taps, with the main cursor on tap 3
        taps = PR4_TAPS[1:9] + [0, 0]
    return {
        "g0": 8, "g1": 0, "g2": -8,
        "preamble_len": preamble_len, "gap_len": 64, "sync_tol": 2, "sync_timeout": 400,
        "iter_local": 4, "iter_global": 2, "ldpc_offset": 1,
        "tap_init": taps,
        "eq_mu_acq": 10, "eq_mu_trk": 12, "eq_leak": 0, "eq_gear": 400,
        "eq_err_thresh": 10, "eq_err_limit": 255,
        "gain_init": 128, "agc_acq": 4, "agc_trk": 7, "agc_gear": 200,
        "tim_kp_acq": 6, "tim_kp_trk": 8, "tim_ki_acq": 12, "tim_ki_trk": 14, "tim_gear": 200,
        "tim_freq": 0, "dfe_acq": 6, "dfe_trk": 9, "asym_a": 0,
        "ta_level": 255, "ta_clip_count": 255, "pole_code": 4, "pole_ta": 12,
        "tone_window": 0,
        "det_level": [eq_model.target_level(8, 0, -8, (b & 1, (b >> 1) & 1, (b >> 2) & 1))
                      for b in range(8)],
        "precomp": [0] * 8,
    }


def default_glb():
    return {"sm1": 0xA5C3, "sm2": 0x3C5A, "sm_len": 16, "eq_freeze": 0, "loop_freeze": 0,
            "ta_enable": 0}


class Scenario:
    """One sector behind a lead-in, with its waveform, gate and expected values."""

    def __init__(self, cfg, seed, pw50=2.5, snr_db=21.0, gain_error_db=0.0, phase=0,
                 preamble_len=200, lead_clocks=48, freq_ppm=0.0, gate_delay=0):
        self.cfg = cfg
        lanes = cfg["lanes"]
        self.zone = default_zone(lanes, preamble_len)
        self.glb = default_glb()
        rng = np.random.default_rng(seed)
        self.host_words = code.random_host_words(rng)
        sector = code.sector_bits(self.host_words, self.zone, self.glb)

        # Play starts 16 bits into the waveform and the preamble reaches the port in gate_rise
        self.start_bit = 16
        self.lead_bits = self.start_bit + lanes * lead_clocks
        lead = rng.integers(0, 2, self.lead_bits)
        tail = rng.integers(0, 2, 64 * lanes)
        self.bits = np.concatenate([lead, sector, tail])
        self.sector_bits = sector.size
        self.wave = waveform.make(self.bits, pw50, snr_db, gain_ref=self.zone["gain_init"],
                                  gain_error_db=gain_error_db, freq_ppm=freq_ppm, seed=seed)
        self.phase_offset = 128 * self.start_bit + phase
        self.preamble_clock = lead_clocks + 1
        self.gate_rise = self.preamble_clock + gate_delay
        end_clock = self.preamble_clock + (sector.size + lanes - 1) // lanes
        self.gate_fall = end_clock + 16
        self.clocks = self.gate_fall + 16

    def run(self):
        self.records, self.model = frontend.run(self.cfg, self.zone, self.glb, self.wave,
                                                self.phase_offset, self.gate_rise,
                                                self.gate_fall, self.clocks)
        return self.model.events


ZONE_FIELDS = ("g0", "g1", "g2", "preamble_len", "gap_len", "sync_tol", "sync_timeout",
               "iter_local", "iter_global", "ldpc_offset", "eq_mu_acq", "eq_mu_trk", "eq_leak",
               "eq_gear", "eq_err_thresh", "eq_err_limit", "gain_init", "agc_acq", "agc_trk",
               "agc_gear", "tim_kp_acq", "tim_kp_trk", "tim_ki_acq", "tim_ki_trk", "tim_gear",
               "tim_freq", "dfe_acq", "dfe_trk", "asym_a", "ta_level", "ta_clip_count",
               "pole_code", "pole_ta", "tone_window")
GLB_FIELDS = ("sm1", "sm2", "sm_len", "eq_freeze", "loop_freeze", "ta_enable")


def write_zone(path, zone, glb):
    """The zone set as name-value lines, for a testbench that drives the set directly."""
    with open(path, "w") as handle:
        for name in ZONE_FIELDS:
            handle.write(f"{name} {zone[name]}\n")
        for i, value in enumerate(zone["tap_init"]):
            handle.write(f"tap_init{i} {value}\n")
        for i, value in enumerate(zone["det_level"]):
            handle.write(f"det_level{i} {value}\n")
        for i, value in enumerate(zone["precomp"]):
            handle.write(f"precomp{i} {value}\n")
        for name in GLB_FIELDS:
            handle.write(f"{name} {glb[name]}\n")


def write_scenario(out, s, check_data, check_records=True, gate_drop_bits=None,
                   require_mark=True, registers=True):
    """Run the model and write one scenario's files into out/<name>... for one build."""
    lanes = s.cfg["lanes"]
    build = "large" if lanes == 8 else "small"
    out.mkdir(parents=True, exist_ok=True)
    if gate_drop_bits is not None:
        # End the read soon after the data field starts
        s.gate_fall = s.preamble_clock + (s.zone["preamble_len"] + 2 * s.glb["sm_len"]
                                     + s.zone["gap_len"] + gate_drop_bits) // lanes
        s.clocks = s.gate_fall + 16
    events = s.run()
    beats = sum(r["cap"]["beat"] for r in s.records)
    last = [r["clock"] for r in s.records if r["cap"]["last"]]
    print(f"top_vectors: {out.name} {build}: events {events}, {beats} beats")
    if gate_drop_bits is None and not last:
        sys.exit(f"top_vectors: {out.name} {build}: the model captured no complete sector")
    if require_mark and events.get("mark") != 1:
        sys.exit(f"top_vectors: {out.name} {build}: SM1 was not found in the model")

    waveform.write_hex(out / f"wave_{build}.hex", s.wave)
    with open(out / f"loop_{build}.txt", "w") as handle:
        for r in s.records:
            c = r["cap"]
            k = r["ctl"]
            ref_mask = sum(v << lane for lane, v in enumerate(r["ref_valid"]))
            fields = [r["fe_phase"], r["fe_gain"], r["fe_pole"], c["open"], c["beat"],
                      c["first"], c["last"], c["close"], c["reason"], c["sm2_framed"],
                      k.locked, k.gate, k.start, k.data_field, k.restore, ref_mask]
            fields += [v & 0xFF for v in c["cap_sample"]]
            handle.write(" ".join(str(v) for v in fields) + "\n")

    # One record: sequence 0, this zone, captured and decoded
    status = (ZONE_INDEX << 8) | (1 << 24)
    mask = 0xFF | (0x1F << 8) | (0x7 << 21) | (1 << 24)
    with open(out / f"records_{build}.txt", "w") as handle:
        if check_data:
            status |= (1 << 25) | (1 << 26)
            mask |= (1 << 25) | (1 << 26) | (1 << 31)
            handle.write(f"R 1023 1 {status:08x} {mask:08x}\n")
            handle.write("\n".join(f"{int(w):08x}" for w in s.host_words) + "\n")
        else:
            handle.write(f"R 1023 0 {status:08x} {mask:08x}\n")

    write_zone(out / f"zone_{build}.txt", s.zone, s.glb)
    if registers:
        with open(out / f"apb_{build}.txt", "w") as handle:
            for line in regmap.commit_zone(ZONE_INDEX, s.zone, s.glb, lanes):
                handle.write(line + "\n")
    with open(out / f"meta_{build}.txt", "w") as handle:
        handle.write(f"{s.wave.size} {s.phase_offset} {s.clocks} {s.gate_rise} {s.gate_fall} "
                     f"200000 {int(check_records)} {s.preamble_clock}\n")
    return events


def write_list(out, build, names):
    with open(out / f"scenarios_{build}.txt", "w") as handle:
        handle.write("\n".join(names) + "\n")


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        print(f"top_vectors: {build}: running the closed-loop model over one sector")
        write_scenario(out / "sector", Scenario(cfg, SEED, snr_db=SECTOR_SNR_DB), check_data=True)
        write_list(out, build, ["sector"])
    print(f"top_vectors: wrote {out}")


if __name__ == "__main__":
    main()
