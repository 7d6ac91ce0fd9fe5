# Burst, channel and receiver run end to end
import numpy as np

from . import onair
from .channel import Channel
from .modulator import Modulator
from .receiver import Receiver, decode_blocks

# delay of a marker event behind the last marker symbol as sent, in symbols, and the
# distance from it within which an event counts as the sent marker
LOCK_DELAY = 12.5
POSITION_TOLERANCE = 2.5


class Scenario:
    def __init__(self, build="large", ratio=1, modulation="qpsk", rolloff=0.35,
                 rate=onair.RATE_1_2, size_class=2, data_blocks=8, lead_symbols=1500,
                 pre_symbols=256, post_symbols=64, seed=1, esn0_db=None, cfo_hz=0.0,
                 drift_hz_s=0.0, ppm=0.0, phase_jumps=(), dropouts=(), rms_lsb=512.0,
                 level=512.0, acquire_esn0_db=None, acquire_symbols=0, receiver=None):
        self.modulation = modulation
        self.rng = np.random.default_rng(seed)
        self.modulator = Modulator(build, ratio, rolloff, level=level)
        self.fs, self.rs, self.sps = self.modulator.fs, self.modulator.rs, self.modulator.sps
        self.lead = onair.lead_in(modulation, lead_symbols) if lead_symbols else []
        rates = rate if isinstance(rate, (list, tuple)) else [rate]
        self.data = [onair.random_blocks(self.rng, 1, rates[k % len(rates)], size_class)[0]
                     for k in range(data_blocks)]
        self.burst = onair.Burst(self.lead + self.data, modulation)
        self.pre = int(round(pre_symbols * self.sps))
        self.post = int(round(post_symbols * self.sps))
        # noise step from the acquisition level to the test level, in receiver samples
        self.step_sample = None
        steps = ()
        if acquire_esn0_db is not None:
            step = self.pre + acquire_symbols * self.sps
            self.step_sample = int(round(step / (1 + ppm * 1e-6)))
            steps = [(0, acquire_esn0_db), (self.step_sample, esn0_db)]
        self.channel = Channel(self.fs, self.rs, esn0_db, cfo_hz, drift_hz_s, ppm, phase_jumps,
                               dropouts, rms_lsb, seed=seed + 1000, noise_steps=steps)
        self.receiver_options = dict(receiver or {})
        self.receiver_options.setdefault("rolloff", rolloff)

    def transmit(self):
        wave, self.signal_power = self.modulator.burst(self.burst.symbols, lead=self.pre)
        wave = np.concatenate([wave, np.zeros(self.post)])
        return self.channel.apply(wave, self.signal_power)

    def receive(self, samples, iterations=30):
        receiver = Receiver(self.modulator.build, self.modulator.ratio, self.modulation,
                            **self.receiver_options)
        blocks = receiver.run(samples)
        self.events = receiver.events
        self.demapper_events = receiver.demapper.events
        self.receiver = receiver
        return decode_blocks(blocks, self.modulation, iterations)

    def symbols_from_start(self, sample):
        """Receiver converter sample to symbols after the start of the burst."""
        return (sample * self.channel.ratio - self.pre) / self.sps

    def lock_time(self):
        """First marker lock whose header is readable, in symbols from burst start."""
        pending = None
        for event in self.demapper_events:
            if event[0] == "marker lock":
                pending = event[1]
            elif event[0] == "header" and pending is not None:
                return self.symbols_from_start(pending)
            elif event[0] in ("marker lost", "header bad"):
                pending = None
        return None

    def first_lock(self):
        """First marker lock with a readable header: symbols from burst start, word, index."""
        pending = None
        for event in self.demapper_events:
            if event[0] == "marker lock":
                pending = event
            elif event[0] == "header" and pending is not None:
                return self.symbols_from_start(pending[1]), event[2], pending[2]
            elif event[0] in ("marker lost", "header bad"):
                pending = None
        return None

    def true_marker(self, symbols, word=None):
        """Whether a marker event at this time is a sent marker, and its header the sent one."""
        ends = self.burst.block_start + 64 // onair.bits_per_symbol(self.modulation) - 1
        nearest = int(np.argmin(np.abs(ends + LOCK_DELAY - symbols)))
        if abs(ends[nearest] + LOCK_DELAY - symbols) > POSITION_TOLERANCE:
            return False
        return word is None or word == self.burst.blocks[nearest].word

    def carrier_error(self):
        """Carrier error of the coarse estimate when tracking takes over, in symbol rates."""
        acquisition = self.receiver.acquisition
        events = [e for e in acquisition.events if e[0] == "frozen"] or \
            [e for e in acquisition.events if e[0] == "handoff"]
        for event in events:
                true = self.channel.cfo_hz / self.fs * 2 ** 32
                return (true - event[2]) / acquisition.symbol_rate
        return None

    def estimate_errors(self):
        """Errors of the first marker estimate and of the idle-block estimate after it, in
        symbol rates, against the carrier left after the NCO."""
        loads = self.receiver.tracker.loads
        if not loads:
            return None, None
        symbol_rate = self.receiver.acquisition.symbol_rate * self.channel.ratio
        true = (self.channel.cfo_hz / self.fs * 2 ** 32 - self.receiver.load_frequencies[0]) \
            / symbol_rate
        marker = loads[0][1] - true
        refined = None
        if loads[0][3] and len(loads) > 1 and not loads[1][3]:
            refined = marker + loads[1][1]
        return marker, refined

    def marker_locked(self, sample):
        """Whether the framer follows the blocks at a receiver sample."""
        locked = False
        for event in self.demapper_events:
            if event[1] > sample:
                break
            locked = event[0] in ("marker lock", "header")
        return locked

    def evaluate(self, blocks):
        """Matches decoded blocks to the sent data blocks in order, as the testbench does."""
        good = set()
        following = 0
        for block in blocks:
            if block["uncorrectable"]:
                continue
            for j in range(following, len(self.data)):
                sent = self.data[j]
                if block["word"] == sent.word and np.array_equal(block["bits"], sent.info):
                    good.add(j)
                    following = j + 1
                    break
        acquired = self.step_sample is None or self.marker_locked(self.step_sample)
        return {"blocks": len(self.data), "errors": len(self.data) - len(good),
                "lock_symbols": self.lock_time(), "received": len(blocks), "acquired": acquired}
