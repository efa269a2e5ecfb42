#!/usr/bin/env python3
"""Write result-entry vectors for the formatter testbench.

Each sector is 1,023 random host words and their CRC-32, scrambled with the
16-bit sector LFSR and packed into the 128 result words of an entry.  One
sector has a flipped data bit, so its CRC fails.
"""
import os
import random
import sys
import zlib

HOST_WORDS = 1023
INFO_BITS = 32768
RES_WORD_BITS = 256
SECTORS = 4
BAD_SECTOR = 3


def scramble_keys():
    state = 0xACE1
    keys = []
    for _ in range(INFO_BITS):
        keys.append(state & 1)
        feedback = (state ^ (state >> 2) ^ (state >> 3) ^ (state >> 5)) & 1
        state = (state >> 1) | (feedback << 15)
    return keys


def word_bits(words):
    bits = []
    for word in words:
        bits.extend((word >> b) & 1 for b in range(32))
    return bits


def bits_words(bits):
    return [sum(bits[32 * w + b] << b for b in range(32)) for w in range(len(bits) // 32)]


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = random.Random(20261220)
    keys = scramble_keys()
    with open(os.path.join(out, "fmt_entries.hex"), "w") as entries, \
         open(os.path.join(out, "fmt_words.hex"), "w") as plain, \
         open(os.path.join(out, "fmt_crc.txt"), "w") as flags:
        for sector in range(SECTORS):
            print(f"fmt_prep: sector {sector}")
            host = [rng.getrandbits(32) for _ in range(HOST_WORDS)]
            data = b"".join(w.to_bytes(4, "little") for w in host)
            crc = zlib.crc32(data) & 0xFFFFFFFF
            bits = word_bits(host + [crc])
            scrambled = [b ^ k for b, k in zip(bits, keys)]
            if sector == BAD_SECTOR:
                scrambled[32 * 5 + 3] ^= 1
            for c in range(INFO_BITS // RES_WORD_BITS):
                value = 0
                for i in range(RES_WORD_BITS):
                    value |= scrambled[RES_WORD_BITS * c + i] << i
                entries.write(f"{value:064x}\n")
            received = bits_words([b ^ k for b, k in zip(scrambled, keys)])
            for word in received[:HOST_WORDS]:
                plain.write(f"{word:08x}\n")
            data_rx = b"".join(w.to_bytes(4, "little") for w in received[:HOST_WORDS])
            ok = (zlib.crc32(data_rx) & 0xFFFFFFFF) == received[HOST_WORDS]
            flags.write(f"{int(ok)}\n")
            print(f"fmt_prep: sector {sector} crc {'good' if ok else 'bad'}")
    print(f"fmt_prep: wrote {SECTORS} sectors to {out}")


if __name__ == "__main__":
    main()
