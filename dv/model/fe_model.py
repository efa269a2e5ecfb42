"""Integer front-end model: highpass, gain, sampling phase and 6-bit ADC."""

import numpy as np

OVERSAMPLE = 128
PHASE_CODES = 128
ADC_MIN = -32
ADC_MAX = 31
HP_FRAC = 16
GAIN_SHIFT = 25

# round(32768 * 2 ** (f / 32)) for f = 0..31
GAIN_MANTISSA = (
    32768, 33486, 34219, 34968, 35734, 36516, 37316, 38133,
    38968, 39821, 40693, 41584, 42495, 43425, 44376, 45348,
    46341, 47356, 48393, 49452, 50535, 51642, 52773, 53928,
    55109, 56316, 57549, 58809, 60097, 61413, 62757, 64132,
)


def phase_step(code, previous):
    """Change of phase code taken the short way round, in -64..+63."""
    return ((code - previous + 64) & 127) - 64


def gain_factor(code):
    """Integer gain, 2 ** 19 at code 128."""
    return GAIN_MANTISSA[code & 31] << (code >> 5)


class FrontEnd:
    """Plays an integer waveform at the commanded codes, one word of lanes per clock.

    step() takes the codes the block drives in clock n and returns the word the
    front end delivers in clock n + 1. Play ends, for good, at the first word
    that would sample outside the waveform, and step() then returns None.
    """

    def __init__(self, wave, lanes, phase_offset=0):
        self.wave = np.asarray(wave, dtype=np.int64)
        self.lanes = lanes
        self.phase_offset = phase_offset
        self.word = 0
        self.phase = None
        self.previous = 0
        self.base = 0
        self.done = False

    def sample_index(self, lane):
        return OVERSAMPLE * (self.word * self.lanes + lane) + self.phase

    def step(self, phase_code, gain_code, pole_code):
        if self.done:
            return None

        # Accumulate the phase the short way round
        if self.phase is None:
            self.phase = self.phase_offset + phase_code
        else:
            self.phase += phase_step(phase_code, self.previous)
        self.previous = phase_code
        if self.sample_index(0) < 0 or self.sample_index(self.lanes - 1) >= self.wave.size:
            self.done = True
            return None

        gain = gain_factor(gain_code)
        samples = []
        for lane in range(self.lanes):
            # Sample, highpass, gain, quantize
            x = int(self.wave[self.sample_index(lane)])
            y = x - (self.base >> HP_FRAC)
            self.base += y << pole_code
            v = y * gain
            q = (v + (1 << (GAIN_SHIFT - 1))) >> GAIN_SHIFT
            samples.append(min(max(q, ADC_MIN), ADC_MAX))
        self.word += 1
        return samples


def play(wave, lanes, codes, phase_offset=0):
    """Open-loop run over a list of (phase, gain, pole) codes, one a clock."""
    front_end = FrontEnd(wave, lanes, phase_offset)
    out = []
    for phase_code, gain_code, pole_code in codes:
        word = front_end.step(phase_code, gain_code, pole_code)
        if word is None:
            break
        out.append(word)
    return out
