"""One sector read by both readers through the closed-loop model."""

import numpy as np

from model import code, eq_model, frontend, top_vectors, two_reader_wiener, waveform

SEC_AGC_SHIFT = 8
SEC_OFS_SHIFT = 9


def two_reader_zone(zone, rd_delay, pri_taps, sec_taps, amp_target):
    """The zone with the two-reader words set, reader 0 as primary."""
    zone = dict(zone)
    zone.update(two_reader=1, primary=0, rd_delay=rd_delay, comb_tap_pri=list(pri_taps),
                comb_tap_sec=list(sec_taps), sec_gain_init=zone["gain_init"], sec_asym_a=0,
                sec_agc_shift=SEC_AGC_SHIFT, sec_ofs_shift=SEC_OFS_SHIFT,
                sec_amp_target=amp_target)
    return zone


class Sector(top_vectors.Scenario):
    """top_vectors.Scenario on the two-reader channel, reader 0 the lagging primary."""

    def __init__(self, cfg, seed, pw50=2.5, snr_db=21.0, gain_error_db=(0.0, 0.0), phase=0,
                 preamble_len=200, lead=two_reader_wiener.LEAD, neighbour=0.1):
        super().__init__(cfg, seed, pw50=pw50, snr_db=None, phase=phase,
                         preamble_len=preamble_len)
        self.lead = lead
        gain_ref = (self.zone["gain_init"], self.zone["gain_init"])
        primary, secondary = waveform.make_two_reader(self.bits, pw50, snr_db=(snr_db, snr_db),
                                                      neighbour=(neighbour, neighbour),
                                                      lead=lead, gain_ref=gain_ref,
                                                      gain_error_db=gain_error_db, seed=seed)
        self.wave = waveform.by_reader(primary, secondary, 0)

    def combine(self, rd_delay, pri_taps, sec_taps, amp_target):
        self.zone = two_reader_zone(self.zone, rd_delay, pri_taps, sec_taps, amp_target)


def lock_bits(s):
    """Bits from the first preamble bit at the port to loop_ctl.locked, None without a lock."""
    lock = s.model.events.get("lock")
    return None if lock is None else (lock - s.preamble_clock) * s.cfg["lanes"]


def data_samples(cfg, s):
    """FIR windows of both readers, desired levels and output errors of every data-field sample.

    Row k holds the primary's dfe_sample and the delay line's secondary sample
    that the FIR takes for output k, newest first, primary taps then
    secondary taps.
    """
    lanes, taps = cfg["lanes"], cfg["taps"]
    if s.model.events.get("mark") is None:
        raise SystemExit("two_reader_sector: no sync mark in the model run")
    primary, secondary = {}, {}
    for r in s.records:
        if r["dfe_valid"]:
            for lane in range(lanes):
                primary[r["clock"] * lanes + lane] = r["dfe_sample"][lane]
                secondary[r["clock"] * lanes + lane] = r["sec_sample"][lane]
    info = [e for e in s.model.acq.log if e["found"] is not None]
    if not info:
        raise SystemExit("two_reader_sector: the model never framed the data field")
    framing = info[-1]["found"]
    start = (framing["m"] - frontend.LEAD_CLOCKS) * lanes + framing["r"]
    written = code.encode(code.info_bits(s.host_words))

    # Desired level and windows of every data-field output, eq pipeline of 4 clocks
    g = (s.zone["g0"], s.zone["g1"], s.zone["g2"])
    rows, desired, errors = [], [], []
    for r in s.records:
        eq = r["eq"]
        if not (eq["eq_valid"] and r["ctl"].data_field):
            continue
        for lane in range(lanes):
            j = r["clock"] * lanes + lane - start
            if j < 2 or j >= written.size:
                continue
            source = (r["clock"] - 4) * lanes + lane
            row = ([primary.get(source - i) for i in range(taps)]
                   + [secondary.get(source - i) for i in range(taps)])
            if None in row:
                continue
            rows.append(row)
            desired.append(eq_model.target_level(*g, (int(written[j - 2]), int(written[j - 1]),
                                                      int(written[j]))))
            errors.append(eq["eq_sample"][lane] - desired[-1])
    return (np.array(rows, dtype=float), np.array(desired, dtype=float),
            np.array(errors, dtype=float))


def magnitude(s):
    """Mean absolute dfe_sample of the primary over the data field."""
    values = [abs(x) for r in s.records if r["dfe_valid"] and r["ctl"].data_field
              for x in r["dfe_sample"]]
    return int(round(np.mean(values)))


def training(cfg, seed, pw50, snr_db, lead, rd_delay, one, amp_target, preamble_len=200):
    """Combination taps from a training sector of both readers.

    A read with the primary's one-reader taps one and the secondary's taps at 0
    gives both readers' samples, and the two-input Wiener taps on them, rounded
    to whole codes, are the combination.
    """
    s = Sector(cfg, seed, pw50=pw50, snr_db=snr_db, lead=lead, preamble_len=preamble_len)
    return training_read(s, rd_delay, one, amp_target)


def training_read(s, rd_delay, one, amp_target):
    """Combination taps of the read s, run again with both readers and one on the primary."""
    zone = dict(s.zone, tap_init=list(one))
    s.zone = two_reader_zone(zone, rd_delay, one, [0] * len(one), amp_target)
    s.run()
    rows, desired, _ = data_samples(s.cfg, s)
    h, _ = two_reader_wiener.solve(rows, desired)
    taps = s.cfg["taps"]
    pri = [int(round(256 * v)) for v in h[:taps]] + [0] * (10 - taps)
    sec = [int(round(256 * v)) for v in h[taps:]] + [0] * (10 - taps)
    return pri, sec
