#!/usr/bin/env python3
"""Vectors for the closed-loop sector at 21 dB on both builds."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import backend, code, eq_model, records, top_vectors  # noqa: E402

SEED = 9100
SNR_DB = 21.0
SCENARIO = "sector_21db"

# Detector settings for this operating point: the noise at the equalizer output
# is about 4.6 sample steps RMS, so every pattern starts at a variance of 21
# square steps, with one LLR step per half natural-log unit. The shifts give a
# loop gain near one half for a sector's worth of sums.
DETECTOR = {
    "det_var_init": 336,
    "det_mu_coef": 3,
    "det_mu_level": 5,
    "det_mu_var": 11,
    "det_llr_scale": 8,
    "det_np_enable": 1,
    "det_level_adapt": 1,
}


def slot_samples(model_records):
    # Collect the beats that the capture writes into the slot
    lanes = [v for r in model_records if r["cap"]["beat"] for v in r["cap"]["cap_sample"]]
    raw = np.array(lanes, dtype=np.int64)
    if raw.size != code.SLOT_BITS:
        sys.exit(f"top_21db_vectors: {raw.size} samples captured, {code.SLOT_BITS} expected")
    samples = ((raw & 0x7F) ^ 0x40) - 0x40
    erasures = (raw >> 7) & 1
    return samples, erasures.astype(bool)


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        print(f"top_21db_vectors: {build}: running the closed-loop model over one sector "
              f"at {SNR_DB} dB")
        scenario = top_vectors.Scenario(cfg, SEED, snr_db=SNR_DB)
        scenario.zone.update(DETECTOR)
        top_vectors.write_scenario(out / SCENARIO, scenario, check_data=True)

        # Predict the record from the back-end model on the captured slot
        samples, erasures = slot_samples(scenario.records)
        engines = 16 if cfg["lanes"] == 8 else 8
        desc = backend.descriptor(scenario.zone, scenario.glb, top_vectors.ZONE_INDEX,
                                    reload=True)
        chain = backend.Backend(engines)
        result = chain.sector(samples, erasures, desc, slot=0)
        expected = records.Scenario()
        rec = expected.captured(top_vectors.ZONE_INDEX, scenario.host_words, result)
        expected.write(out / SCENARIO / f"records_{build}.txt")
        words_wrong = int((np.asarray(rec.words) != scenario.host_words).sum())
        print(f"top_21db_vectors: {build}: converged {int(result['converged'])}, "
              f"{result['global_iters']} global and {result['local_iters']} local iterations, "
              f"sums applied {int(result['sums_applied'])}, {words_wrong} words wrong, "
              f"status {rec.status():08x}")
        top_vectors.write_list(out, build, [SCENARIO])
    print(f"top_21db_vectors: wrote {out}")


if __name__ == "__main__":
    main()
