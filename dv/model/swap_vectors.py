#!/usr/bin/env python3
"""Vectors for the top-level zone-swap test of both builds."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import zones_vectors  # noqa: E402

if __name__ == "__main__":
    zones_vectors.run(zones_vectors.swap_plan)
