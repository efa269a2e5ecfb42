#!/usr/bin/env python3
"""Write the detector unit-test vectors for two engines of the large build (e2 subfolder)."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import det_vectors  # noqa: E402

if __name__ == "__main__":
    sys.exit(det_vectors.main({"e2": (2, 4)}))
