#!/usr/bin/env python3
"""Vectors for the inner-zone read and the zone swap at 21 dB with the detector adapting."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import top_21db_vectors, zone_vectors  # noqa: E402

# The reads take the waveform seeds of the 30 dB run, and SM1 must frame every read
if __name__ == "__main__":
    zone_vectors.main(tag="zone_21db_vectors", snr_db=top_21db_vectors.SNR_DB, detector=True)
