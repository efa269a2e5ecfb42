"""Expected read-stream records and write-stream sector files."""

import dataclasses

import numpy as np

from . import code

END_OK = 0
END_NO_TONE = 1
END_SYNC_TIMEOUT = 2
END_GATE_DROP = 3
END_NO_ZONE = 4
END_NO_SLOT = 5
END_RECLAIMED = 6
END_ABORTED = 7
END_SERVO = 8

# Status word fields as (low bit, width)
FIELDS = {
    "seq": (0, 7),
    "zone_id": (7, 5),
    "global_iters": (12, 4),
    "local_iters": (16, 4),
    "reason": (20, 4),
    "has_data": (24, 1),
    "crc_ok": (25, 1),
    "converged": (26, 1),
    "partial": (27, 1),
    "sm2_framed": (28, 1),
    "sums_applied": (29, 1),
    "aborted": (30, 1),
    "error": (31, 1),
}

LENGTH_ANY = -1
RECORD_WORDS = code.HOST_WORDS
SEQ_MOD = 128


@dataclasses.dataclass
class Record:
    """One expected record; fields named in unknown are masked out of the status check."""

    seq: int
    zone_id: int = 0
    reason: int = END_OK
    has_data: bool = False
    crc_ok: bool = False
    converged: bool = False
    partial: bool = False
    sm2_framed: bool = False
    sums_applied: bool = False
    aborted: bool = False
    global_iters: int = 0
    local_iters: int = 0
    words: np.ndarray = None
    check_data: bool = True
    unknown: tuple = ()
    fixed_length: int = None

    def status(self):
        values = {name: getattr(self, name) for name in FIELDS if name != "error"}
        values["seq"] = self.seq % SEQ_MOD
        values["error"] = not (self.has_data and self.crc_ok and self.converged)
        word = 0
        for name, (low, width) in FIELDS.items():
            word |= (int(values[name]) & ((1 << width) - 1)) << low
        return word

    def mask(self):
        word = 0xFFFFFFFF
        for name in self.unknown:
            low, width = FIELDS[name]
            word &= ~(((1 << width) - 1) << low)
        return word

    def length(self):
        if self.fixed_length is not None:
            return self.fixed_length
        if "has_data" in self.unknown:
            return LENGTH_ANY
        return RECORD_WORDS if self.has_data else 0


def field_mask(*names):
    """Status-word bits of the named fields."""
    word = 0
    for name in names:
        low, width = FIELDS[name]
        word |= ((1 << width) - 1) << low
    return word


def decode_status(word):
    return {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in FIELDS.items()}


def no_data(seq, zone_id, reason, **extra):
    """Record of a read gate that produced no data."""
    return Record(seq=seq, zone_id=zone_id, reason=reason, **extra)


def servo(seq, zone_id, **extra):
    """Record of a read gate that rose during a servo wedge."""
    return Record(seq=seq, zone_id=zone_id, reason=END_SERVO, **extra)


def decoded(seq, zone_id, host_words, result, **extra):
    """Record of a captured sector, from the back-end model's result.

    result holds info (decided information bits), converged, global_iters,
    local_iters and sums_applied, as returned by backend.run_sector.
    """
    words, crc_ok = code.recover_words(result["info"])
    rec = Record(seq=seq, zone_id=zone_id, reason=END_OK, has_data=True, crc_ok=crc_ok,
                 converged=result["converged"], global_iters=result["global_iters"],
                 local_iters=result["local_iters"], sums_applied=result.get("sums_applied", False),
                 words=words, **extra)
    if host_words is not None and crc_ok and result["converged"]:
        assert np.array_equal(words, host_words), "model decoded to other data"
    return rec


def reclaimed(seq, zone_id, **extra):
    """Record of a sector ended by reclaim.

    Whether its entry was valid, and so its length, reason, partial flag,
    counts and decisions, depends on when the capture came, so all of these
    are masked.
    """
    return Record(seq=seq, zone_id=zone_id, reason=END_OK, check_data=False,
                  unknown=("has_data", "crc_ok", "converged", "partial", "reason",
                           "global_iters", "local_iters", "error"), **extra)


def aborted_packet(seq, **extra):
    """Packet cut by a channel reset and completed with zeros.

    It always has 1,023 data words, part real and part filler, so the data
    are not checked. The status word has aborted, error and END_ABORTED set,
    the cut record's sequence number, and every other field 0 (has_data
    included).
    """
    return Record(seq=seq, reason=END_ABORTED, aborted=True, check_data=False,
                  fixed_length=RECORD_WORDS, **extra)


class Scenario:
    """Expected records of one top-level test, in the order the read gates are accepted.

    Sequence numbers count accepted read gates from 0 after each channel
    reset. A gate ignored because 16 records are outstanding gets no number
    and no record.
    """

    def __init__(self):
        self.seq = 0
        self.records = []

    def _next(self):
        seq = self.seq
        self.seq = (self.seq + 1) % SEQ_MOD
        return seq

    def captured(self, zone_id, host_words, result, **extra):
        rec = decoded(self._next(), zone_id, host_words, result, **extra)
        self.records.append(rec)
        return rec

    def missed(self, zone_id, reason, **extra):
        unknown = tuple(extra.pop("unknown", ()))
        if reason == END_NO_ZONE:
            unknown += ("zone_id",)
        rec = no_data(self._next(), zone_id, reason, unknown=unknown, **extra)
        self.records.append(rec)
        return rec

    def servo(self, zone_id, **extra):
        """A read gate taken while a servo wedge holds the front end."""
        rec = servo(self._next(), zone_id, **extra)
        self.records.append(rec)
        return rec

    def reclaimed(self, zone_id, **extra):
        rec = reclaimed(self._next(), zone_id, **extra)
        self.records.append(rec)
        return rec

    def ignored(self):
        """A read gate refused for a full record queue: no record."""
        return None

    def channel_reset(self, cut_seq=None):
        """Channel reset: a packet cut part-way (its seq given) is completed with filler.

        Records not yet started on the stream are lost and numbering
        restarts from 0. The caller drops the lost records from the list.
        """
        if cut_seq is not None:
            self.records.append(aborted_packet(cut_seq))
        self.seq = 0

    def gate_through_reset(self):
        """A read gate still high when the channel leaves a reset of either domain.

        The sector it was capturing is aborted and gives no record. The gate counts as one
        that rises just after the release, and it is refused because no zone set is valid
        yet. Call it after the reset's own rule has restarted the numbering.
        """
        return self.missed(0, END_NO_ZONE)

    def write(self, path):
        write_records(path, self.records)


def write_records(path, records):
    """Expectation file of the read-stream sink.

    Each record is a line "R words check_data status mask" (status and mask in
    hexadecimal, words -1 when either length is allowed), followed by one
    hexadecimal line per data word when check_data is 1.
    """
    with open(path, "w") as f:
        for rec in records:
            length = rec.length()
            check = int(rec.check_data and rec.words is not None and length == RECORD_WORDS)
            f.write(f"R {length} {check} {rec.status():08x} {rec.mask():08x}\n")
            if check:
                for w in np.asarray(rec.words, dtype=np.uint32):
                    f.write(f"{int(w):08x}\n")


@dataclasses.dataclass
class WriteSector:
    """One write-stream sector as the source sends it."""

    words: np.ndarray
    tlast_at: int = -1
    stall_at: int = -1
    stall_len: int = 0


TLAST_ON_LAST = -1
TLAST_NONE = -2


def write_sectors(path, sectors):
    """Sector file of the write-stream source.

    Each sector is a line "S words tlast_at stall_at stall_len" followed by one
    hexadecimal line per word. tlast_at -1 puts TLAST on the last word, -2 sends
    no TLAST, and another value puts it on that word only. stall_at -1 means no
    requested stall, otherwise TVALID stays low for stall_len clocks before
    that word.
    """
    with open(path, "w") as f:
        for sec in sectors:
            words = np.asarray(sec.words, dtype=np.uint32)
            f.write(f"S {words.size} {sec.tlast_at} {sec.stall_at} {sec.stall_len}\n")
            for w in words:
                f.write(f"{int(w):08x}\n")
