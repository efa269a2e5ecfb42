#!/usr/bin/env python3
"""Vectors for the thermal asperities through dsg_top at the operating SNR."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import asperity_vectors, top_21db_vectors, top_vectors  # noqa: E402

# Leave each sector alone in the buffer until it has finished. At 21 dB a sector can take
# two global iterations, each a detector pass and a decoder run (about 7,400 clocks in the
# small build), and back-to-back reads would then reclaim it, which the expected records
# do not model.
SETTLE_CLOCKS = 16000


def detector_zone(lanes):
    """Prediction and level adaptation as in the 21 dB sector, the levels seeded from the target."""
    return dict(top_21db_vectors.DETECTOR, det_level=top_vectors.default_zone(lanes)["det_level"])


if __name__ == "__main__":
    asperity_vectors.main(top_21db_vectors.SNR_DB, detector_zone, SETTLE_CLOCKS,
                          "asperity_21db_vectors")
