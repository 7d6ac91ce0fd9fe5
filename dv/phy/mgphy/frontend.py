# Front end: DC removal, mixer, CIC, halfband, AGC, matched filter
import numpy as np
from scipy import signal

from .modulator import converter_rate, rrc, symbol_rate

CIC_STAGES = 4


def cic_taps(ratio):
    taps = np.ones(1)
    for _ in range(CIC_STAGES):
        taps = np.convolve(taps, np.ones(ratio))
    return taps / ratio ** CIC_STAGES


def cic_response(f, ratio):
    """CIC gain at frequency f in cycles per CIC output sample."""
    if ratio == 1:
        return np.ones_like(f)
    f = np.asarray(f, dtype=np.float64)
    low = np.abs(f) < 1e-12
    g = np.ones_like(f)
    x = f[~low]
    g[~low] = np.abs(np.sin(np.pi * x) / (ratio * np.sin(np.pi * x / ratio))) ** CIC_STAGES
    return g


# halfband taps b[0..9] of the specification, b[9] the centre, in units of 2^-15
HALFBAND_FLAT = (55, -28, -304, 80, 984, -148, -2682, 208, 10139, 16152)
HALFBAND_DROOP = (83, -30, -451, 52, 1437, 68, -3767, -1092, 10891, 18377)


def halfband_taps(ratio):
    half = HALFBAND_FLAT if ratio == 1 else HALFBAND_DROOP
    return np.array(half + half[-2::-1], dtype=np.float64) / 2 ** 15


def cic_gain(ratio):
    """CIC gain R^4 / 2^s after the output shift of the specification."""
    if ratio == 1:
        return 1.0
    return ratio ** CIC_STAGES / 2.0 ** int(np.ceil(np.log2(ratio ** CIC_STAGES)))


def matched_taps(rolloff, sps, span=8):
    """Root-raised-cosine taps over the span, normalized to unit DC gain."""
    half = int(np.floor(span * sps / 2 + 0.5))
    pulse = rrc(np.arange(-half, half + 1) / sps, rolloff)
    return pulse / np.sum(pulse)


class FrontEnd:
    def __init__(self, build, ratio, rolloff, dc_shift=20, agc_block=32, agc_shift=4,
                 agc_target=2896.0, span=8):
        self.fs = converter_rate(build)
        self.rs = symbol_rate(build, ratio)
        self.ratio = ratio
        self.cic_sps = self.fs / ratio / self.rs
        self.mf_sps = self.cic_sps / 2
        mu = 2.0 ** -dc_shift
        self.dc_b, self.dc_a = np.array([1.0, -1.0]), np.array([1.0, -(1.0 - mu)])
        self.cic = cic_taps(ratio) * cic_gain(ratio)
        self.halfband = halfband_taps(ratio)
        self.matched = matched_taps(rolloff, self.mf_sps, span)
        self.agc_block = agc_block
        self.agc_gain_step = 2.0 ** -agc_shift
        self.agc_target = agc_target ** 2
        self.reset()

    def reset(self):
        self.dc_state = np.zeros(1, dtype=np.complex128)
        self.phase = 0
        self.word = 0
        self.cic_state = np.zeros(len(self.cic) - 1, dtype=np.complex128)
        self.cic_count = 0
        self.hb_state = np.zeros(len(self.halfband) - 1, dtype=np.complex128)
        self.hb_count = 0
        self.agc_log = None
        self.agc_pending = np.zeros(0, dtype=np.complex128)
        self.mf_state = np.zeros(len(self.matched) - 1, dtype=np.complex128)

    def set_frequency(self, hz):
        self.word = int(round(hz / self.fs * 2 ** 32))

    @property
    def frequency(self):
        return self.word * self.fs / 2 ** 32

    def mix(self, x):
        # mix by exp(-j 2 pi phase / 2^32) with a 32-bit phase accumulator
        n = np.arange(len(x), dtype=np.uint64)
        phase = (np.uint64(self.phase) + n * np.uint64(self.word % 2 ** 32)) & np.uint64(0xFFFFFFFF)
        self.phase = int((self.phase + len(x) * (self.word % 2 ** 32)) % 2 ** 32)
        return x * np.exp(-2j * np.pi * phase.astype(np.float64) / 2 ** 32)

    def decimate(self, x, taps, state, count, factor):
        if len(x) == 0:
            return x, state, count
        y, state = signal.lfilter(taps, 1.0, x, zi=state)
        first = (factor - 1 - count) % factor
        return y[first::factor], state, (count + len(x)) % factor

    def agc(self, x):
        """Block AGC: the gain is updated in the log domain once per block."""
        data = np.concatenate([self.agc_pending, x])
        blocks = len(data) // self.agc_block
        out = np.empty(blocks * self.agc_block, dtype=np.complex128)
        for b in range(blocks):
            block = data[b * self.agc_block:(b + 1) * self.agc_block]
            power = max(np.mean(np.abs(block) ** 2), 1e-30)
            if self.agc_log is None:
                self.agc_log = 0.0
            out[b * self.agc_block:(b + 1) * self.agc_block] = block * 2.0 ** self.agc_log
            error = np.log2(self.agc_target / power) - 2 * self.agc_log
            # the gain code spans 1/16 to 4096, as in the specification
            self.agc_log = min(max(self.agc_log + 0.5 * self.agc_gain_step * error, -4.0), 12.0)
        self.agc_pending = data[blocks * self.agc_block:]
        return out

    @property
    def agc_gain(self):
        return 2.0 ** (self.agc_log or 0.0)

    def process(self, x, capture=None):
        """Converter samples to (CIC output, matched-filter output)."""
        y, self.dc_state = signal.lfilter(self.dc_b, self.dc_a, x, zi=self.dc_state)
        y = self.mix(y)
        if self.ratio > 1:
            cic, self.cic_state, self.cic_count = self.decimate(
                y, self.cic, self.cic_state, self.cic_count, self.ratio)
        else:
            cic = y
        hb, self.hb_state, self.hb_count = self.decimate(
            cic, self.halfband, self.hb_state, self.hb_count, 2)
        levelled = self.agc(hb)
        if len(levelled) == 0:
            return cic, levelled
        mf, self.mf_state = signal.lfilter(self.matched, 1.0, levelled, zi=self.mf_state)
        if capture is not None:
            for name, value in (("mixer", y), ("cic", cic), ("halfband", hb),
                                ("agc", levelled), ("matched", mf)):
                capture.setdefault(name, []).append(value)
        return cic, mf
