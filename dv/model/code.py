"""Sector code model: CRC, scrambler, LDPC encoder and sector layout."""

import functools
import importlib.util
import pathlib

import numpy as np

CIRC = 256
BLOCK_ROWS = 16
BLOCK_COLS = 144
INFO_COLS = BLOCK_COLS - BLOCK_ROWS
CODE_BITS = CIRC * BLOCK_COLS
INFO_BITS = CIRC * INFO_COLS
HOST_WORDS = 1023
INFO_WORDS = HOST_WORDS + 1
POST_BITS = 64
SLOT_BITS = CODE_BITS + POST_BITS
EMPTY = -1
MIDDLE_ROW = 7
OUTER_SHIFT = 1

SCRAMBLE_SEED = 0xACE1
PRBS_SEED = 0x7F
CRC_POLY = 0xEDB88320

_GEN = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "dsg_code_gen.py"


@functools.lru_cache(maxsize=None)
def base_matrix():
    # Load the committed generator and return its base matrix as an array
    spec = importlib.util.spec_from_file_location("dsg_code_gen", _GEN)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return np.array(module.base_matrix(), dtype=np.int64)


@functools.lru_cache(maxsize=None)
def edges():
    # List the nonzero blocks as (row, column, shift)
    base = base_matrix()
    rows, cols = np.nonzero(base != EMPTY)
    return [(int(r), int(c), int(base[r, c])) for r, c in zip(rows, cols)]


def rotate(block, shift):
    """Bit i of the result is bit (i + shift) mod 256 of block (the P^shift product)."""
    return np.roll(block, -shift, axis=-1)


# CRC-32 (IEEE 802.3, reflected)

@functools.lru_cache(maxsize=None)
def _crc_table():
    table = np.zeros(256, dtype=np.uint32)
    for n in range(256):
        value = n
        for _ in range(8):
            value = (value >> 1) ^ CRC_POLY if value & 1 else value >> 1
        table[n] = value
    return table


def crc32_bytes(data):
    table = _crc_table()
    crc = 0xFFFFFFFF
    for byte in bytes(data):
        crc = int(table[(crc ^ byte) & 0xFF]) ^ (crc >> 8)
    return crc ^ 0xFFFFFFFF


def words_to_bytes(words):
    return np.asarray(words, dtype="<u4").tobytes()


def host_crc(host_words):
    return crc32_bytes(words_to_bytes(host_words))


# Bit and word packing

def words_to_bits(words):
    """Word w bit b becomes element 32w+b."""
    words = np.asarray(words, dtype=np.uint64)
    shifts = np.arange(32, dtype=np.uint64)
    return ((words[:, None] >> shifts[None, :]) & 1).astype(np.uint8).reshape(-1)


def bits_to_words(bits):
    bits = np.asarray(bits, dtype=np.uint64).reshape(-1, 32)
    return (bits << np.arange(32, dtype=np.uint64)[None, :]).sum(axis=1).astype(np.uint32)


# Scrambler

@functools.lru_cache(maxsize=None)
def _scramble_key_tuple():
    key = []
    state = SCRAMBLE_SEED
    for _ in range(INFO_BITS):
        key.append(state & 1)
        feedback = (state ^ (state >> 2) ^ (state >> 3) ^ (state >> 5)) & 1
        state = (feedback << 15) | (state >> 1)
    return tuple(key)


def scramble_key():
    return np.array(_scramble_key_tuple(), dtype=np.uint8)


def scramble(bits):
    """Scrambling and descrambling are the same XOR."""
    bits = np.asarray(bits, dtype=np.uint8)
    return bits ^ scramble_key()[: bits.size]


# Gap training sequence

def prbs7(count):
    out = np.zeros(count, dtype=np.uint8)
    state = PRBS_SEED
    for k in range(count):
        bit = ((state >> 6) ^ (state >> 5)) & 1
        state = ((state << 1) | bit) & 0x7F
        out[k] = bit
    return out


def tone(count):
    """Pattern 1,1,0,0 repeated from its first bit."""
    return np.array([1, 1, 0, 0] * ((count + 3) // 4), dtype=np.uint8)[:count]


def mark_bits(pattern, length):
    """Sync mark, bit length-1 first."""
    return np.array([(pattern >> b) & 1 for b in range(length - 1, -1, -1)], dtype=np.uint8)


# Information bits

def info_bits(host_words):
    """Host words plus CRC word, scrambled: the 32,768 information bits of the codeword."""
    host_words = np.asarray(host_words, dtype=np.uint32)
    assert host_words.size == HOST_WORDS
    words = np.append(host_words, np.uint32(host_crc(host_words)))
    return scramble(words_to_bits(words))


def recover_words(info):
    """Descramble decided information bits; return the 1,023 host words and the CRC check."""
    words = bits_to_words(scramble(np.asarray(info, dtype=np.uint8)[:INFO_BITS]))
    host = words[:HOST_WORDS]
    return host, int(words[HOST_WORDS]) == host_crc(host)


# Encoder

def row_sums(code_blocks):
    """Per block row, the XOR of the rotated blocks of the columns given (array C x 256)."""
    acc = np.zeros((BLOCK_ROWS, CIRC), dtype=np.uint8)
    ncols = code_blocks.shape[0]
    for r, c, s in edges():
        if c < ncols:
            acc[r] ^= rotate(code_blocks[c], s)
    return acc


def encode(info):
    """Forward substitution down the dual diagonal; returns the 36,864 codeword bits."""
    info = np.asarray(info, dtype=np.uint8).reshape(INFO_COLS, CIRC)
    lam = row_sums(info)
    parity = np.zeros((BLOCK_ROWS, CIRC), dtype=np.uint8)
    p0 = np.bitwise_xor.reduce(lam, axis=0)
    parity[0] = p0
    parity[1] = lam[0] ^ rotate(p0, OUTER_SHIFT)
    for j in range(1, BLOCK_ROWS - 1):
        parity[j + 1] = lam[j] ^ parity[j]
        if j == MIDDLE_ROW:
            parity[j + 1] ^= p0
    return np.concatenate([info.reshape(-1), parity.reshape(-1)])


def syndrome(code):
    """H c as a 16 x 256 array; all zero for a codeword."""
    code = np.asarray(code, dtype=np.uint8).reshape(BLOCK_COLS, CIRC)
    return row_sums(code)


def is_codeword(code):
    return not syndrome(code).any()


# Dense H and an independent solve by GF(2) elimination

def dense_block(shift):
    block = np.zeros((CIRC, CIRC), dtype=np.uint8)
    block[np.arange(CIRC), (np.arange(CIRC) + shift) % CIRC] = 1
    return block


def dense_h(columns=range(BLOCK_COLS)):
    columns = list(columns)
    base = base_matrix()
    h = np.zeros((BLOCK_ROWS * CIRC, len(columns) * CIRC), dtype=np.uint8)
    for k, c in enumerate(columns):
        for r in range(BLOCK_ROWS):
            if base[r, c] != EMPTY:
                h[r * CIRC:(r + 1) * CIRC, k * CIRC:(k + 1) * CIRC] = dense_block(base[r, c])
    return h


def solve_gf2(a, b):
    """Solve a x = b over GF(2) for square a and columns of b, by Gauss-Jordan on packed rows."""
    n = a.shape[0]
    k = b.shape[1]
    aug = np.packbits(np.concatenate([a, b], axis=1).astype(np.uint8), axis=1, bitorder="little")
    for col in range(n):
        byte, bit = divmod(col, 8)
        column = (aug[col:, byte] >> bit) & 1
        hits = np.nonzero(column)[0]
        if hits.size == 0:
            raise ValueError(f"matrix is singular at column {col}")
        pivot = col + hits[0]
        if pivot != col:
            aug[[col, pivot]] = aug[[pivot, col]]
        rows = np.nonzero((aug[:, byte] >> bit) & 1)[0]
        rows = rows[rows != col]
        aug[rows] ^= aug[col]
    bits = np.unpackbits(aug, axis=1, bitorder="little")[:, : n + k]
    return bits[:, n:]


def encode_dense(info_list):
    """Parity of each information vector from H_p p = H_u u, solved by elimination."""
    h_info = dense_h(range(INFO_COLS))
    h_par = dense_h(range(INFO_COLS, BLOCK_COLS))
    rhs = np.stack([(h_info.astype(np.int64) @ np.asarray(u, dtype=np.int64)) & 1
                    for u in info_list], axis=1).astype(np.uint8)
    parity = solve_gf2(h_par, rhs)
    return [np.concatenate([np.asarray(u, dtype=np.uint8), parity[:, i]])
            for i, u in enumerate(info_list)]


# Sector on the medium

def _field(settings, name):
    if isinstance(settings, dict):
        return int(settings[name])
    return int(getattr(settings, name))


def sector_fields(host_words, preamble_len, gap_len, sm1, sm2, sm_len):
    """Each field's bits, in medium order, as a list of (name, bits)."""
    code = encode(info_bits(host_words))
    return [
        ("preamble", tone(preamble_len)),
        ("sm1", mark_bits(sm1, sm_len)),
        ("gap", prbs7(gap_len)),
        ("sm2", mark_bits(sm2, sm_len)),
        ("data", code),
        ("postamble", tone(POST_BITS)),
    ]


def sector_bits(host_words, zone, glb):
    """Channel bits of one sector; zone gives preamble_len and gap_len, glb gives sm1, sm2, sm_len."""
    fields = sector_fields(host_words,
                           _field(zone, "preamble_len"), _field(zone, "gap_len"),
                           _field(glb, "sm1"), _field(glb, "sm2"), _field(glb, "sm_len"))
    return np.concatenate([bits for _, bits in fields])


def random_host_words(rng):
    return rng.integers(0, 1 << 32, size=HOST_WORDS, dtype=np.uint64).astype(np.uint32)
