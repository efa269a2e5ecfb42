#!/usr/bin/env python3
"""Vectors for the write-path testbench: host words, sector bits and precompensation codes."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2]))

from dv.model import code, write_model  # noqa: E402

SECTORS = 14
PREAMBLE_LEN = 128
GAP_LEN = 64
SM_LEN = 24
SM1 = 0x00A5F3C1
SM2 = 0x0096E71B
PRECOMP = [0x0, 0x3, 0x5, 0x6, 0x9, 0xA, 0xC, 0xF]
SEED = 2026


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    zone = {"preamble_len": PREAMBLE_LEN, "gap_len": GAP_LEN, "precomp": PRECOMP}
    glb = {"sm1": SM1, "sm2": SM2, "sm_len": SM_LEN}
    print(f"wr_vectors: {SECTORS} sectors into {out}")
    for sector in range(SECTORS):
        words = code.random_host_words(rng)
        bits, codes = write_model.sector(words, zone, glb)
        (out / f"wr_words_{sector}.hex").write_text("".join(f"{int(w):08x}\n" for w in words))
        (out / f"wr_bits_{sector}.bin").write_text("".join(f"{int(b)}\n" for b in bits))
        (out / f"wr_pc_{sector}.hex").write_text("".join(f"{int(c):x}\n" for c in codes))
    (out / "wr_setup.txt").write_text(
        f"{PREAMBLE_LEN} {GAP_LEN} {SM_LEN} {SM1:08x} {SM2:08x} "
        + " ".join(f"{c:x}" for c in PRECOMP) + f" {len(bits)}\n")
    print(f"wr_vectors: sector length {len(bits)} bits")


if __name__ == "__main__":
    main()
