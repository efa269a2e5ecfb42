#!/usr/bin/env python3
"""Write the stream-component loopback files into the folder given."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, records  # noqa: E402

SEED = 31


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    scenario = records.Scenario()
    packets = []

    # Build records of every kind
    for n in range(3):
        words = code.random_host_words(rng)
        result = {"info": code.info_bits(words), "converged": True, "global_iters": 1 + n,
                  "local_iters": 2 + n}
        rec = scenario.captured(n, words, result)
        packets.append(list(words) + [rec.status()])
    rec = scenario.missed(4, records.END_SYNC_TIMEOUT)
    packets.append([rec.status()])
    rec = scenario.reclaimed(5)
    actual = rec.status() | (1 << 24) | (1 << 27) | (1 << 31)
    packets.append(list(rng.integers(0, 1 << 32, size=records.RECORD_WORDS)) + [actual])
    rec = scenario.missed(6, records.END_NO_ZONE)
    packets.append([rec.status()])
    scenario.channel_reset(cut_seq=6)
    rec = scenario.records[-1]
    packets.append([0] * records.RECORD_WORDS + [rec.status()])
    words = code.random_host_words(rng)
    rec = scenario.captured(7, words, {"info": code.info_bits(words), "converged": True,
                                       "global_iters": 2, "local_iters": 4})
    packets.append(list(words) + [rec.status()])

    # Plant one wrong expected word in the last record
    scenario.records[-1].words = scenario.records[-1].words.copy()
    scenario.records[-1].words[500] ^= 0x10
    scenario.write(out / "records.txt")

    sectors = [records.WriteSector(np.array(p, dtype=np.uint32)) for p in packets]
    sectors[1].stall_at = 700
    sectors[1].stall_len = 50
    records.write_sectors(out / "packets.txt", sectors)
    print(f"axis loop: {len(packets)} packets, one planted data error")
    return 0


if __name__ == "__main__":
    sys.exit(main())
