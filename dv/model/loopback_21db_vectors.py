#!/usr/bin/env python3
"""Vectors for the write-then-read loopback at 21 dB with the detector adapting."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import loopback_vectors, top_21db_vectors  # noqa: E402

if __name__ == "__main__":
    loopback_vectors.main(top_21db_vectors.SNR_DB, detector=True, tag="loopback_21db_vectors")
