"""Bit-exact model of the receive front end, written from its specification."""
import numpy as np

BUILDS = {
    "large": {"rate_max": 200, "mf_taps": 21, "sps": 2.4, "clocks": 4},
    "small": {"rate_max": 32, "mf_taps": 33, "sps": 4.0, "clocks": 15},
}

HB_FLAT = [55, -28, -304, 80, 984, -148, -2682, 208, 10139, 16152]
HB_DROOP = [83, -30, -451, 52, 1437, 68, -3767, -1092, 10891, 18377]

MF_HALF = {
    ("large", 0): [233, 135, -498, -364, 885, 1024, -1315, -2694, 1656, 10080, 14485],
    ("large", 1): [-95, 182, -31, -350, 349, 922, -815, -2573, 1247, 10077, 14944],
    ("large", 2): [-94, -52, 227, -56, -206, 509, -129, -2148, 626, 9925, 15566],
    ("small", 0): [174, 81, -150, -350, -307, 49, 535, 771, 435, -451, -1395, -1628,
                   -526, 1949, 5094, 7727, 8752],
    ("small", 1): [17, 108, 78, -78, -207, -120, 209, 532, 465, -180, -1101, -1536,
                   -690, 1684, 4949, 7793, 8921],
    ("small", 2): [-83, -31, 88, 135, 25, -135, -123, 127, 348, 127, -615, -1286,
                   -870, 1286, 4744, 7989, 9318],
}


def symmetric(half):
    return np.array(half + half[-2::-1], dtype=np.int64)


def sat16(x):
    return np.clip(x, -32768, 32767)


def sine_table():
    k = np.arange(1024)
    return np.round(32767 * np.sin(2 * np.pi * (k + 0.5) / 4096)).astype(np.int64)


SIN_QUARTER = sine_table()
AGC_MANTISSA = [round(2**14 * 2 ** (i / 32)) for i in range(32)]
SETTLED_EIGHTHS = 4


def sine(angle):
    angle = np.asarray(angle, dtype=np.int64)
    quadrant = angle >> 10
    k = angle & 1023
    index = np.where(quadrant & 1, 1023 - k, k)
    value = SIN_QUARTER[index]
    return np.where(quadrant >= 2, -value, value)


def log8(x):
    if x <= 0:
        return 0
    p = int(x).bit_length() - 1
    return 8 * p + (8 * int(x)) // (1 << p) - 8


def effective_rate(rate_div, build):
    if rate_div == 0:
        return 1
    return min(rate_div, BUILDS[build]["rate_max"])


def cic_shift(rate):
    return (rate**4 - 1).bit_length() if rate >= 2 else 0


class DcRemoval:
    """Per-rail DC estimate, kept across restarts."""

    def __init__(self):
        self.acc = [0, 0]

    def run(self, samples, shift):
        out = np.zeros_like(samples)
        for n in range(samples.shape[0]):
            for rail in range(2):
                x = int(samples[n, rail])
                if shift == 0:
                    out[n, rail] = x
                    self.acc[rail] = 0
                else:
                    acc = self.acc[rail]
                    out[n, rail] = x - ((acc + (1 << 15)) >> 16)
                    self.acc[rail] = acc + (((x << 16) - acc) >> shift)
        return out


def mix(a, freq):
    n = np.arange(a.shape[0], dtype=np.int64)
    phase = (n * (freq % (1 << 32))) % (1 << 32)
    angle = phase >> 20
    s = sine(angle)
    c = sine((angle + 1024) % 4096)
    re = (a[:, 0] * c + a[:, 1] * s + (1 << 12)) >> 13
    im = (a[:, 1] * c - a[:, 0] * s + (1 << 12)) >> 13
    return np.stack([re, im], axis=1)


def cic(m, rate):
    if rate == 1:
        return m.copy()
    kernel = np.ones(rate, dtype=np.int64)
    h = kernel
    for _ in range(3):
        h = np.convolve(h, kernel)
    shift = cic_shift(rate)
    count = m.shape[0] // rate
    out = np.zeros((count, 2), dtype=np.int64)
    for rail in range(2):
        v = np.convolve(m[:, rail], h)[: m.shape[0]]
        v = v[rate - 1 :: rate][:count]
        out[:, rail] = sat16((v + (1 << (shift - 1))) >> shift)
    return out


def fir(x, taps, decim):
    count = x.shape[0] // decim
    out = np.zeros((count, 2), dtype=np.int64)
    for rail in range(2):
        full = np.convolve(x[:, rail], taps)[: x.shape[0]]
        full = full[decim - 1 :: decim][:count]
        out[:, rail] = sat16((full + (1 << 14)) >> 15)
    return out


class Agc:
    """Block AGC; the gain code G is kept across restarts."""

    def __init__(self):
        self.gain = 1024

    def run(self, d, target, step):
        out = np.zeros_like(d)
        gains = []
        settled = []
        pending = [0, 0]
        blocks = (d.shape[0] + 31) // 32
        log_target = log8(32 * target * target)
        for b in range(blocks):
            if b >= 2:
                self.gain = min(max(self.gain + pending[b % 2], 0), 4095)
                pending[b % 2] = 0
            gains.append(self.gain)
            e = self.gain >> 8
            mant = AGC_MANTISSA[(self.gain >> 3) & 31]
            chunk = d[32 * b : 32 * b + 32]
            y = sat16((chunk * mant + (1 << (17 - e))) >> (18 - e))
            out[32 * b : 32 * b + 32] = y
            if chunk.shape[0] == 32:
                total = int(np.sum(y[:, 0] * y[:, 0] + y[:, 1] * y[:, 1]))
                err = log_target - log8(total)
                pending[b % 2] = (16 * err) >> step
                settled.append(abs(err) <= SETTLED_EIGHTHS)
        # the last sample of a block also sets the gain of the next block
        if blocks >= 2 and d.shape[0] % 32 == 0:
            self.gain = min(max(self.gain + pending[blocks % 2], 0), 4095)
        return out, gains, settled


class Dfe:
    """The chain from converter samples to matched-filter samples."""

    def __init__(self, build):
        self.build = build
        self.dc = DcRemoval()
        self.agc = Agc()

    def reset(self):
        self.dc = DcRemoval()
        self.agc = Agc()

    def run(self, samples, cfg, dc_samples=None):
        """Run one flush-to-flush stretch.

        samples: (N, 2) converter samples that reach the mixer.
        dc_samples: extra samples that only update the DC estimate, appended
        after the run (a sample accepted in the clock of a restart).
        """
        rate = effective_rate(cfg["rate_div"], self.build)
        a = self.dc.run(np.asarray(samples, dtype=np.int64), cfg["dc_shift"])
        if dc_samples is not None and len(dc_samples):
            self.dc.run(np.asarray(dc_samples, dtype=np.int64), cfg["dc_shift"])
        freq = (cfg["chan_freq"] + cfg["freq_offset"]) % (1 << 32)
        m = mix(a, freq)
        c = cic(m, rate)
        hb_taps = symmetric(HB_FLAT if rate == 1 else HB_DROOP)
        d = fir(c, hb_taps, 2)
        y, gains, settled = self.agc.run(d, cfg["agc_target"], cfg["agc_step"])
        rolloff = 2 if cfg["rolloff"] == 3 else cfg["rolloff"]
        g = symmetric(MF_HALF[(self.build, rolloff)])
        mf = fir(y, g, 1)
        return {"mix": m, "cic": c, "hb": d, "agc": y, "mf": mf, "gains": gains,
                "settled": settled, "final_gain": self.agc.gain}
