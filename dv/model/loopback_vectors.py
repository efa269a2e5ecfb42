#!/usr/bin/env python3
"""Vectors for the write-then-read loopback test of both builds."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, eq_model, regmap, top_vectors, waveform, write_model  # noqa: E402

SEED = 7300
SECTORS = 2
ZONE_INDEX = 3
PW50 = 2.5
SNR_DB = 30.0
START_BIT = 16
LEAD_CLOCKS = 48
TAIL_CLOCKS = 64
GATE_HOLD_CLOCKS = 16
DRAIN_CLOCKS = 200000
PRECOMP = [0x0, 0x3, 0x5, 0x6, 0x9, 0xA, 0xC, 0xF]

# Status word fields that the loopback checks
STATUS_SEQ = 0xFF
STATUS_ZONE = 0x1F << 8
STATUS_REASON = 0x7 << 21
STATUS_HAS_DATA = 1 << 24
STATUS_CRC_OK = 1 << 25
STATUS_CONVERGED = 1 << 26
STATUS_PARTIAL = 1 << 27
STATUS_SM2_FRAMED = 1 << 28
STATUS_ABORTED = 1 << 30
STATUS_ERROR = 1 << 31
STATUS_MASK = (STATUS_SEQ | STATUS_ZONE | STATUS_REASON | STATUS_HAS_DATA | STATUS_CRC_OK
               | STATUS_CONVERGED | STATUS_PARTIAL | STATUS_SM2_FRAMED | STATUS_ABORTED
               | STATUS_ERROR)


def zone_for(lanes):
    zone = top_vectors.default_zone(lanes)
    zone["precomp"] = list(PRECOMP)
    return zone


def expected_status(seq):
    return seq | (ZONE_INDEX << 8) | STATUS_HAS_DATA | STATUS_CRC_OK | STATUS_CONVERGED


def write_sector_files(out, index, words, bits, codes):
    (out / f"words_{index}.hex").write_text("".join(f"{int(w):08x}\n" for w in words))
    (out / f"bits_{index}.bin").write_text("".join(f"{int(b)}\n" for b in bits))
    (out / f"codes_{index}.hex").write_text("".join(f"{int(c):x}\n" for c in codes))


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    glb = top_vectors.default_glb()

    # Draw the host words and model the write port
    sectors = []
    for index in range(SECTORS):
        words = code.random_host_words(rng)
        bits, codes = write_model.sector(words, zone_for(8), glb)
        write_sector_files(out, index, words, bits, codes)
        sectors.append((words, bits))
        print(f"loopback_vectors: sector {index}, {bits.size} bits, "
              f"{int(np.count_nonzero(codes))} nonzero precompensation codes")

    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        lanes = cfg["lanes"]
        zone = zone_for(lanes)

        # Check that the zone's fields give the bits modelled above
        for words, bits in sectors:
            again, _ = write_model.sector(words, zone, glb)
            if not np.array_equal(again, bits):
                sys.exit(f"loopback_vectors: {build} zone gives other sector bits")

        # Turn each modelled sector into a read-back waveform behind a lead-in
        meta = []
        for index, (words, bits) in enumerate(sectors):
            lead = rng.integers(0, 2, START_BIT + lanes * LEAD_CLOCKS)
            tail = rng.integers(0, 2, lanes * TAIL_CLOCKS)
            stream = np.concatenate([lead, bits, tail])
            wave = waveform.make(stream, PW50, SNR_DB, gain_ref=zone["gain_init"],
                                 seed=SEED + 10 * index + lanes)
            waveform.write_hex(out / f"wave_{build}_{index}.hex", wave)
            preamble_clock = LEAD_CLOCKS + 1
            gate_fall = preamble_clock + (bits.size + lanes - 1) // lanes + GATE_HOLD_CLOCKS
            meta.append(f"{wave.size} {waveform.OVERSAMPLE * START_BIT} {gate_fall + 16} "
                        f"{preamble_clock} {gate_fall}")
            print(f"loopback_vectors: {build} waveform {index}, {wave.size} words, "
                  f"gate {preamble_clock} to {gate_fall}")
        with open(out / f"meta_{build}.txt", "w") as handle:
            handle.write(f"{SECTORS} {sectors[0][1].size} {DRAIN_CLOCKS}\n")
            handle.write("\n".join(meta) + "\n")

        # Expect one decoded record per read gate, in order
        with open(out / f"records_{build}.txt", "w") as handle:
            for index, (words, _) in enumerate(sectors):
                handle.write(f"R {code.HOST_WORDS} 1 {expected_status(index):08x} "
                             f"{STATUS_MASK:08x}\n")
                handle.write("".join(f"{int(w):08x}\n" for w in words))
        last = expected_status(SECTORS - 1)
        with open(out / f"last_{build}.txt", "w") as handle:
            handle.write(f"{last:08x} {STATUS_MASK:08x}\n")

        # Program the zone over APB
        with open(out / f"apb_{build}.txt", "w") as handle:
            for line in regmap.commit_zone(ZONE_INDEX, zone, glb, lanes):
                handle.write(line + "\n")
    print(f"loopback_vectors: wrote {out}")


if __name__ == "__main__":
    main()
