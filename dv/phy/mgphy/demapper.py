# Marker search, header decode, Es/N0 estimate and LLRs
import numpy as np
from scipy.special import erf

from . import onair

from .tracking import lr_frequency

SEARCH, HEADER, BODY, MARKER_CHECK = 0, 1, 2, 3
SEGMENT = 8
BINS = (0.0, 1 / 32, -1 / 32)
# symbols after the header that the framer still corrects before the carrier loop loads
LOAD_DELAY = 4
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
    total = np.sum(np.abs(unmasked))
    if total == 0 or 2 * abs(spectrum[index]) < total or (word >> 4) == 3:
        return None
    return word


def reference_symbols(bits, modulation):
    """Bits as sent, on the points +-1 or +-1 +-j, differential ones from phase 0 or pi/4."""
    bits = np.asarray(bits)
    if modulation == "bpsk":
        return 1.0 - 2.0 * bits
    if modulation == "dbpsk":
        return 1.0 - 2.0 * (np.cumsum(bits) & 1)
    return onair.map_bits(bits, modulation) * np.sqrt(2)


def magnitude(x):
    a, b = abs(x.real), abs(x.imag)
    return max(a, b) + 0.375 * min(a, b)


class Demapper:
    def __init__(self, modulation, marker_threshold=32, flywheel_misses=4, segment=SEGMENT,
                 marker_lags=None, survey=False, trace=False):
        self.modulation = modulation
        self.qm = onair.bits_per_symbol(modulation)
        self.differential = modulation in ("dbpsk", "dqpsk")
        self.bpsk = self.qm == 1
        self.marker_threshold = marker_threshold
        self.flywheel_misses = max(flywheel_misses, 1)
        self.header_symbols = 32 // self.qm
        self.marker_symbols = 64 // self.qm
        self.reference = reference_symbols(onair.MARKER_BITS, modulation)
        self.known = reference_symbols(onair.idle_block().bits(modulation), modulation)
        self.segment = segment
        self.marker_lags = marker_lags or self.marker_symbols // 2
        k = np.arange(self.marker_symbols)
        self.bin_rotors = [np.exp(-2j * np.pi * b * k) for b in BINS]
        self.survey = survey
        self.trace = [] if trace else None
        self.hits = []
        self.blocks = []
        self.events = []
        self.esn0 = 0.0
        self.open_loop = True
        self.on_found = None
        self.on_load = None
        self.on_search = None
        self.index = -1
        self.reset()

    def reset(self):
        self.previous = 0j
        self.history = []
        self.search()

    def search(self):
        """Abort the block in progress and search, keeping history and previous symbol."""
        if getattr(self, "state", SEARCH) != SEARCH and self.on_search is not None:
            self.on_search()
        self.state = SEARCH
        self.rotation = 0
        self.misses = 0
        self.carried = None
        self.correction = None

    def lock_fell(self, time):
        if self.state != SEARCH:
            self.events.append(("marker lost", time))
        self.search()

    def soft_values(self, z, rotation):
        """Soft values after the rotation (coherent), or the differential soft values."""
        if self.differential:
            prev = self.previous
            if self.bpsk:
                b0 = (abs(prev.real + z.real) - abs(prev.real - z.real)) / 2
                return (b0,)
            p, q = z.real + z.imag, z.imag - z.real
            pp, qp = prev.real + prev.imag, prev.imag - prev.real
            m0 = max(abs(pp + p), abs(qp + q))
            m1 = max(abs(pp + q), abs(qp - p))
            m2 = max(abs(pp - p), abs(qp - q))
            m3 = max(abs(pp - q), abs(qp + p))
            return ((max(m0, m1) - max(m2, m3)) / 2, (max(m0, m3) - max(m1, m2)) / 2)
        i, q = z.real, z.imag
        if self.bpsk:
            return ((i,), (-i,))[rotation]
        return ((i, q), (q, -i), (-i, -q), (-q, i))[rotation]

    def correlate(self):
        """Segment metric of the window in every frequency bin: found, best bin, the coherent
        sum of bin 0 and the normalized metric."""
        window = np.array(self.history)
        power = float(np.sum(window.real ** 2 + window.imag ** 2))
        best = (-1.0, 0)
        products = window * np.conj(self.reference)
        coherent = complex(np.sum(products))
        for b, rotor in enumerate(self.bin_rotors):
            segments = (products * rotor).reshape(-1, self.segment).sum(axis=1)
            total = sum(magnitude(c) for c in segments)
            if total > best[0]:
                best = (total, b)
        total, b = best
        return total > 0 and total * total >= self.marker_threshold * power, b, coherent, \
            total * total / max(64 * power, 1e-30)

    def rotation_of(self, coherent):
        """Nearest rotation of the coherent correlation (ignored by differential decoding)."""
        steps = 2 if self.bpsk else 4
        return int(np.round(np.angle(coherent) / (2 * np.pi) * steps)) % steps

    def estimate(self, b):
        """Data-aided frequency and phase over the marker window, the phase at its last symbol.

        The phase comes from the segment sums turned by the estimate to the window centre,
        which stays unambiguous for any error below 1/SEGMENT cycles per symbol.
        """
        window = np.array(self.history)
        products = window * np.conj(self.reference) * self.bin_rotors[b]
        residual = lr_frequency(products, self.marker_lags)
        segments = products.reshape(-1, self.segment).sum(axis=1)
        count = len(window)
        centre = (count - 1) / 2
        middles = np.arange(len(segments)) * self.segment + (self.segment - 1) / 2
        turned = np.sum(segments * np.exp(-2j * np.pi * residual * (middles - centre)))
        # the bin rotor turns the products by -b per symbol from the first window symbol
        phase = float(np.angle(turned)) + 2 * np.pi * BINS[b] * centre
        frequency = BINS[b] + residual
        return frequency, phase + 2 * np.pi * frequency * (count - 1 - centre)

    def push(self, z, time):
        self.index += 1
        self.history.append(z)
        if len(self.history) > self.marker_symbols:
            self.history.pop(0)
        if self.correction is not None:
            frequency, phase, origin = self.correction
            z = z * np.exp(-1j * (phase + 2 * np.pi * frequency * (self.index - origin)))

        if self.state == SEARCH:
            if len(self.history) < self.marker_symbols:
                self.previous = z
                return
            found, b, coherent, metric = self.correlate()
            if self.trace is not None:
                self.trace.append((self.index, time, metric, b, self.open_loop))
            if found and self.survey:
                self.hits.append((self.index, time, metric))
                found = False
            if found:
                self.events.append(("marker lock", time, self.index))
                self.found_marker(b, coherent, time, searched=True)
            else:
                self.previous = z
            return

        soft = self.soft_values(z, self.rotation)
        if self.state == HEADER:
            self.collect(z, soft)
            self.previous = z
            if len(self.soft) == 32:
                self.read_header(time)
            return

        self.previous = z
        if self.state == BODY:
            self.collect(z, soft)
            if self.correction is not None and self.index + 1 == self.load_index:
                self.load()
            if len(self.soft) == 32 + self.length:
                self.finish_block()
                self.state = MARKER_CHECK
                self.marker_count = 0
            return

        # marker check at the last marker symbol after the body
        self.marker_count += 1
        if self.marker_count < self.marker_symbols:
            return
        found, b, coherent, _ = self.correlate()
        if found:
            self.misses = 0
            self.begin_header(self.rotation_of(coherent), time, searched=False)
            return
        self.misses += 1
        if self.misses >= self.flywheel_misses:
            self.events.append(("marker lost", time))
            self.search()
            return
        self.begin_header(self.rotation, time, searched=False)

    def found_marker(self, b, coherent, time, searched):
        """A marker from the search: rotation, and the estimate while the carrier loop is held."""
        if self.on_found is not None:
            self.on_found(time)
        rotation = self.rotation_of(coherent)
        if self.open_loop:
            # take the rotation at the last marker symbol, where the estimate's phase is
            frequency, phase = self.estimate(b)
            steps = 2 if self.bpsk else 4
            rotation = self.rotation_of(np.exp(1j * phase))
            fine = float(np.angle(np.exp(1j * (phase - 2 * np.pi * rotation / steps))))
            self.correction = (frequency, fine, self.index)
            last = self.history[-1] * np.exp(-1j * fine)
            self.previous = last
        else:
            self.previous = self.history[-1]
        self.begin_header(rotation, time, searched)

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
            self.correction = None
            self.events.append(("header bad", time))
            self.events.append(("marker lost", time))
            self.search()
            return
        self.word = word
        self.events.append(("header", time, word))
        rate, block_type, size_class = onair.header_fields(word)
        self.length = onair.codeblock_length(rate, size_class)
        self.state = BODY
        self.load_index = self.index + 1 + LOAD_DELAY
        self.idle_header = block_type == onair.IDLE and rate == onair.UNCODED and size_class == 0

    def load(self):
        """Carrier loop from the estimate, from load_index on, over the rest of an idle block
        first."""
        frequency, phase, origin = self.correction
        self.correction = None
        if self.on_load is None:
            return
        known = None
        if self.idle_header:
            first = self.marker_symbols + self.header_symbols + LOAD_DELAY
            turn = np.exp(1j * self.rotation * (np.pi if self.bpsk else np.pi / 2))
            known = self.known[first:] * turn
        self.on_load(frequency, phase + 2 * np.pi * frequency * (self.load_index - origin), known)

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
