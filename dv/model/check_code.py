#!/usr/bin/env python3
"""Code model check: encoder, CRC, scrambler and sector layout."""

import pathlib
import sys
import zlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code  # noqa: E402

SEED = 20261220
SECTORS = 16
DENSE_SECTORS = 3

failures = []


def expect(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL:", message)


def key_reference(count):
    # Step the scrambler as a list of bits, bit 0 first
    s = [(code.SCRAMBLE_SEED >> b) & 1 for b in range(16)]
    out = []
    for _ in range(count):
        out.append(s[0])
        f = s[0] ^ s[2] ^ s[3] ^ s[5]
        s = s[1:] + [f]
    return np.array(out, dtype=np.uint8)


def prbs_reference(count):
    s = [1] * 7
    out = []
    for _ in range(count):
        o = s[6] ^ s[5]
        s = [o] + s[:6]
        out.append(o)
    return np.array(out, dtype=np.uint8)


def main():
    rng = np.random.default_rng(SEED)

    # Check the CRC against zlib
    print("crc: check value and random sectors")
    expect(code.crc32_bytes(b"123456789") == 0xCBF43926, "CRC-32 check value")
    for _ in range(8):
        words = code.random_host_words(rng)
        expect(code.host_crc(words) == zlib.crc32(code.words_to_bytes(words)), "CRC against zlib")

    # Check scrambler and gap sequence against plain step-by-step versions
    print("scrambler and PRBS-7: step-by-step references")
    expect(np.array_equal(code.scramble_key(), key_reference(code.INFO_BITS)), "scrambler key")
    prbs = code.prbs7(1024)
    expect(np.array_equal(prbs, prbs_reference(1024)), "PRBS-7 sequence")
    expect(np.array_equal(prbs[:127], prbs[127:254]), "PRBS-7 period 127")
    expect(prbs[:127].sum() == 64, "PRBS-7 has 64 ones per period")

    # Encode random sectors, check H c and the round trip
    print(f"encoder: {SECTORS} random sectors")
    h = code.dense_h()
    infos = []
    for n in range(SECTORS):
        words = code.random_host_words(rng)
        info = code.info_bits(words)
        cw = code.encode(info)
        expect(cw.size == code.CODE_BITS, "codeword length")
        expect(np.array_equal(cw[: code.INFO_BITS], info), "systematic information part")
        expect(code.is_codeword(cw), f"sector {n}: block syndrome is zero")
        expect(not ((h @ cw) & 1).any(), f"sector {n}: dense H c is zero")
        host, crc_ok = code.recover_words(cw[: code.INFO_BITS])
        expect(crc_ok and np.array_equal(host, words), f"sector {n}: descramble round trip")
        flipped = cw.copy()
        flipped[rng.integers(code.CODE_BITS)] ^= 1
        expect(not code.is_codeword(flipped), f"sector {n}: one flipped bit breaks the syndrome")
        infos.append(info)

    # Check linearity on two sectors
    a = code.encode(infos[0])
    b = code.encode(infos[1])
    expect(np.array_equal(code.encode(infos[0] ^ infos[1]), a ^ b), "encoder is linear")

    # Compare with the dense elimination solve
    print(f"encoder: dense GF(2) elimination on {DENSE_SECTORS} sectors")
    dense = code.encode_dense(infos[:DENSE_SECTORS])
    for n in range(DENSE_SECTORS):
        expect(np.array_equal(dense[n], code.encode(infos[n])), f"sector {n}: dense solve matches")
    zero = code.encode(np.zeros(code.INFO_BITS, dtype=np.uint8))
    expect(not zero.any(), "all-zero information gives the all-zero codeword")

    # Check the sector layout
    print("sector layout: field order and lengths")
    zone = {"preamble_len": 96, "gap_len": 64}
    glb = {"sm1": 0xA35C, "sm2": 0x5CA3, "sm_len": 16}
    words = code.random_host_words(rng)
    bits = code.sector_bits(words, zone, glb)
    expect(bits.size == 96 + 16 + 64 + 16 + code.CODE_BITS + code.POST_BITS, "sector length")
    expect(np.array_equal(bits[:8], [1, 1, 0, 0, 1, 1, 0, 0]), "preamble starts 1,1,0,0")
    expect(np.array_equal(bits[96:112], [(0xA35C >> (15 - k)) & 1 for k in range(16)]), "SM1 MSB first")
    expect(np.array_equal(bits[112:176], prbs_reference(64)), "gap is PRBS-7")
    expect(np.array_equal(bits[176:192], [(0x5CA3 >> (15 - k)) & 1 for k in range(16)]), "SM2 MSB first")
    expect(np.array_equal(bits[192:192 + code.CODE_BITS], code.encode(code.info_bits(words))), "data field")
    expect(np.array_equal(bits[-64:], np.tile([1, 1, 0, 0], 16)), "postamble")

    if failures:
        print(f"TEST FAILED: {len(failures)} checks failed")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
