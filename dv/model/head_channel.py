import math

import numpy as np

# The same operations as the testbench head model, in the same order, so that
# with the phase word held the codes agree exactly. Noise is xorshift64 and
# Box-Muller on IEEE doubles, as there.
LANES = 8
REACH = 24
STEPS = 128
ADC_MIN = -32
ADC_MAX = 31
TWO_PI = 6.283185307179586
SEED_MIX = 0x9E3779B97F4A7C15
MASK64 = (1 << 64) - 1
TIE_MARGIN = 1e-9  # a value this close to a rounding boundary is not compared

EVENT_GAIN = 0
EVENT_PHASE = 1
EVENT_ASPERITY = 2
EVENT_CODE = 3


class HeadChannel:
    """Replica of the head model for one sector at a fixed applied phase."""

    def __init__(self, bits, pw50=2.0, amplitude=20.0, noise=0.0, ppm=0.0, phase=0.0, gain=1.0,
                 corner=0.0, offset=0.0, seed=0, ta_tau=500.0, ta_floor=0.0, taps=None, events=()):
        self.bits = [int(b) for b in bits]
        self.pw50 = pw50
        self.amplitude = amplitude
        self.noise = noise
        self.ppm = ppm
        self.phase = phase
        self.gain = gain
        self.corner = corner
        self.offset = offset
        self.state = (SEED_MIX ^ int(round(seed))) & MASK64
        self.ta_tau = ta_tau
        self.ta_floor = ta_floor
        self.taps = list(taps) if taps else None
        self.events = list(events)
        self.ta_end = -1

    def symbol(self, k):
        if 0 <= k < len(self.bits):
            value = self.bits[k]
        else:
            value = 1 if (k % 4) < 2 else 0
        return 1.0 if value else -1.0

    def response(self, t):
        if self.taps:
            k = int(math.floor(t + 0.5))
            total = 0.0
            for j, tap in enumerate(self.taps):
                total += tap * self.symbol(k - j)
            return total
        total = 0.0
        center = int(math.floor(t))
        for k in range(center - REACH, center + REACH + 1):
            u = 2.0 * (t - k + 0.5) / self.pw50
            total += 0.5 * (self.symbol(k) - self.symbol(k - 1)) / (1.0 + u * u)
        return total

    def uniform(self):
        s = self.state
        s ^= (s << 13) & MASK64
        s ^= s >> 7
        s ^= (s << 17) & MASK64
        self.state = s
        return (float(s >> 11) + 0.5) / 9007199254740992.0

    def gaussian(self):
        u1 = self.uniform()
        u2 = self.uniform()
        return math.sqrt(-2.0 * math.log(u1)) * math.cos(TWO_PI * u2)

    def gain_at(self, n):
        factor = 1.0
        for kind, first, last, a, _ in self.events:
            if kind == EVENT_GAIN and first <= n <= last:
                factor *= a
        return factor

    def phase_at(self, n):
        shift = 0.0
        for kind, first, last, a, _ in self.events:
            if kind == EVENT_PHASE and n >= first:
                if n >= last:
                    shift += a
                else:
                    shift += a * (n - first) / float(last - first)
        return shift

    def asperity_at(self, n):
        total = 0.0
        for kind, first, _, a, b in self.events:
            if kind == EVENT_ASPERITY and n >= first:
                rise = int(b)
                if n < first + rise:
                    level = a * (n - first + 1) / float(rise)
                else:
                    level = a * math.exp(-(n - first - rise) / self.ta_tau)
                    if abs(level) < self.ta_floor:
                        level = 0.0
                        if self.ta_end < 0:
                            self.ta_end = n
                total += level
        return total

    def forced_code(self, n, code, value):
        result = code
        for kind, first, last, _, b in self.events:
            if kind == EVENT_CODE and first <= n <= last and (n - first) % max(int(b), 1) == 0:
                result = ADC_MAX if value >= 0.0 else ADC_MIN
        return result

    def codes(self, beats, steps=0):
        """ADC codes (beats, 8) and a mask of samples too near a rounding boundary."""
        out = np.zeros((beats, LANES), dtype=np.int64)
        near = np.zeros((beats, LANES), dtype=bool)
        lowpass = 0.0
        alpha = 1.0 - math.exp(-TWO_PI * self.corner)
        for index in range(beats):
            for lane in range(LANES):
                n = LANES * index + lane
                t = self.phase + n * (1.0 + self.ppm * 1.0e-6) + float(steps) / STEPS + self.phase_at(n)
                value = self.amplitude * self.gain * self.gain_at(n) * self.response(t)
                lowpass += alpha * (value - lowpass)
                value = value - lowpass + self.asperity_at(n) + self.offset
                if self.noise != 0.0:
                    value += self.noise * self.gaussian()
                if value >= ADC_MAX + 0.5:
                    code = ADC_MAX
                elif value < ADC_MIN - 0.5:
                    code = ADC_MIN
                else:
                    code = int(math.floor(value + 0.5))
                fraction = value + 0.5 - math.floor(value + 0.5)
                near[index, lane] = fraction < TIE_MARGIN or fraction > 1.0 - TIE_MARGIN
                forced = self.forced_code(n, code, value)
                if forced != code:
                    code = forced
                    near[index, lane] = abs(value) < TIE_MARGIN
                out[index, lane] = code
        return out, near
