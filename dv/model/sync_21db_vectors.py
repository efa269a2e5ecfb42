#!/usr/bin/env python3
"""Vectors for the sync and asymmetry reads at 21 dB with the detector adapting."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import sync_vectors, top_21db_vectors  # noqa: E402

# The reads take the waveform seeds of the 30 dB run, and SM1 must frame the normal read. A
# build whose reads lose their case in the model gets no scenario list, so that only its own
# row fails.
if __name__ == "__main__":
    sync_vectors.main(tag="sync_21db_vectors", snr_db=top_21db_vectors.SNR_DB, detector=True,
                      partial=True)
