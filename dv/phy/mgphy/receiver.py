# Receive chain: acquisition, tracking, demapping and decoding
import numpy as np

from . import ldpc, onair
from .acquisition import POWER_BLOCK, TRACK, Acquisition
from .demapper import SEARCH as FRAMER_SEARCH, Demapper
from .frontend import FrontEnd
from .tracking import HELD, Tracker


class Receiver:
    def __init__(self, build="large", ratio=1, modulation="qpsk", rolloff=0.35, chunk_blocks=4,
                 frontend=None, acquisition=None, tracker=None, demapper=None):
        self.ratio = ratio
        self.modulation = modulation
        self.frontend = FrontEnd(build, ratio, rolloff, **(frontend or {}))
        self.acquisition = Acquisition(build, ratio, rolloff, **(acquisition or {}))
        self.tracker = Tracker(build, modulation, ratio, **(tracker or {}))
        self.demapper = Demapper(modulation, **(demapper or {}))
        self.demapper.on_found = self.acquisition.freeze
        self.demapper.on_load = self.load
        self.load_frequencies = []
        self.demapper.on_search = self.tracker.hold
        self.chunk_blocks = chunk_blocks
        self.block_samples = POWER_BLOCK * ratio
        self.mf_per_block = POWER_BLOCK // 2
        self.mf_total = 0
        self.events = []

    def mf_time(self, index):
        """Converter sample at which matched-filter sample index is complete."""
        return (2 * index + 2) * self.ratio - 1

    def chunk_size(self):
        acquisition = self.acquisition
        settled = acquisition.state == TRACK and not (acquisition.blind_handoff and
                                                      not acquisition.lock_seen)
        return (self.chunk_blocks if settled else 1) * self.block_samples

    def run(self, samples):
        position = 0
        total = len(samples)
        while position + self.block_samples <= total:
            whole = (total - position) // self.block_samples * self.block_samples
            size = min(self.chunk_size(), whole)
            self.frontend.set_word(self.acquisition.frequency)
            cic, mf = self.frontend.process(samples[position:position + size])
            position += size

            # acquisition once per power block, with the AGC report at its end and the
            # framer's lock
            self.acquisition.marker_lock = self.demapper.state != FRAMER_SEARCH
            start = False
            for b in range(len(cic) // POWER_BLOCK):
                sample = position - size + (b + 1) * self.block_samples
                settled = bool(self.frontend.settled_reports[(b + 1) * POWER_BLOCK - 1])
                start = self.acquisition.block(cic[b * POWER_BLOCK:(b + 1) * POWER_BLOCK],
                                               sample, settled) or start

            # tracking and demapping of this chunk, then a restart when acquisition asks
            self.track(mf)
            self.mf_total += len(mf)
            if start or self.acquisition.start_request:
                self.acquisition.start_request = False
                self.restart_tracking()
        self.events = sorted(self.acquisition.events + self.events, key=lambda e: e[1])
        return self.demapper.blocks

    def load(self, frequency, phase, known):
        self.load_frequencies.append(self.acquisition.frequency)
        self.tracker.load(frequency, phase, known)

    def restart_tracking(self):
        time = self.mf_time(self.mf_total)
        if self.demapper.state != 0:
            self.demapper.lock_fell(time)
        self.demapper.search()
        self.tracker.start()
        self.demapper.open_loop = True

    def track(self, mf):
        tracker = self.tracker
        first = tracker.symbols

        # each symbol goes to the demapper before the next, so a load takes effect at once
        def sink(z, index, lost):
            self.demapper.open_loop = tracker.mode == HELD
            self.demapper.push(z, self.mf_time(index))
            if lost:
                self.demapper.lock_fell(self.mf_time(index))

        symbols, times, events = tracker.run(mf, self.mf_total, sink)
        for event in events:
            if event[0] == "adjust":
                self.acquisition.adjust(event[1])
            elif event[0] in ("loss", "lock", "slip"):
                time = self.mf_time(times[event[1] - first])
                self.events.append((event[0], time))
                if event[0] == "loss":
                    self.acquisition.loss(time)
        self.acquisition.lock(tracker.locked)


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
