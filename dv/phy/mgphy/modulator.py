# Modulator: pulse shaping to the converter rate
import numpy as np

BUILDS = {
    # converter rate, maximum symbol rate, converter samples per symbol at R = 1
    "large": (120.0e6, 25.0e6, (24, 5)),
    "small": (32.0e6, 4.0e6, (8, 1)),
}
FULL_SCALE = 2047


def converter_rate(build):
    return BUILDS[build][0]


def symbol_rate(build, ratio):
    return BUILDS[build][1] / ratio


def samples_per_symbol(build, ratio):
    """Converter samples per symbol as a fraction (numerator, denominator)."""
    numerator, denominator = BUILDS[build][2]
    return numerator * ratio, denominator


def rrc(t, rolloff):
    """Root-raised-cosine pulse with unit energy, t in symbols."""
    t = np.asarray(t, dtype=np.float64)
    out = np.empty_like(t)
    a = rolloff
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1.0 / (4 * a)) < 1e-9
    rest = ~(centre | edge)
    out[centre] = 1.0 - a + 4 * a / np.pi
    out[edge] = a / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * a))
                                  + (1 - 2 / np.pi) * np.cos(np.pi / (4 * a)))
    x = t[rest]
    out[rest] = (np.sin(np.pi * x * (1 - a)) + 4 * a * x * np.cos(np.pi * x * (1 + a))) / (
        np.pi * x * (1 - (4 * a * x) ** 2))
    return out


class Modulator:
    def __init__(self, build="large", ratio=1, rolloff=0.35, span=8, level=512.0,
                 ramp_symbols=8, quantize=True):
        self.build = build
        self.ratio = ratio
        self.rolloff = rolloff
        self.span = span
        self.level = level
        self.ramp_symbols = ramp_symbols
        self.quantize = quantize
        self.fs = converter_rate(build)
        self.rs = symbol_rate(build, ratio)
        self.numerator, self.denominator = samples_per_symbol(build, ratio)
        self.sps = self.numerator / self.denominator

        # pulse table, one row per interpolation phase
        phases = np.arange(self.numerator) / self.numerator
        offsets = np.arange(-span // 2, span // 2 + 1)
        self.offsets = offsets
        self.table = rrc(phases[:, None] + offsets[None, :], rolloff)
        self.table[np.abs(phases[:, None] + offsets[None, :]) > span / 2] = 0.0
        used = np.arange(0, self.numerator, np.gcd(self.numerator, self.denominator))
        self.amplitude = level / np.sqrt(np.mean(np.sum(self.table[used] ** 2, axis=1)))

    def shape(self, symbols):
        """Symbols to converter samples; symbol k is centred at (k + span/2) * sps."""
        count = len(symbols)
        half = self.span // 2
        padded = np.concatenate([np.zeros(self.span + 1), symbols, np.zeros(self.span + 1)])
        total = int(np.ceil((count + self.span) * self.sps)) + 1
        n = np.arange(total)
        position = n * self.denominator
        base = position // self.numerator
        phase = position % self.numerator
        out = np.zeros(total, dtype=np.complex128)
        for slot, offset in enumerate(self.offsets):
            # sample at symbol time base + phase/P needs symbol base - half - offset
            index = base - half - offset + self.span + 1
            out += padded[index] * self.table[phase, slot]
        return out

    def burst(self, symbols, lead=0):
        """Burst with ramps, preceded by lead samples of silence; returns samples and power."""
        wave = self.shape(symbols) * self.amplitude
        ramp = int(round(self.ramp_symbols * self.sps))
        if ramp > 0:
            window = 0.5 * (1 - np.cos(np.pi * (np.arange(ramp) + 0.5) / ramp))
            wave[:ramp] *= window
            wave[-ramp:] *= window[::-1]
        body = wave[int(self.span * self.sps):len(wave) - int(self.span * self.sps)]
        if self.quantize:
            wave = quantize(wave)
        return np.concatenate([np.zeros(lead, dtype=np.complex128), wave]), \
            float(np.mean(np.abs(body) ** 2))


def quantize(samples, full_scale=FULL_SCALE):
    i = np.clip(np.round(samples.real), -full_scale, full_scale)
    q = np.clip(np.round(samples.imag), -full_scale, full_scale)
    return i + 1j * q
