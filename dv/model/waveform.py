"""Lorentzian read-back waveform at 128 phases per bit, as integers."""

import functools

import numpy as np

OVERSAMPLE = 128
# Waveform units per ADC LSB at gain code 128 (0 dB)
WAVE_PER_LSB = 64
# Kernel half-length in bits
KERNEL_BITS = 128
# Preamble peak in ADC LSB at 0 dB gain error and the zone's initial gain code
NOMINAL_PEAK_LSB = 16.0


def lorentzian(t, pw50):
    return 1.0 / (1.0 + (2.0 * t / pw50) ** 2)


def noiseless(bits, pw50, freq_ppm=0.0, lead=0.0, erased=0):
    """Response to NRZ bits (1 is +1) with unit isolated-transition peak.

    The transition into bit k sits at t = k (1 + freq_ppm 1e-6) - lead bits, rounded
    to the 1/128-bit grid. The result has OVERSAMPLE samples per bit. The first
    erased bits carry no magnetization (0), so the first written bit after them
    starts with half a transition.
    """
    # Hold the first bit for a kernel length before the record
    nrz = 2.0 * np.asarray(bits, dtype=np.float64) - 1.0
    nrz[:erased] = 0.0
    nrz = np.concatenate([np.full(KERNEL_BITS, nrz[0]), nrz])
    count = nrz.size
    steps = np.zeros(count)
    steps[1:] = (nrz[1:] - nrz[:-1]) / 2.0
    scale = 1.0 + freq_ppm * 1e-6
    where = np.rint(np.arange(count) * scale * OVERSAMPLE).astype(np.int64)
    length = count * OVERSAMPLE
    if lead:
        where = where - int(np.rint(lead * OVERSAMPLE))
        keep = (where >= 0) & (where < length)
    else:
        keep = where < length
    impulses = np.zeros(length)
    impulses[where[keep]] = steps[keep]
    half = KERNEL_BITS * OVERSAMPLE
    size = length + 2 * half
    fft_size = 1 << int(np.ceil(np.log2(size)))
    full = np.fft.irfft(np.fft.rfft(impulses, fft_size) * kernel_spectrum(pw50, fft_size),
                        fft_size)
    signal = full[half:half + length]
    return signal[KERNEL_BITS * OVERSAMPLE:]


# Keep the last two kernel spectra, because most sectors of a writer share one FFT size
@functools.lru_cache(maxsize=2)
def kernel_spectrum(pw50, fft_size):
    """Spectrum of the Lorentzian kernel over +-KERNEL_BITS, zero-padded to fft_size."""
    kernel = lorentzian(np.arange(-KERNEL_BITS * OVERSAMPLE, KERNEL_BITS * OVERSAMPLE + 1)
                        / OVERSAMPLE, pw50)
    spectrum = np.fft.rfft(kernel, fft_size)
    spectrum.flags.writeable = False
    return spectrum


@functools.lru_cache(maxsize=None)
def preamble_peak(pw50):
    """Peak of the 1100 pattern over all phases, for unit isolated-transition peak."""
    bits = np.array([1, 1, 0, 0] * 160, dtype=np.uint8)
    wave = noiseless(bits, pw50)
    middle = wave[OVERSAMPLE * 240:OVERSAMPLE * 400]
    return float(np.max(np.abs(middle)))


def bandlimited_noise(count_bits, sigma, rng):
    """White noise in the bit bandwidth (|f| < 1/2T), variance sigma^2 at every phase."""
    white = rng.standard_normal(count_bits) * sigma
    spectrum = np.fft.rfft(white)
    length = count_bits * OVERSAMPLE
    padded = np.zeros(length // 2 + 1, dtype=np.complex128)
    padded[:spectrum.size] = spectrum
    if count_bits % 2 == 0:
        padded[spectrum.size - 1] *= 0.5
    return np.fft.irfft(padded, length) * OVERSAMPLE


def asperity(count_bits, start_bit, height, rise_bits, decay_bits):
    """Thermal asperity: linear rise, then exponential decay, in waveform units."""
    t = np.arange(count_bits * OVERSAMPLE) / OVERSAMPLE - start_bit
    out = np.zeros(t.size)
    rising = (t >= 0) & (t < rise_bits)
    out[rising] = height * t[rising] / rise_bits
    falling = t >= rise_bits
    out[falling] = height * np.exp(-(t[falling] - rise_bits) / decay_bits)
    return out


def amplitude(pw50, gain_ref=128, gain_error_db=0.0):
    """Isolated-transition peak in waveform units.

    At gain code gain_ref the 1100 preamble then peaks at NOMINAL_PEAK_LSB ADC LSB,
    times the gain error.
    """
    peak_lsb = NOMINAL_PEAK_LSB * 10.0 ** (gain_error_db / 20.0)
    peak_wave = peak_lsb * WAVE_PER_LSB / 2.0 ** ((gain_ref - 128) / 32.0)
    return peak_wave / preamble_peak(pw50)


def make(bits, pw50, snr_db=None, gain_ref=128, gain_error_db=0.0, freq_ppm=0.0,
         asperities=(), asymmetry=0.0, burst=None, seed=1, erased=0):
    """Integer waveform for the front-end model.

    snr_db is the isolated-transition peak over the RMS noise in the bit bandwidth
    (None for no noise). Each asperity is (start_bit, ratio, rise_bits, decay_bits),
    with a height of ratio times the signal range (twice the isolated peak).
    asymmetry q bends the noiseless signal s into s + q s^2 / peak. A burst
    (start_bit, bits, ratio) adds noise of RMS ratio times the isolated peak. The
    first erased bits are DC-erased medium.
    """
    rng = np.random.default_rng(seed)
    peak = amplitude(pw50, gain_ref, gain_error_db)
    wave = peak * noiseless(bits, pw50, freq_ppm, erased=erased)
    if asymmetry:
        wave = wave + asymmetry * wave * wave / peak
    count = len(bits)
    if snr_db is not None:
        wave += bandlimited_noise(count, peak * 10.0 ** (-snr_db / 20.0), rng)
    if burst is not None:
        start_bit, length, ratio = burst
        noise = bandlimited_noise(count, peak * ratio, rng)
        t = np.arange(count * OVERSAMPLE) / OVERSAMPLE
        wave += np.where((t >= start_bit) & (t < start_bit + length), noise, 0.0)
    for start_bit, ratio, rise_bits, decay_bits in asperities:
        wave += asperity(count, start_bit, ratio * 2.0 * peak, rise_bits, decay_bits)
    return np.rint(wave).astype(np.int64)


def make_two_reader(bits, pw50, snr_db=(None, None), neighbour=(0.1, 0.1), lead=(0, 0.0),
                    gain_ref=(128, 128), gain_error_db=(0.0, 0.0), level=(1.0, 1.0),
                    freq_ppm=0.0, asperities=((), ()), asymmetry=(0.0, 0.0), seed=1,
                    erased=0):
    """Integer waveforms of the primary and the secondary reader, in that order.

    bits is the centre track. The inner and outer tracks are random bits of the
    same length. The primary reads the centre track plus neighbour[0] of the
    outer track, the secondary the centre track plus neighbour[1] of the inner
    one. lead (whole bits, fraction) moves every transition of the secondary
    that much earlier. Every other pair holds (primary, secondary) and means
    what it means in make(). level scales a reader's signal, not its noise, so
    level 0 gives a silent reader whose noise still follows its SNR. The first
    erased bits of every track are DC-erased medium.
    """
    seeds = np.random.SeedSequence(seed).spawn(3)
    count = len(bits)

    # Draw the neighbour tracks
    tracks = np.random.default_rng(seeds[0]).integers(0, 2, size=(2, count), dtype=np.uint8)
    inner, outer = tracks
    shift = lead[0] + lead[1]
    waves = []
    for reader, neighbour_bits in enumerate((outer, inner)):
        # Centre track plus crosstalk, at this reader's offset
        offset = shift if reader else 0.0
        peak = amplitude(pw50, gain_ref[reader], gain_error_db[reader])
        signal = noiseless(bits, pw50, freq_ppm, offset, erased)
        if neighbour[reader]:
            signal = signal + neighbour[reader] * noiseless(neighbour_bits, pw50, freq_ppm,
                                                            offset, erased)
        wave = level[reader] * peak * signal
        if asymmetry[reader]:
            wave = wave + asymmetry[reader] * wave * wave / peak

        # Own noise and asperities
        if snr_db[reader] is not None:
            rng = np.random.default_rng(seeds[1 + reader])
            wave += bandlimited_noise(count, peak * 10.0 ** (-snr_db[reader] / 20.0), rng)
        for start_bit, ratio, rise_bits, decay_bits in asperities[reader]:
            wave += asperity(count, start_bit, ratio * 2.0 * peak, rise_bits, decay_bits)
        waves.append(np.rint(wave).astype(np.int64))
    return waves[0], waves[1]


def by_reader(primary_wave, secondary_wave, primary):
    """The two role waveforms in physical reader order."""
    if primary:
        return [secondary_wave, primary_wave]
    return [primary_wave, secondary_wave]


def write_hex(path, values, digits=8):
    """One two's-complement hex word a line, as $readmemh reads it."""
    values = np.asarray(values, dtype=np.int64)
    mask = (1 << (4 * digits)) - 1
    words = (values & mask).astype(np.uint64)
    table = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    text = np.empty((words.size, digits + 1), dtype=np.uint8)
    for i in range(digits):
        text[:, i] = table[(words >> np.uint64(4 * (digits - 1 - i))) & np.uint64(15)]
    text[:, digits] = ord("\n")
    text.tofile(path)
