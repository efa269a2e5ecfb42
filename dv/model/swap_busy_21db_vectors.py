#!/usr/bin/env python3
"""Vectors for the zone swap over busy sectors with the new zone read at 21 dB."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import swap_busy_vectors, top_21db_vectors  # noqa: E402

# The reads of the old zone keep the SNRs of the base run, because with all three at 21 dB
# no sector of the old zone has a later pass after the reload of the running set
NEW_SNR_DB = (top_21db_vectors.SNR_DB,) * len(swap_busy_vectors.NEW_SNR_DB)

if __name__ == "__main__":
    swap_busy_vectors.main(new_snr=NEW_SNR_DB, tag="swap_busy_21db_vectors")
