"""Servo wedges through a Lorentzian channel, sampled as dsg_dfe delivers them."""

import numpy as np

PW50 = 0.5
SAMPLE_MIN, SAMPLE_MAX = -128, 127
# Erased servo bits written before the preamble
LEAD_BITS = 64
TAIL_BITS = 64
BURST_ORIGIN = {"A": -1.0, "B": 0.0, "C": -0.5, "D": 0.5}


def gray(value):
    return value ^ (value >> 1)


def step_code(samples_per_bit):
    """srv_step for a ratio of samples per servo bit, rounded to 16 fraction bits."""
    return int(round(65536 / samples_per_bit))


def burst_overlap(position, origin):
    """Part of a head one track wide at position (tracks) that lies over a burst.

    A burst is written one track wide from origin, repeated every two tracks, so A and B
    meet on every centre line and C and D on every half-track line.
    """
    u = (position - 0.5 - origin) % 2.0
    return abs(1.0 - u)


def symbols_to_bits(symbols):
    """Manchester: symbol 1 is written 1, 0 and symbol 0 is written 0, 1."""
    out = []
    for s in symbols:
        out += [1, 0] if s else [0, 1]
    return out


def field_symbols(value, count):
    return [(value >> (count - 1 - i)) & 1 for i in range(count)]


def tone_bits(count):
    return [1 if k % 4 < 2 else 0 for k in range(count)]


def magnetization(fmt, track, wedge_no, offset=0.0, sam=None, pre_bits=None):
    """Mean magnetization under the head for every servo bit, with the fields' places.

    The head sits offset tracks from the centre of track (0 <= offset < 1 reads the mix of
    track and track + 1). sam overrides the written SAM pattern, pre_bits the written
    preamble length. Bit 0 of the array is the first preamble bit after LEAD_BITS erased bits.
    """
    position = track + offset
    near = int(np.floor(position))
    weight = position - near
    pre_bits = fmt["pre_len"] if pre_bits is None else pre_bits
    sam = fmt["sam"] if sam is None else sam
    parts = []
    places = {}

    def add(name, values):
        places[name] = sum(len(p) for p in parts) - LEAD_BITS
        parts.append(np.asarray(values, dtype=np.float64))

    def nrz(bits):
        return 2.0 * np.asarray(bits, dtype=np.float64) - 1.0

    add("lead", -np.ones(LEAD_BITS))
    add("preamble", nrz(tone_bits(pre_bits)))
    add("sam", nrz(symbols_to_bits(field_symbols(sam, fmt["sam_len"]))))
    width = fmt["track_bits"]
    mask = (1 << width) - 1
    here = nrz(symbols_to_bits(field_symbols(gray(near & mask), width)))
    there = nrz(symbols_to_bits(field_symbols(gray((near + 1) & mask), width)))
    add("track", (1.0 - weight) * here + weight * there)
    add("wedge", nrz(symbols_to_bits(field_symbols(wedge_no, fmt["wedge_bits"]))))
    for name in "ABCD":
        add("gap" + name, -np.ones(fmt["burst_gap"]))
        share = burst_overlap(position, BURST_ORIGIN[name])
        add(name, share * nrz(tone_bits(fmt["burst_len"])) - (1.0 - share))
    add("tail", -np.ones(TAIL_BITS))
    places["end"] = places["tail"]
    return np.concatenate(parts), places


def readback(mag, times, pw50=PW50):
    """Lorentzian readback at the given times (servo bits from the first preamble bit)."""
    steps = np.diff(mag) / 2.0
    where = np.flatnonzero(steps)
    edges = where + 1 - LEAD_BITS
    out = np.zeros(times.size)
    for chunk in range(0, times.size, 4096):
        t = times[chunk:chunk + 4096, None] - edges[None, :]
        pulses = steps[where][None, :] / (1.0 + (2.0 * t / pw50) ** 2)
        out[chunk:chunk + 4096] = pulses.sum(axis=1)
    return out


def samples(fmt, samples_per_bit, count, track=0, wedge_no=0, offset=0.0, start=0.0, ppm=0.0,
            peak=40.0, snr_db=None, seed=1, sam=None, pre_bits=None):
    """count integer samples of one wedge, sample 0 at start servo bits from the preamble.

    The wedge runs ppm faster than samples_per_bit says. snr_db is the isolated-transition
    peak over the RMS of white noise at the sample rate (None for no noise).
    """
    mag, places = magnetization(fmt, track, wedge_no, offset, sam, pre_bits)
    spacing = (1.0 + ppm * 1e-6) / samples_per_bit
    times = start + spacing * np.arange(count)
    wave = peak * readback(mag, times)
    if snr_db is not None:
        rng = np.random.default_rng(seed)
        wave = wave + rng.normal(0.0, peak * 10.0 ** (-snr_db / 20.0), count)
    return np.clip(np.rint(wave), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64), places


def wedge_bits_total(fmt, pre_bits=None):
    pre_bits = fmt["pre_len"] if pre_bits is None else pre_bits
    return (pre_bits + 2 * (fmt["sam_len"] + fmt["track_bits"] + fmt["wedge_bits"])
            + 4 * (fmt["burst_gap"] + fmt["burst_len"]))
