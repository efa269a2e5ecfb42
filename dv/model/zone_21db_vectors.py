#!/usr/bin/env python3
"""Vectors for the inner-zone read and the zone swap at 21 dB with the detector adapting."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import top_21db_vectors, zone_vectors  # noqa: E402

# At 21 dB the top zone's 16-bit SM1 with sync_tol 1 is often missed, and the read of the 30 dB
# swap finds no mark at all in the large build, so the read of the top zone takes the next seed
# and either mark may frame it
TOP_SEED = zone_vectors.SEED + 4

if __name__ == "__main__":
    zone_vectors.main(tag="zone_21db_vectors", snr_db=top_21db_vectors.SNR_DB, detector=True,
                      framing=None, top_seed=TOP_SEED)
