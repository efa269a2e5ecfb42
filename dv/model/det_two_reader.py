"""Detection channel of two readers over three jittered tracks."""

import numpy as np

from model import code, det_channel, eq_model, frontend, top_vectors, two_reader_sector
from model import eq_target, two_reader_wiener, waveform

OVERSAMPLE = waveform.OVERSAMPLE
LEAD = two_reader_wiener.LEAD
NEIGHBOUR = two_reader_wiener.NEIGHBOUR


def track(bits, pw50, jitter, rng, lead_bits):
    """Jittered response of one written track, as the primary and as the secondary sees it.

    The jitter belongs to the written transitions, so both readers see the same
    offsets. The secondary's copy is the same response lead_bits earlier, with
    the last bit held to the end.
    """
    shift = int(np.rint(lead_bits * OVERSAMPLE))
    pad = -(-shift // OVERSAMPLE) + 1
    extended = np.concatenate([bits, np.full(pad, bits[-1], dtype=bits.dtype)])
    wave = det_channel.jittered(extended, pw50, jitter, rng)
    length = len(bits) * OVERSAMPLE
    return wave[:length], wave[shift:shift + length]


def make_waves(bits, pw50, snr_db, jitter, gain_ref, seed, neighbour=NEIGHBOUR, lead=LEAD):
    """Integer waveforms of the primary and the secondary, in that order.

    The primary reads the centre track plus neighbour of the outer track, the
    secondary the centre track plus neighbour of the inner track, each with its
    own electronic noise at snr_db of its isolated peak.
    """
    streams = [np.random.default_rng(s) for s in np.random.SeedSequence(seed).spawn(5)]
    lead_bits = lead[0] + lead[1]
    count = len(bits)
    peak = waveform.amplitude(pw50, gain_ref)

    # Written tracks, each with its own jitter
    centre = track(bits, pw50, jitter, streams[0], lead_bits)
    outer_bits, inner_bits = streams[1].integers(0, 2, size=(2, count), dtype=np.uint8)
    outer = track(outer_bits, pw50, jitter, streams[2], lead_bits)
    inner = track(inner_bits, pw50, jitter, streams[3], lead_bits)

    # Each reader's mix and own noise
    noise = streams[4]
    primary = peak * (centre[0] + neighbour * outer[0])
    secondary = peak * (centre[1] + neighbour * inner[1])
    waves = []
    for wave in (primary, secondary):
        wave = wave + waveform.bandlimited_noise(count, peak * 10.0 ** (-snr_db / 20.0), noise)
        waves.append(np.rint(wave).astype(np.int64))
    return waves[0], waves[1]


def slot(records):
    """Slot samples and erasure flags from the capture beats, empty without a whole sector."""
    beats = [record["cap"]["cap_sample"] for record in records if record["cap"]["beat"]]
    data = np.array(beats, dtype=np.int64).reshape(-1)
    if not any(record["cap"]["last"] for record in records):
        data = np.zeros(0, dtype=np.int64)
    return (data & 0x7F) - ((data & 0x40) << 1), (data >> 7).astype(bool)


class Read:
    """One sector behind its lead-in on the three tracks, read by either reader or both."""

    def __init__(self, seed, pw50, snr_db, jitter, cfg=eq_model.LARGE, preamble_len=512,
                 marks=None, sync_tol=2):
        self.cfg = cfg
        lanes = cfg["lanes"]
        self.zone = top_vectors.default_zone(lanes, preamble_len)
        self.zone["sync_tol"] = sync_tol
        self.glb = top_vectors.default_glb()
        if marks is not None:
            self.glb["sm1"], self.glb["sm2"], self.glb["sm_len"] = marks

        # Lay out the sector as the one-reader detection channel does, on the centre track
        rng = np.random.default_rng(seed)
        self.host_words = code.random_host_words(rng)
        sector = code.sector_bits(self.host_words, self.zone, self.glb)
        lead = rng.integers(0, 2, 16 + lanes * 48)
        tail = rng.integers(0, 2, 64 * lanes)
        bits = np.concatenate([lead, sector, tail])
        self.waves = make_waves(bits, pw50, snr_db, jitter, self.zone["gain_init"], seed + 1)
        self.gate_rise = 49
        self.gate_fall = self.gate_rise + (sector.size + lanes - 1) // lanes + 16

    def run(self):
        self.records, self.model = frontend.run(self.cfg, self.zone, self.glb, self.wave,
                                                128 * 16, self.gate_rise, self.gate_fall,
                                                self.gate_fall + 16)
        return self.model.events

    def result(self):
        samples, erasures = slot(self.records)
        return {"words": self.host_words, "samples": samples, "erasures": erasures,
                "sm_tail": self.glb["sm2"] & 0xF, "zone": self.zone,
                "events": self.model.events}


def capture_alone(seed, pw50, snr_db, jitter, reader, taps, **options):
    """One sector read by one reader alone, in a one-reader zone with it as primary.

    A one-reader zone reads its primary exactly as the one-reader channel does,
    so the model reads this reader's waveform alone, with taps as tap_init.
    """
    read = Read(seed, pw50, snr_db, jitter, **options)
    read.zone["tap_init"] = list(taps)
    read.wave = read.waves[reader]
    read.run()
    return read.result()


def capture_combined(seed, pw50, snr_db, jitter, combination, **options):
    """One sector read by both readers in a two-reader zone of the given combination."""
    read = Read(seed, pw50, snr_db, jitter, **options)
    pri, sec, amp, alone = combination
    read.zone["tap_init"] = list(alone[0])
    read.zone = two_reader_sector.two_reader_zone(read.zone, LEAD[0], pri, sec, amp)
    read.wave = waveform.by_reader(read.waves[0], read.waves[1], 0)
    read.run()
    return read.result()


def training(seed, pw50, snr_db, jitter, **options):
    """Zone taps of each reader alone and of the combination from a training sector.

    Each reader alone gets the rounded Wiener taps of the sector read by it in
    a one-reader zone, and the secondary's amplitude target is the primary's
    mean absolute corrected sample. The combination comes from the sector read
    by both readers with the primary's taps. Returns (comb_tap_pri,
    comb_tap_sec, sec_amp_target, taps of each reader alone).
    """
    alone = []
    for reader in (0, 1):
        read = Read(seed, pw50, snr_db, jitter, **options)
        read.wave = read.waves[reader]
        alone.append(eq_target.training_taps(read.cfg, read))
        if reader == 0:
            amp = two_reader_sector.magnitude(read)
    read = Read(seed, pw50, snr_db, jitter, **options)
    read.wave = waveform.by_reader(read.waves[0], read.waves[1], 0)
    pri, sec = two_reader_sector.training_read(read, LEAD[0], alone[0], amp)
    return pri, sec, amp, alone
