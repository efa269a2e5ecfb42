"""Detection channel: jittered Lorentzian read-back through the front-end model."""

import numpy as np

from model import code, eq_model, frontend, top_vectors, waveform

OVERSAMPLE = waveform.OVERSAMPLE
KERNEL_BITS = waveform.KERNEL_BITS


def jittered(bits, pw50, jitter, rng):
    """Response to NRZ bits with every transition moved by a Gaussian offset.

    jitter is the RMS offset in bits. The response has a unit isolated-transition
    peak and OVERSAMPLE samples per bit, like waveform.noiseless.
    """
    # Hold the first bit for a kernel length before the record
    nrz = 2.0 * np.asarray(bits, dtype=np.float64) - 1.0
    nrz = np.concatenate([np.full(KERNEL_BITS, nrz[0]), nrz])
    count = nrz.size
    steps = np.zeros(count)
    steps[1:] = (nrz[1:] - nrz[:-1]) / 2.0

    # Place each transition on the 1/128-bit grid after its offset
    offset = jitter * rng.standard_normal(count)
    where = np.rint((np.arange(count) + offset) * OVERSAMPLE).astype(np.int64)
    length = count * OVERSAMPLE
    keep = (where >= 0) & (where < length) & (steps != 0)
    impulses = np.zeros(length)
    np.add.at(impulses, where[keep], steps[keep])

    # Convolve with the Lorentzian transition response
    half = KERNEL_BITS * OVERSAMPLE
    kernel = waveform.lorentzian(np.arange(-half, half + 1) / OVERSAMPLE, pw50)
    size = length + kernel.size - 1
    fft_size = 1 << int(np.ceil(np.log2(size)))
    full = np.fft.irfft(np.fft.rfft(impulses, fft_size) * np.fft.rfft(kernel, fft_size), fft_size)
    return full[half:half + length][half:]


def make_wave(bits, pw50, snr_db, jitter, gain_ref, seed):
    """Integer waveform with transition jitter and electronic noise.

    snr_db is the isolated-transition peak over the RMS electronic noise in the
    bit bandwidth, as in waveform.make.
    """
    rng = np.random.default_rng(seed)
    peak = waveform.amplitude(pw50, gain_ref)
    wave = peak * jittered(bits, pw50, jitter, rng)
    wave += waveform.bandlimited_noise(len(bits), peak * 10.0 ** (-snr_db / 20.0), rng)
    return np.rint(wave).astype(np.int64)


def capture(seed, pw50, snr_db, jitter, cfg=eq_model.LARGE, preamble_len=512, marks=None,
            sync_tol=2):
    """Write one sector, read it through the front-end model and return the slot.

    marks, when given, is (sm1, sm2, sm_len). The result holds the host words,
    the slot's samples and erasure flags, the sync-mark tail and the front
    end's events. The samples are empty when the front end captured no
    complete sector.
    """
    lanes = cfg["lanes"]
    zone = top_vectors.default_zone(lanes, preamble_len)
    zone["sync_tol"] = sync_tol
    glb = top_vectors.default_glb()
    if marks is not None:
        glb["sm1"], glb["sm2"], glb["sm_len"] = marks

    # Lay out the sector behind random lead-in bits, as the top-level scenario does
    rng = np.random.default_rng(seed)
    words = code.random_host_words(rng)
    sector = code.sector_bits(words, zone, glb)
    start_bit = 16
    lead_clocks = 48
    lead = rng.integers(0, 2, start_bit + lanes * lead_clocks)
    tail = rng.integers(0, 2, 64 * lanes)
    bits = np.concatenate([lead, sector, tail])
    wave = make_wave(bits, pw50, snr_db, jitter, zone["gain_init"], seed + 1)

    # Run the closed loop with the gate over the sector
    gate_rise = lead_clocks + 1
    gate_fall = gate_rise + (sector.size + lanes - 1) // lanes + 16
    records, model = frontend.run(cfg, zone, glb, wave, 128 * start_bit, gate_rise, gate_fall,
                                  gate_fall + 16)

    # Collect the slot bytes from the capture beats
    beats = [record["cap"]["cap_sample"] for record in records if record["cap"]["beat"]]
    data = np.array(beats, dtype=np.int64).reshape(-1)
    if not any(record["cap"]["last"] for record in records):
        data = np.zeros(0, dtype=np.int64)
    samples = (data & 0x7F) - ((data & 0x40) << 1)
    return {
        "words": words,
        "samples": samples,
        "erasures": (data >> 7).astype(bool),
        "sm_tail": glb["sm2"] & 0xF,
        "zone": zone,
        "events": model.events,
    }
