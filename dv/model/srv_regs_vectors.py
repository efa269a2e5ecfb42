#!/usr/bin/env python3
"""Servo register cases for tb_regs from the register map.

Usage: srv_regs_vectors.py VEC_DIR
Writes srv_regs.txt, one line a step:

  reset <address> <value>       reset value of a servo format register
  write <address> <data> <refused> <label>
  two_mask <word> <mask>        stored bits of two-reader zone word 16 + word
  readers <lanes> <value>       READERS of the build with this lane count
  last_readers <lanes> <info> <value>   LAST_READERS of a packed reader status

All numbers are hexadecimal. A write line gives the whole word and whether the register
refuses it (PSLVERR, register unchanged). The SRV_SAM writes walk the rule of SRV_SAM at
its edges: for every length and tolerance the widest window it takes and the first one it
refuses, for every length and window the highest tolerance and the one above, and for every
window and tolerance the shortest length and the one below.
"""

import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import regmap, srv_model  # noqa: E402

LENGTHS = range(8, 17)
WINDOWS = range(0, 16)
TOLERANCES = range(0, 4)


def sam_word(sam, length, window, tol):
    fmt = {"sam": sam, "sam_len": length, "sam_window": window, "sam_tol": tol}
    return regmap.srv_format_words(dict(srv_model.DEFAULT_FMT, **fmt))[regmap.SRV_SAM]


def accepted(length, window, tol):
    return regmap.srv_sam_accepted({"sam_len": length, "sam_window": window, "sam_tol": tol})


def edge_pairs():
    """(length, window, tol, what) at both sides of each edge of the rule."""
    out = []

    # Window too wide for the length and tolerance
    for length in LENGTHS:
        for tol in TOLERANCES:
            taken = [w for w in WINDOWS if accepted(length, w, tol)]
            if taken and taken[-1] < WINDOWS[-1]:
                out.append((length, taken[-1], tol, "widest window"))
                out.append((length, taken[-1] + 1, tol, "window one wider"))

    # Tolerance too high for the length and window
    for length in LENGTHS:
        for window in WINDOWS:
            taken = [t for t in TOLERANCES if accepted(length, window, t)]
            if taken and taken[-1] < TOLERANCES[-1]:
                out.append((length, window, taken[-1], "highest tolerance"))
                out.append((length, window, taken[-1] + 1, "tolerance one higher"))
            if not taken:
                out.append((length, window, 0, "no tolerance"))

    # Length too short for the window and tolerance
    for window in WINDOWS:
        for tol in TOLERANCES:
            taken = [n for n in LENGTHS if accepted(n, window, tol)]
            if taken and taken[0] > LENGTHS[0]:
                out.append((taken[0], window, tol, "shortest length"))
                out.append((taken[0] - 1, window, tol, "length one shorter"))
    return out


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    lines = []

    # Reset values of the format registers
    reset = regmap.srv_register_reset()
    for address in regmap.SRV_FORMAT_REGISTERS:
        lines.append(f"reset {address:03x} {reset[address]:08x}")
    print(f"srv_regs_vectors: SRV_SAM resets to {reset[regmap.SRV_SAM]:08x}, SRV_WEAK to "
          f"{reset[regmap.SRV_WEAK]:08x}", flush=True)

    # SRV_SAM at both sides of every edge of its rule, with a pattern that changes each time
    refused = 0
    for n, (length, window, tol, what) in enumerate(edge_pairs()):
        sam = (0x9E37 * (n + 1)) & 0xFFFF
        refuse = not accepted(length, window, tol)
        refused += refuse
        label = f"{what.replace(' ', '_')}_len{length}_win{window}_tol{tol}"
        lines.append(f"write {regmap.SRV_SAM:03x} {sam_word(sam, length, window, tol):08x} "
                     f"{int(refuse)} {label}")

    # SRV_WEAK takes any value of its field, and the bits above it are not stored
    for value in (0, 1, 4095, 0xFFFFFFFF, 0x1234_5A5A):
        lines.append(f"write {regmap.SRV_WEAK:03x} {value:08x} 0 weak_{value:x}")

    # Leave SRV_SAM and SRV_WEAK at their reset values
    for address in (regmap.SRV_SAM, regmap.SRV_WEAK):
        lines.append(f"write {address:03x} {reset[address]:08x} 0 back_to_reset")

    # Two-reader words with every field at all ones, and the reader registers of both builds
    full = {"two_reader": 1, "primary": 1, "rd_delay": 15, "sec_agc_shift": 15,
            "sec_ofs_shift": 15, "sec_amp_target": 255, "sec_gain_init": 255, "sec_asym_a": -1,
            "comb_tap_pri": [-1] * 10, "comb_tap_sec": [-1] * 10}
    for w, mask in enumerate(regmap.zone_two_words(full)):
        lines.append(f"two_mask {w} {mask:08x}")
    rng = random.Random(16)
    for lanes, readers in sorted(regmap.READERS_VALUE.items()):
        lines.append(f"readers {lanes} {readers}")
        for _ in range(8):
            info = {"amp0": rng.randrange(256), "amp1": rng.randrange(256),
                    "primary": rng.randrange(2), "two_reader": rng.randrange(2),
                    "fallback": rng.randrange(2)}
            packed = (info["amp0"] | info["amp1"] << 8 | info["primary"] << 16
                      | info["two_reader"] << 17 | info["fallback"] << 18)
            lines.append(f"last_readers {lanes} {packed:08x} "
                         f"{regmap.last_readers_word(info, lanes):08x}")
    (out / "srv_regs.txt").write_text("\n".join(lines) + "\n")
    print(f"srv_regs_vectors: {len(lines)} lines, {refused} refused SRV_SAM writes; wrote "
          f"{out / 'srv_regs.txt'}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
