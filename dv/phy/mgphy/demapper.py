# Marker search, header decode, Es/N0 estimate and LLRs
import numpy as np

from . import onair


def reference_symbols(bits, modulation):
    """Marker bits in the domain where the search correlates (after differential decoding)."""
    bits = np.asarray(bits, dtype=np.int64)
    if modulation in ("bpsk", "dbpsk"):
        return 1.0 - 2.0 * bits
    pairs = bits.reshape(-1, 2)
    if modulation == "qpsk":
        return ((1 - 2 * pairs[:, 0]) + 1j * (1 - 2 * pairs[:, 1])) / np.sqrt(2)
    return ((1 - 2 * pairs[:, 1]) + 1j * (1 - 2 * pairs[:, 0])) / np.sqrt(2)


def soft_bits(d, modulation):
    """Decision-domain symbols to soft bits in sent order, positive means 0."""
    if modulation in ("bpsk", "dbpsk"):
        return d.real
    if modulation == "qpsk":
        return np.stack([d.real, d.imag], axis=1).ravel()
    return np.stack([d.imag, d.real], axis=1).ravel()


def estimate_esn0(z):
    """Second and fourth moment estimator: signal and noise power per symbol."""
    m2 = np.mean(np.abs(z) ** 2)
    m4 = np.mean(np.abs(z) ** 4)
    signal = np.sqrt(max(2 * m2 * m2 - m4, 0.0))
    noise = max(m2 - signal, 1e-12 * m2)
    return signal, noise


class Demapper:
    def __init__(self, modulation, search_threshold=0.55, flywheel_threshold=0.35,
                 header_threshold=0.5, misses=3, llr_scale=None, llr_limit=31):
        self.modulation = modulation
        self.qm = onair.bits_per_symbol(modulation)
        self.differential = modulation in ("dbpsk", "dqpsk")
        self.reference = reference_symbols(onair.MARKER_BITS, modulation)
        self.marker_length = len(self.reference)
        self.header_length = 32 // self.qm
        self.rotations = 1 if self.differential else (2 if self.qm == 1 else 4)
        self.search_threshold = search_threshold
        self.flywheel_threshold = flywheel_threshold
        self.header_threshold = header_threshold
        self.misses_allowed = misses
        self.llr_scale = llr_scale
        self.llr_limit = llr_limit
        self.reset()

    def reset(self):
        self.z = np.zeros(0, dtype=np.complex128)
        self.times = np.zeros(0)
        self.offset = 0
        self.search_from = self.marker_length
        self.expected = None
        self.rotation = 0
        self.misses = 0
        self.slips = 0
        self.blocks = []

    def decision_domain(self, start, stop):
        z = self.z[start - self.offset - 1:stop - self.offset]
        if self.modulation == "dbpsk":
            return z[1:] * np.conj(z[:-1])
        if self.modulation == "dqpsk":
            return z[1:] * np.conj(z[:-1]) * np.exp(1j * np.pi / 4)
        return z[1:]

    def correlate(self, first_end, last_end):
        """Best rotation metric for marker end positions first_end..last_end."""
        d = self.decision_domain(first_end - self.marker_length + 1, last_end + 1)
        corr = np.correlate(d, self.reference, "valid")
        magnitude = np.convolve(np.abs(d), np.ones(self.marker_length), "valid")
        angles = np.exp(-2j * np.pi * np.arange(self.rotations) / self.rotations)
        metric = (corr[:, None] * angles[None, :]).real / np.maximum(magnitude, 1e-30)[:, None]
        best = np.argmax(metric, axis=1)
        return metric[np.arange(len(best)), best], best

    def feed(self, symbols, times):
        self.z = np.concatenate([self.z, np.asarray(symbols, dtype=np.complex128)])
        self.times = np.concatenate([self.times, np.asarray(times, dtype=np.float64)])
        while self.step():
            pass
        # drop symbols no longer needed
        keep_from = (self.expected if self.expected is not None else self.search_from) \
            - self.marker_length - 4
        drop = keep_from - self.offset
        if drop > 0:
            self.z = self.z[drop:]
            self.times = self.times[drop:]
            self.offset += drop

    @property
    def available(self):
        return self.offset + len(self.z)

    def complete(self, end, header):
        rate, _, size_class = onair.header_fields(header[0])
        length = onair.codeblock_length(rate, size_class) // self.qm
        return end + self.header_length + length < self.available

    def step(self):
        if self.expected is None:
            # search every position that has a complete header behind it
            last = self.available - 1 - self.header_length - 3
            first = max(self.search_from, self.offset + self.marker_length + 1)
            if last < first:
                return False
            metric, rotation = self.correlate(first, last)
            for hit in np.flatnonzero(metric >= self.search_threshold):
                peak = hit + int(np.argmax(metric[hit:hit + 3]))
                end = first + peak
                header = self.read_header(end, int(rotation[peak]))
                if header is None:
                    continue
                if not self.complete(end, header):
                    self.search_from = end
                    return False
                self.rotation = int(rotation[peak])
                return self.accept(end, header, float(metric[peak]), searched=True)
            self.search_from = last + 1
            return False

        # flywheel: look for the marker where the last header said
        expected = self.expected
        if expected + self.header_length + 2 > self.available - 1:
            return False
        metric, rotation = self.correlate(expected - 1, expected + 1)
        peak = int(np.argmax(metric))
        hit = metric[peak] >= self.flywheel_threshold
        end = expected - 1 + peak if hit else expected
        turn = int(rotation[peak]) if hit else self.rotation
        header = self.read_header(end, turn)
        if header is None or (not hit and self.misses + 1 >= self.misses_allowed):
            self.expected = None
            self.misses = 0
            self.search_from = expected - 4
            return True
        if not self.complete(end, header):
            return False
        if hit:
            self.misses = 0
            if turn != self.rotation:
                self.slips += 1
                self.rotation = turn
        else:
            self.misses += 1
        return self.accept(end, header, float(metric[peak]), searched=False)

    def derotated(self, start, stop, rotation):
        d = self.decision_domain(start, stop)
        return d * np.exp(-2j * np.pi * rotation / self.rotations)

    def read_header(self, end, rotation):
        d = self.derotated(end + 1, end + 1 + self.header_length, rotation)
        word, metric = onair.decode_header(soft_bits(d, self.modulation))
        rate, block_type, size_class = onair.header_fields(word)
        if size_class == 3 or metric < self.header_threshold:
            return None
        return word, metric

    def accept(self, end, header, marker_metric, searched):
        word, header_metric = header
        rate, block_type, size_class = onair.header_fields(word)
        length = onair.codeblock_length(rate, size_class)
        data_start = end + 1 + self.header_length
        data_end = data_start + length // self.qm
        start = end - self.marker_length + 1
        z = self.z[start - self.offset:data_end - self.offset]
        signal, noise = estimate_esn0(z)
        d = self.derotated(data_start, data_end, self.rotation)
        d = d / (signal if self.differential else np.sqrt(signal))
        esn0 = signal / noise
        gain = {"bpsk": 4.0, "qpsk": 2 * np.sqrt(2), "dbpsk": 2.0, "dqpsk": np.sqrt(2)}
        llr = gain[self.modulation] * esn0 * soft_bits(d, self.modulation)
        if self.llr_scale is not None:
            llr = np.clip(np.round(llr * self.llr_scale), -self.llr_limit, self.llr_limit)
        llr = llr * (1 - 2 * onair.SCRAMBLER[:length])
        self.blocks.append({
            "word": word, "rate": rate, "type": block_type, "size": size_class,
            "end": end, "time": float(self.times[end - self.offset]),
            "rotation": self.rotation, "esn0": esn0, "marker_metric": marker_metric,
            "header_metric": header_metric, "searched": searched, "llr": llr})
        self.expected = data_end + self.marker_length - 1
        return True
