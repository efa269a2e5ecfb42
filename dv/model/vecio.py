"""Hexadecimal vector files for the unit testbenches."""

import numpy as np


def pack_hex(values, width, digits=None):
    """Pack values (element i at bits [width*i+width-1 : width*i]) into one hex line."""
    mask = (1 << width) - 1
    word = 0
    for i, v in enumerate(np.asarray(values).reshape(-1).tolist()):
        word |= (int(v) & mask) << (width * i)
    if digits is None:
        digits = (width * len(np.asarray(values).reshape(-1)) + 3) // 4
    return f"{word:0{digits}x}"


def unpack_hex(line, width, count, signed=True):
    word = int(line, 16)
    mask = (1 << width) - 1
    out = []
    for i in range(count):
        v = (word >> (width * i)) & mask
        if signed and v >> (width - 1):
            v -= 1 << width
        out.append(v)
    return np.array(out, dtype=np.int64)


def write_lines(path, lines):
    with open(path, "w") as f:
        for line in lines:
            f.write(line + "\n")


def write_llr_words(path, llr):
    """One line per block column, 256 six-bit LLRs, bit i at bits 6i+5..6i."""
    write_lines(path, [pack_hex(row, 6, 384) for row in np.asarray(llr).reshape(-1, 256)])


def write_bit_words(path, bits):
    """One line per 256-bit word, bit i of the word at bit i."""
    write_lines(path, [pack_hex(row, 1, 64) for row in np.asarray(bits).reshape(-1, 256)])
