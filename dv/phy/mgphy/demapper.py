# Marker search, header decode, Es/N0 estimate and LLRs
import numpy as np
from scipy.special import erf

from . import onair

SEARCH, HEADER, BODY, MARKER_CHECK = 0, 1, 2, 3
MARKER_WORD = onair.MARKER
WORD_MASK = (1 << 64) - 1
SHORT_COMPONENTS = 32
LONG_COMPONENTS = 512
CODE_LOW = 0.0
CODE_HIGH = 255.0


def esn0_code(gamma):
    return 4 * (10 * np.log10(gamma) + 8)


def code_gamma(code):
    return 10 ** ((code / 4 - 8) / 10)


def mean_magnitude(gamma):
    """E[|a + n|] / a for a component of amplitude a and noise variance a^2 / gamma."""
    gamma = np.asarray(gamma, dtype=np.float64)
    return np.sqrt(2 / (np.pi * gamma)) * np.exp(-gamma / 2) + erf(np.sqrt(gamma / 2))


def build_inverse():
    """Ratio rho / (1 - rho) of the moment estimator against gamma, for interpolation."""
    gamma = code_gamma(np.linspace(CODE_LOW, CODE_HIGH, 25501))
    h = mean_magnitude(gamma)
    rho = h ** 2 / (1 + 1 / gamma)
    return np.log(rho / (1 - rho)), gamma


INVERSE_RATIO, INVERSE_GAMMA = build_inverse()


class Estimate:
    """Moment-based Es/N0 estimate of one set of symbol components."""

    def __init__(self, total, square, count, bpsk):
        self.count = count
        if total <= 0:
            self.gamma = code_gamma(CODE_LOW)
            self.mean = 0.0
            self.code = 0.0
            return
        denominator = count * square - total * total
        if denominator <= 0:
            self.gamma = code_gamma(CODE_HIGH)
        else:
            ratio = np.log(total * total / denominator)
            self.gamma = float(np.interp(ratio, INVERSE_RATIO, INVERSE_GAMMA))
        self.mean = total / count
        code = float(np.clip(esn0_code(self.gamma), CODE_LOW, CODE_HIGH))
        self.code = max(code - 12, 0.0) if bpsk else code

    @property
    def scale(self):
        """LLR in nats per unit of soft value, 2 a / sigma^2."""
        if self.mean <= 0:
            return 0.0
        return 2 * self.gamma * float(mean_magnitude(self.gamma)) / self.mean


def fast_hadamard(values):
    r = np.array(values, dtype=np.float64)
    h = 1
    while h < len(r):
        r = r.reshape(-1, 2, h)
        r = np.stack([r[:, 0] + r[:, 1], r[:, 0] - r[:, 1]], axis=1).reshape(-1)
        h *= 2
    return r


def decode_header(soft):
    """Header soft values to the six-bit word, or None when unreadable."""
    unmasked = np.asarray(soft, dtype=np.float64) * (1 - 2 * onair.MASK_BITS)
    spectrum = fast_hadamard(unmasked)
    index = int(np.argmax(np.abs(spectrum)))
    word = (index << 1) | (1 if spectrum[index] < 0 else 0)
    if 2 * abs(spectrum[index]) < np.sum(np.abs(unmasked)) or (word >> 4) == 3:
        return None
    return word


class Demapper:
    def __init__(self, modulation, marker_threshold=8, flywheel_misses=4):
        self.modulation = modulation
        self.qm = onair.bits_per_symbol(modulation)
        self.differential = modulation in ("dbpsk", "dqpsk")
        self.bpsk = self.qm == 1
        self.rotations = 1 if self.differential else (2 if self.bpsk else 4)
        self.marker_threshold = marker_threshold
        self.flywheel_misses = max(flywheel_misses, 1)
        self.header_symbols = 32 // self.qm
        self.marker_symbols = 64 // self.qm
        self.blocks = []
        self.events = []
        self.esn0 = 0.0
        self.reset()

    def reset(self):
        self.previous = 0j
        self.windows = [0] * self.rotations
        self.search()

    def search(self):
        """Abort the block in progress and search, keeping history and previous symbol."""
        self.state = SEARCH
        self.rotation = 0
        self.misses = 0
        self.carried = None

    def lock_fell(self, time):
        if self.state != SEARCH:
            self.events.append(("marker lost", time))
        self.search()

    def soft_values(self, z):
        """Soft values per rotation (coherent) or the differential soft values."""
        if self.differential:
            prev = self.previous
            if self.bpsk:
                b0 = (abs(prev.real + z.real) - abs(prev.real - z.real)) / 2
                return [(b0,)]
            p, q = z.real + z.imag, z.imag - z.real
            pp, qp = prev.real + prev.imag, prev.imag - prev.real
            m0 = max(abs(pp + p), abs(qp + q))
            m1 = max(abs(pp + q), abs(qp - p))
            m2 = max(abs(pp - p), abs(qp - q))
            m3 = max(abs(pp - q), abs(qp + p))
            return [((max(m0, m1) - max(m2, m3)) / 2, (max(m0, m3) - max(m1, m2)) / 2)]
        i, q = z.real, z.imag
        if self.bpsk:
            return [(i,), (-i,)]
        return [(i, q), (q, -i), (-i, -q), (-q, i)]

    def correlate(self, values):
        """Shift the hard bits into each rotation's window, and find the best rotation."""
        best, best_rotation = 65, 0
        for rotation, soft in enumerate(values):
            window = self.windows[rotation]
            for v in soft:
                window = (window >> 1) | ((1 if v < 0 else 0) << 63)
            self.windows[rotation] = window
            distance = (window ^ MARKER_WORD).bit_count()
            if distance < best:
                best, best_rotation = distance, rotation
        return best, best_rotation

    def push(self, z, time):
        values = self.soft_values(z)
        self.previous = z
        distance, rotation = self.correlate(values)
        found = distance <= self.marker_threshold
        soft = values[0] if self.differential else values[self.rotation]

        if self.state == SEARCH:
            if found:
                self.events.append(("marker lock", time))
                self.begin_header(rotation, time, searched=True)
            return

        if self.state == HEADER:
            self.collect(z, soft)
            if len(self.soft) == 32:
                self.read_header(time)
            return

        if self.state == BODY:
            self.collect(z, soft)
            if len(self.soft) == 32 + self.length:
                self.finish_block()
                self.state = MARKER_CHECK
                self.marker_count = 0
            return

        # marker check at the last marker symbol after the body
        self.marker_count += 1
        if self.marker_count < self.marker_symbols:
            return
        if found:
            self.misses = 0
            self.begin_header(rotation, time, searched=False)
            return
        self.misses += 1
        if self.misses >= self.flywheel_misses:
            self.events.append(("marker lost", time))
            self.search()
            return
        self.begin_header(self.rotation, time, searched=False)

    def begin_header(self, rotation, time, searched):
        self.state = HEADER
        self.rotation = rotation
        self.marker_time = time
        self.searched = searched
        self.soft = []
        self.total = 0.0
        self.square = 0.0
        self.count = 0
        self.short = None
        self.long = None

    def collect(self, z, soft):
        self.soft.extend(soft)
        if self.count < LONG_COMPONENTS:
            components = (z.real,) if self.bpsk else (z.real, z.imag)
            for x in components:
                m = abs(x)
                self.total += m
                self.square += m * m
            self.count += len(components)
            if self.count == SHORT_COMPONENTS:
                self.short = Estimate(self.total, self.square, self.count, self.bpsk)
            elif self.count == LONG_COMPONENTS:
                self.long = Estimate(self.total, self.square, self.count, self.bpsk)
                self.esn0 = self.long.code

    def read_header(self, time):
        word = decode_header(self.soft)
        if word is None:
            self.events.append(("header bad", time))
            self.events.append(("marker lost", time))
            self.search()
            return
        self.word = word
        self.events.append(("header", time, word))
        rate, _, size_class = onair.header_fields(word)
        self.length = onair.codeblock_length(rate, size_class)
        self.state = BODY

    def finish_block(self):
        # scale by the last block's long estimate when framing was continuous
        used = self.carried if self.carried is not None else self.short
        self.carried = self.long
        rate, block_type, size_class = onair.header_fields(self.word)
        if block_type == onair.IDLE:
            return
        body = np.array(self.soft[32:], dtype=np.float64)
        llr = body * used.scale * (1 - 2 * onair.SCRAMBLER[:self.length])
        self.blocks.append({
            "word": self.word, "rate": rate, "type": block_type, "size": size_class,
            "time": self.marker_time, "rotation": self.rotation, "esn0": used.code,
            "searched": self.searched, "llr": llr})
