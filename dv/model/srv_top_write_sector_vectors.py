#!/usr/bin/env python3
"""Vectors for a servo gate raised during a write sector, through dsg_top."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import srv_top_vectors  # noqa: E402

if __name__ == "__main__":
    srv_top_vectors.main("write_sector")
