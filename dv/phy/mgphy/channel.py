# Channel: clock offset, carrier, dropouts and AWGN
import numpy as np

from .modulator import quantize


class Channel:
    def __init__(self, fs, rs, esn0_db=None, cfo_hz=0.0, drift_hz_s=0.0, ppm=0.0,
                 phase_jumps=(), dropouts=(), rms_lsb=512.0, seed=1, adc=True, noise_steps=()):
        self.fs = fs
        self.rs = rs
        self.esn0_db = esn0_db
        self.cfo_hz = cfo_hz
        self.drift_hz_s = drift_hz_s
        self.ppm = ppm
        self.phase_jumps = list(phase_jumps)
        self.dropouts = list(dropouts)
        self.rms_lsb = rms_lsb
        self.seed = seed
        self.adc = adc
        self.noise_steps = list(noise_steps)

    @property
    def ratio(self):
        return 1.0 + self.ppm * 1e-6

    def noise_power(self, signal_power, esn0_db=None):
        esn0_db = self.esn0_db if esn0_db is None else esn0_db
        if esn0_db is None:
            return 0.0
        return signal_power * (self.fs / self.rs) / 10 ** (esn0_db / 10)

    def noise_profile(self, count, signal_power):
        """Noise power per output sample, each step setting Es/N0 up to the next."""
        power = np.full(count, self.noise_power(signal_power))
        for k, (sample, esn0_db) in enumerate(self.noise_steps):
            end = self.noise_steps[k + 1][0] if k + 1 < len(self.noise_steps) else count
            power[sample:end] = self.noise_power(signal_power, esn0_db)
        return power

    def gain(self, signal_power):
        if self.rms_lsb is None:
            return 1.0
        return self.rms_lsb / np.sqrt(signal_power + self.noise_power(signal_power))

    def resample(self, x):
        """Output n is the cubic Lagrange interpolant of x at n * ratio."""
        padded = np.concatenate([[0.0], x, [0.0, 0.0]])
        count = int(np.floor((len(x) - 1) / self.ratio)) + 1
        position = np.arange(count) * self.ratio
        base = np.floor(position).astype(np.int64)
        mu = position - base
        xm1, x0, x1, x2 = (padded[base + k] for k in range(4))
        c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
        c2 = xm1 / 2 - x0 + x1 / 2
        c3 = -xm1 / 6 + x0 / 2 - x1 / 2 + x2 / 6
        return ((c3 * mu + c2) * mu + c1) * mu + x0

    def phase(self, count):
        n = np.arange(count, dtype=np.float64)
        step = 1.0 / self.fs
        phase = 2 * np.pi * step * (n * self.cfo_hz + self.drift_hz_s * step * n * (n - 1) / 2)
        for sample, radians in self.phase_jumps:
            phase[sample:] += radians
        return phase

    def apply(self, x, signal_power, noise=True):
        y = self.resample(np.asarray(x, dtype=np.complex128)) if self.ppm else \
            np.asarray(x, dtype=np.complex128).copy()
        y *= np.exp(1j * self.phase(len(y)))
        for start, length in self.dropouts:
            y[start:start + length] = 0.0
        sigma2 = self.noise_profile(len(y), signal_power)
        if noise and np.any(sigma2 > 0):
            rng = np.random.default_rng(self.seed)
            y += np.sqrt(sigma2 / 2) * (rng.standard_normal(len(y))
                                        + 1j * rng.standard_normal(len(y)))
        y *= self.gain(signal_power)
        return quantize(y) if self.adc else y


def write_samples(path, samples):
    data = np.stack([samples.real, samples.imag], axis=1).astype(np.int64)
    np.savetxt(path, data, fmt="%d")


def read_samples(path):
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return data[:, 0] + 1j * data[:, 1]
