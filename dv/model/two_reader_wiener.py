"""Two-input Wiener equalizer of the two-reader channel."""

import numpy as np
import scipy.linalg

from model import eq_model, waveform

NEIGHBOUR = 0.1
# Secondary ahead of the primary by this many bits, whole and fraction
LEAD = (8, 0.375)


def float_channel(bits, pw50, snr_db, neighbour=NEIGHBOUR, lead=LEAD, phase=0.0, seed=1):
    """Bit-rate samples of both readers from the two-reader generator, without the ADC.

    bits is the centre track, snr_db holds for each reader, and the secondary
    leads by lead bits (whole, fraction). phase is the sampling instant within a
    bit, in bits. Samples are in units of the isolated peak.
    """
    primary, secondary = waveform.make_two_reader(bits, pw50, snr_db=(snr_db, snr_db),
                                                  neighbour=(neighbour, neighbour), lead=lead,
                                                  seed=seed)
    peak = waveform.amplitude(pw50)
    where = np.rint((np.arange(len(bits)) + phase) * waveform.OVERSAMPLE).astype(np.int64)
    return primary[where] / peak, secondary[where] / peak


def windows(primary, secondary, delay, taps):
    """Rows of T primary samples and T secondary samples delayed by delay bits, newest first.

    Row k holds primary[k - i] and secondary[k - delay - i] for i = 0 .. taps-1.
    The first delay + taps - 1 rows are left out.
    """
    first = delay + taps - 1
    count = len(primary)
    rows = np.empty((count - first, 2 * taps))
    for i in range(taps):
        rows[:, i] = primary[first - i:count - i]
        rows[:, taps + i] = secondary[first - delay - i:count - delay - i]
    return rows, first


def desired(bits, g=(8, 0, -8)):
    """Target level of every bit from its two predecessors, 0 for the first two."""
    bits = np.asarray(bits, dtype=np.int64)
    levels = np.zeros(bits.size)
    levels[2:] = [eq_model.target_level(*g, (int(a), int(b), int(c)))
                  for a, b, c in zip(bits[:-2], bits[1:-1], bits[2:])]
    return levels


def solve(rows, target):
    """Least-squares taps of the rows against target and the MSE they leave."""
    r_matrix = rows.T @ rows / len(target)
    p_vector = rows.T @ target / len(target)
    h = scipy.linalg.solve(r_matrix, p_vector, assume_a="pos")
    return h, float(np.mean((rows @ h - target) ** 2))


def float_optimum(pw50, snr_db, taps, delay=LEAD[0], lead=LEAD, phase=0.0, bits=40000,
                  seed=1):
    """Wiener MSE of two readers and of the primary alone on the float channel.

    The decision delay is chosen for each from 0 to taps - 1, as the fixed-point
    FIR chooses it with its main cursor. Returns (two-reader MSE, its decision
    delay, primary-alone MSE, its decision delay, two-reader taps).
    """
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 2, bits, dtype=np.uint8)
    primary, secondary = float_channel(data, pw50, snr_db, lead=lead, phase=phase,
                                       seed=seed + 1)
    levels = desired(data)
    rows, first = windows(primary, secondary, delay, taps)
    best_two = best_one = None
    for shift in range(taps):
        target = levels[first - shift:len(levels) - shift]
        h, mse = solve(rows, target)
        if best_two is None or mse < best_two[0]:
            best_two = (mse, shift, h)
        _, mse = solve(rows[:, :taps], target)
        if best_one is None or mse < best_one[0]:
            best_one = (mse, shift)
    return best_two[0], best_two[1], best_one[0], best_one[1], best_two[2]
