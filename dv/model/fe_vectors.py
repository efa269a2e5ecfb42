#!/usr/bin/env python3
"""Vectors for tb_fe_model: a waveform, a code sequence and the expected samples."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import fe_model, waveform  # noqa: E402

SEED = 7001
BITS = 26000
PHASE_OFFSET = 40 * 128 + 37
LANE_COUNTS = (8, 4)


def code_sequence(rng):
    codes = []
    phase, gain, pole = 10, 128, 4

    # Hold every code
    for _ in range(200):
        codes.append((phase, gain, pole))

    # Ramp the phase forward and back through the wrap
    for _ in range(100):
        phase = (phase + 5) & 127
        codes.append((phase, gain, pole))
    for _ in range(100):
        phase = (phase - 7) & 127
        codes.append((phase, gain, pole))

    # Take the largest steps each way, and a step of exactly 64
    for k in range(60):
        phase = (phase + (63 if k % 2 == 0 else -64)) & 127
        codes.append((phase, gain, pole))
    phase = (phase + 64) & 127
    codes.append((phase, gain, pole))
    for k in range(40):
        phase = (phase + (63 if k % 3 == 0 else -61)) & 127
        codes.append((phase, gain, pole))

    # Sweep the gain over every code, phase wandering
    for gain in list(range(256)) + list(range(255, -1, -3)):
        phase = (phase + int(rng.integers(-3, 4))) & 127
        codes.append((phase, gain, pole))
    gain = 128

    # Step the pole through every code across the asperity
    for pole in list(range(16)) + list(range(15, -1, -1)):
        for _ in range(24):
            codes.append((phase, gain, pole))
    pole = 4

    # Random codes
    for _ in range(600):
        phase = (phase + int(rng.integers(-64, 64))) & 127
        codes.append((phase, int(rng.integers(0, 256)), int(rng.integers(0, 16))))

    # Run on until the 4-lane model also runs out of waveform
    while len(codes) < 7000:
        phase = (phase + int(rng.integers(-2, 3))) & 127
        codes.append((phase, 128, 4))
    return codes


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    print("fe_vectors: generating waveform")
    bits = rng.integers(0, 2, BITS)
    # Asperities under each build's pole sweep, and a large one that clips
    asperities = [(4600, 4.0, 20, 400), (8600, 4.0, 20, 400), (20000, 8.0, 10, 2000)]
    wave = waveform.make(bits, pw50=2.5, snr_db=21.0, gain_ref=128,
                         asperities=asperities, seed=SEED)
    waveform.write_hex(out / "wave.hex", wave)

    codes = code_sequence(rng)
    packed = [(p << 16) | (g << 8) | q for p, g, q in codes]
    waveform.write_hex(out / "codes.hex", packed)

    for lanes in LANE_COUNTS:
        print(f"fe_vectors: playing {len(codes)} clocks at {lanes} lanes")
        front_end = fe_model.FrontEnd(wave, lanes, PHASE_OFFSET)
        words = []
        valid_count = 0
        for phase, gain, pole in codes:
            samples = front_end.step(phase, gain, pole)
            value = 0
            if samples is not None:
                valid_count += 1
                value = 1 << 63
                for lane, sample in enumerate(samples):
                    value |= (sample & 63) << (6 * lane)
            words.append(value)
        if valid_count == len(codes):
            sys.exit("fe_vectors: the code sequence never reaches the end of the waveform")
        print(f"fe_vectors: {valid_count} valid words at {lanes} lanes")
        with open(out / f"expected_{lanes}.hex", "w") as handle:
            handle.write("".join(f"{w:016x}\n" for w in words))

    with open(out / "meta.txt", "w") as handle:
        handle.write(f"{wave.size} {len(codes)} {PHASE_OFFSET}\n")
    print(f"fe_vectors: wrote {out}")


if __name__ == "__main__":
    main()
