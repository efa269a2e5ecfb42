"""Write port model: the bits of one sector and the precompensation code of each bit."""

import numpy as np

from . import code

SM_LEN_MIN = 16
SM_LEN_MAX = 32
CLOCK_BITS = 8
PRECOMP_CODES = 8

# WR_STATUS flags
REFUSED = 0x01
DONE = 0x10


def _get(settings, name):
    if isinstance(settings, dict):
        return int(settings[name])
    return int(getattr(settings, name))


def stored_sm_len(value):
    """SM_LEN as the register stores it, clamped to 16..32."""
    return min(max(int(value) & 0x3F, SM_LEN_MIN), SM_LEN_MAX)


def written_sm_len(value):
    """Mark length on the write port, the stored SM_LEN rounded down to whole clocks."""
    return stored_sm_len(value) // CLOCK_BITS * CLOCK_BITS


def precomp_index(bits):
    """Index 4 t(k+1) + 2 t(k) + t(k-1) of every bit, with zeros taken outside the sector."""
    bits = [int(b) for b in bits]
    count = len(bits)

    def bit(k):
        return bits[k] if 0 <= k < count else 0

    def transition(k):
        return bit(k) ^ bit(k - 1)

    index = np.zeros(count, dtype=np.int64)
    for k in range(count):
        index[k] = 4 * transition(k + 1) + 2 * transition(k) + transition(k - 1)
    return index


def precomp_codes(bits, precomp):
    """Code of every bit from the zone's eight-entry precompensation table."""
    table = [int(c) & 0xF for c in precomp]
    if len(table) != PRECOMP_CODES:
        raise ValueError(f"precomp table has {len(table)} entries, {PRECOMP_CODES} expected")
    return np.array([table[i] for i in precomp_index(bits)], dtype=np.int64)


def sector(host_words, zone, glb):
    """Bits and precompensation codes of one sector as the write port drives them.

    zone gives preamble_len, gap_len and precomp, glb gives sm1, sm2 and sm_len
    (the register value).
    """
    marks = {"sm1": _get(glb, "sm1"), "sm2": _get(glb, "sm2"),
             "sm_len": written_sm_len(_get(glb, "sm_len"))}
    bits = code.sector_bits(host_words, zone, marks)
    precomp = zone["precomp"] if isinstance(zone, dict) else zone.precomp
    return bits, precomp_codes(bits, precomp)


def data_start(zone, glb):
    """Bit of the sector at which the data field starts on the write port."""
    return (_get(zone, "preamble_len") + _get(zone, "gap_len")
            + 2 * written_sm_len(_get(glb, "sm_len")))


def underrun_sector(host_words, zone, glb, first_missing):
    """Bits and codes of a sector whose stream ran dry before host word first_missing.

    Zeros are written from that word's first bit to the end of the sector.
    """
    bits, _ = sector(host_words, zone, glb)
    bits = bits.copy()
    bits[data_start(zone, glb) + 32 * int(first_missing):] = 0
    precomp = zone["precomp"] if isinstance(zone, dict) else zone.precomp
    return bits, precomp_codes(bits, precomp)


def host_reset_status(gate_held):
    """WR_COUNT and WR_STATUS after a host reset, before any later write gate.

    The reset clears both registers, and a sector on the write port stops at once and ends
    with no status. A write gate still high when the channel leaves reset counts as a gate
    that rises just after the release, and it is refused because no zone set is valid yet.
    """
    if gate_held:
        return 1, REFUSED
    return 0, 0
