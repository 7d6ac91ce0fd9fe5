# Receive chain: acquisition, tracking, demapping and decoding
import numpy as np
from scipy import signal

from . import ldpc, onair
from .demapper import Demapper
from .frontend import FrontEnd
from .tracking import Tracker


SYMBOL_RADIUS = 2896.0


def band_edge_taps(rolloff, sps, span=8):
    half = int(round(span * sps / 2))
    t = np.arange(-half, half + 1) / sps
    bump = np.sinc(rolloff * t - 0.5) + np.sinc(rolloff * t + 0.5)
    edge = (1 + rolloff) / 2
    return bump * np.exp(2j * np.pi * edge * t), bump * np.exp(-2j * np.pi * edge * t)


class Receiver:
    def __init__(self, build="large", ratio=1, modulation="qpsk", rolloff=0.35,
                 chunk=64, detect_block=256, detect_threshold=1.25, floor_shift=3,
                 stages=((0.3, 6), (0.05, 20)), power_window=384, edge_noise=1.0,
                 initial_frequency=0.0,
                 tracker=None, demapper=None, frontend=None):
        self.ratio = ratio
        self.modulation = modulation
        self.qm = onair.bits_per_symbol(modulation)
        self.frontend = FrontEnd(build, ratio, rolloff, **(frontend or {}))
        self.rs = self.frontend.rs
        tracker = dict(tracker or {})
        tracker.setdefault("frequency_window", 0)
        self.tracker = Tracker(self.frontend.mf_sps, self.qm, **tracker)
        self.demapper = Demapper(modulation, **(demapper or {}))
        self.edge_upper, self.edge_lower = band_edge_taps(rolloff, self.frontend.cic_sps)
        self.edge_gain = float(np.sum(np.abs(self.edge_upper) ** 2))
        self.chunk = chunk
        self.detect_block = detect_block
        self.detect_threshold = detect_threshold
        self.floor_step = 2.0 ** -floor_shift
        self.stages = stages
        self.power_window = power_window
        self.edge_noise = edge_noise
        self.power_order = 4 if self.qm == 2 else 2
        self.initial_frequency = initial_frequency
        self.reset()

    def reset(self):
        self.frontend.reset()
        self.frontend.set_frequency(self.initial_frequency)
        self.demapper.reset()
        self.mode = "detect"
        self.floor = None
        self.detect_power = []
        self.detect_count = 0
        self.edge_state = [np.zeros(len(self.edge_upper) - 1, dtype=np.complex128)] * 2
        self.fll_count = 0
        self.stage = 0
        self.fine_sum = 0.0
        self.has_locked = False
        self.frequency = self.initial_frequency
        self.good_frequency = self.initial_frequency
        self.mf_buffer = []
        self.mf_offset = 0
        self.mf_total = 0
        self.events = []
        self.blocks = []

    def conv_time(self, mf_position):
        """Matched-filter sample position to converter sample index."""
        return 2 * self.ratio * mf_position + 2 * self.ratio - 1

    def event(self, name, sample):
        self.events.append((name, sample))

    def detect(self, cic, sample):
        self.detect_power.extend(np.abs(cic) ** 2)
        while len(self.detect_power) >= self.detect_block:
            power = float(np.mean(self.detect_power[:self.detect_block]))
            del self.detect_power[:self.detect_block]
            # skip the first block while the filters fill
            self.detect_count += 1
            if self.detect_count == 1:
                continue
            if self.floor is None:
                self.floor = max(power, 1e-12)
            elif power > self.detect_threshold * self.floor:
                self.mode = "fll"
                self.stage = 0
                self.fll_count = 0
                self.event("detect", sample)
                return
            else:
                self.floor += self.floor_step * (power - self.floor)

    def fll(self, cic, sample):
        if len(cic) == 0:
            return
        upper, self.edge_state[0] = signal.lfilter(self.edge_upper, 1.0, cic, zi=self.edge_state[0])
        lower, self.edge_state[1] = signal.lfilter(self.edge_lower, 1.0, cic, zi=self.edge_state[1])
        p_upper = np.sum(np.abs(upper) ** 2)
        p_lower = np.sum(np.abs(lower) ** 2)
        # remove the noise floor from the normalization, so the pull rate holds at low Es/N0
        noise = 2 * len(cic) * (self.floor or 0.0) * self.edge_gain * self.edge_noise
        total = p_upper + p_lower
        error = (p_upper - p_lower) / max(total - noise, 0.25 * total, 1e-30)
        gain, count = self.stages[self.stage]
        self.frequency += gain * error * self.rs
        self.frontend.set_frequency(self.frequency)
        self.fll_count += 1
        last = self.stage == len(self.stages) - 1
        if last and self.fll_count > count // 2:
            self.fine_sum += self.frequency
        if self.fll_count < count:
            return
        self.fll_count = 0
        if not last:
            self.stage += 1
            return

        # hand over the mean of the second half of the last stage
        self.frequency = self.fine_sum / (count - count // 2)
        self.fine_sum = 0.0
        self.frontend.set_frequency(self.frequency)
        self.mode = "track"
        self.event("handoff", sample)
        self.tracker.reset(self.mf_total + 2.0)
        self.demapper.reset()
        self.mf_buffer = []
        self.powers = []
        self.tracker.acquired = self.power_window == 0

    def estimate_frequency(self, mf):
        """Residual carrier from the M-th power periodogram of the matched-filter output."""
        self.powers.extend((mf ** self.power_order).tolist())
        if len(self.powers) < self.power_window * self.frontend.mf_sps:
            return
        size = 4 * len(self.powers)
        spectrum = np.abs(np.fft.fft(np.array(self.powers), size))
        peak = int(np.argmax(spectrum))
        if peak >= size // 2:
            peak -= size
        offset = peak / size * self.rs * self.frontend.mf_sps / self.power_order
        self.frequency += offset
        self.frontend.set_frequency(self.frequency)
        self.event("carrier", offset)
        self.powers = []
        self.tracker.acquired = True

    def track(self, mf):
        if not self.tracker.acquired:
            self.estimate_frequency(mf)
        if not self.mf_buffer:
            self.mf_offset = self.mf_total - len(mf)
        self.mf_buffer.extend((mf / SYMBOL_RADIUS).tolist())
        symbols, times = self.tracker.run(self.mf_buffer, self.mf_offset)
        if symbols:
            self.demapper.feed(symbols, [self.conv_time(t) for t in times])
            self.blocks.extend(self.demapper.blocks)
            self.demapper.blocks = []
        consumed = int(self.tracker.position) - 4 - self.mf_offset
        if consumed > 0:
            del self.mf_buffer[:consumed]
            self.mf_offset += consumed
        if self.tracker.lost:
            # re-enter acquisition from the last good frequency
            self.event("lost", self.conv_time(self.tracker.position))
            self.tracker.lost = False
            if self.has_locked:
                self.frequency = self.good_frequency
                self.frontend.set_frequency(self.frequency)
            self.mode = "fll"
            self.stage = len(self.stages) - 1 if self.has_locked else 0
            self.fll_count = 0
            self.fine_sum = 0.0
        elif self.tracker.locked and self.demapper.expected is not None:
            self.good_frequency = self.frequency
            self.has_locked = True

    def run(self, samples, capture=None):
        start = 0
        total = len(samples)
        while start < total:
            size = self.chunk * self.ratio * (32 if self.mode == "track" else 1)
            block = samples[start:start + size]
            cic, mf = self.frontend.process(block, capture)
            sample = start + len(block)
            self.mf_total += len(mf)
            if self.mode == "detect":
                self.detect(cic, sample)
            elif self.mode == "fll":
                self.fll(cic, sample)
            else:
                self.track(mf)
            start = sample
        return self.blocks


def decode_blocks(blocks, modulation, iterations=30, alpha=0.75):
    """Adds information bits, iteration count and the uncorrectable flag to each block."""
    groups = {}
    for block in blocks:
        groups.setdefault((block["rate"], block["size"]), []).append(block)
    for (rate, size_class), members in groups.items():
        llr = np.array([b["llr"] for b in members])
        if rate == onair.UNCODED:
            bits = (llr < 0).astype(np.int8)
            used = np.zeros(len(members), dtype=np.int64)
            failed = np.zeros(len(members), dtype=bool)
        else:
            code = ldpc.Code(rate, size_class, modulation)
            bits, used, failed = ldpc.decode(code, llr, iterations, alpha)
        for block, b, u, f in zip(members, bits, used, failed):
            block["bits"], block["iterations"], block["uncorrectable"] = b, int(u), bool(f)
    return blocks
