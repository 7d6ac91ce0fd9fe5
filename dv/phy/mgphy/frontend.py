# Front end: DC removal, mixer, CIC, halfband, AGC, matched filter
import numpy as np
from scipy import signal

from .modulator import converter_rate, rrc, symbol_rate

CIC_STAGES = 4
# largest power error of a settled AGC block, in octaves (4 eighths)
AGC_SETTLED = 0.5


def saturate(x, limit=32767.0):
    return np.clip(x.real, -limit - 1, limit) + 1j * np.clip(x.imag, -limit - 1, limit)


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
    # gain code range 0..4095 in 1/256 octave, unity at 1024
    GAIN_LOW = -4.0
    GAIN_HIGH = 4095 / 256 - 4.0

    def __init__(self, build, ratio, rolloff, dc_shift=15, agc_block=32, agc_step=4,
                 agc_target=2896.0, span=8):
        self.fs = converter_rate(build)
        self.rs = symbol_rate(build, ratio)
        self.ratio = ratio
        self.cic_sps = self.fs / ratio / self.rs
        self.mf_sps = self.cic_sps / 2
        self.dc_shift = dc_shift
        mu = 2.0 ** -dc_shift
        self.dc_b, self.dc_a = np.array([1.0, -1.0]), np.array([1.0, -(1.0 - mu)])
        self.cic = cic_taps(ratio) * cic_gain(ratio)
        self.halfband = halfband_taps(ratio)
        self.matched = matched_taps(rolloff, self.mf_sps, span)
        self.agc_block = agc_block
        self.agc_fraction = 2.0 ** -agc_step
        self.agc_power = agc_block * agc_target ** 2
        self.dc_state = np.zeros(1, dtype=np.complex128)
        self.agc_gains = [0.0, 0.0]
        self.flush()

    def flush(self):
        """Restart the filters, keeping the DC estimate and the AGC gain."""
        self.phase = 0
        self.word = 0
        self.cic_state = np.zeros(len(self.cic) - 1, dtype=np.complex128)
        self.cic_count = 0
        self.hb_state = np.zeros(len(self.halfband) - 1, dtype=np.complex128)
        self.hb_count = 0
        self.agc_gains = [self.agc_gains[0]] * 2
        self.agc_fill = 0
        self.agc_sum = 0.0
        self.agc_settled = False
        self.settled_reports = np.zeros(0, dtype=bool)
        self.mf_state = np.zeros(len(self.matched) - 1, dtype=np.complex128)

    def set_word(self, word):
        self.word = int(round(word)) % 2 ** 32

    def set_frequency(self, hz):
        self.set_word(hz / self.fs * 2 ** 32)

    @property
    def frequency(self):
        word = self.word - 2 ** 32 if self.word >= 2 ** 31 else self.word
        return word * self.fs / 2 ** 32

    def mix(self, x):
        # mix by exp(-j 2 pi phase / 2^32) with a 32-bit phase accumulator
        n = np.arange(len(x), dtype=np.uint64)
        phase = (np.uint64(self.phase) + n * np.uint64(self.word)) & np.uint64(0xFFFFFFFF)
        self.phase = int((self.phase + len(x) * self.word) % 2 ** 32)
        return x * np.exp(-2j * np.pi * phase.astype(np.float64) / 2 ** 32)

    def decimate(self, x, taps, state, count, factor):
        if len(x) == 0:
            return x, state, count
        y, state = signal.lfilter(taps, 1.0, x, zi=state)
        first = (factor - 1 - count) % factor
        return y[first::factor], state, (count + len(x)) % factor

    def agc(self, x):
        """Block AGC on its own output, the step of block b applying from block b + 2.
        Also returns the settled report in force after each sample."""
        out = np.empty_like(x)
        settled = np.empty(len(x), dtype=bool)
        k = 0
        while k < len(x):
            take = min(self.agc_block - self.agc_fill, len(x) - k)
            segment = saturate(x[k:k + take] * 2.0 ** self.agc_gains[0])
            out[k:k + take] = segment
            settled[k:k + take] = self.agc_settled
            self.agc_sum += float(np.sum(segment.real ** 2 + segment.imag ** 2))
            self.agc_fill += take
            k += take
            if self.agc_fill == self.agc_block:
                error = np.log2(self.agc_power) - np.log2(max(self.agc_sum, 1.0))
                step = 0.5 * error * self.agc_fraction
                upcoming = min(max(self.agc_gains[1] + step, self.GAIN_LOW), self.GAIN_HIGH)
                self.agc_gains = [self.agc_gains[1], upcoming]
                self.agc_fill = 0
                self.agc_sum = 0.0
                self.agc_settled = abs(error) <= AGC_SETTLED
                settled[k - 1] = self.agc_settled
        return out, settled

    @property
    def agc_gain(self):
        return 2.0 ** self.agc_gains[0]

    def process(self, x, capture=None):
        """Converter samples to (CIC output, matched-filter output)."""
        y = x
        if self.dc_shift:
            y, self.dc_state = signal.lfilter(self.dc_b, self.dc_a, x, zi=self.dc_state)
        y = self.mix(y)
        if self.ratio > 1:
            cic, self.cic_state, self.cic_count = self.decimate(
                y, self.cic, self.cic_state, self.cic_count, self.ratio)
        else:
            cic = y
        hb_count = self.hb_count
        previous = self.agc_settled
        hb, self.hb_state, self.hb_count = self.decimate(
            cic, self.halfband, self.hb_state, self.hb_count, 2)
        levelled, settled = self.agc(hb)

        # keep the AGC report after each CIC sample, that of the last halfband sample by then
        first = (1 - hb_count) % 2
        done = (np.arange(len(cic)) - first) // 2 + 1
        self.settled_reports = np.concatenate([[previous], settled])[done]
        if len(levelled) == 0:
            return cic, levelled
        mf, self.mf_state = signal.lfilter(self.matched, 1.0, levelled, zi=self.mf_state)
        mf = saturate(mf)
        if capture is not None:
            for name, value in (("mixer", y), ("cic", cic), ("halfband", hb),
                                ("agc", levelled), ("matched", mf)):
                capture.setdefault(name, []).append(value)
        return cic, mf
