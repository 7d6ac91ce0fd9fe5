# Burst, channel and receiver run end to end
import numpy as np

from . import onair
from .channel import Channel
from .modulator import Modulator
from .receiver import Receiver, decode_blocks


class Scenario:
    def __init__(self, build="large", ratio=1, modulation="qpsk", rolloff=0.35,
                 rate=onair.RATE_1_2, size_class=2, data_blocks=8, lead_symbols=1500,
                 pre_symbols=256, post_symbols=64, seed=1, esn0_db=None, cfo_hz=0.0,
                 drift_hz_s=0.0, ppm=0.0, phase_jumps=(), dropouts=(), rms_lsb=512.0,
                 level=512.0, receiver=None):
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
        self.channel = Channel(self.fs, self.rs, esn0_db, cfo_hz, drift_hz_s, ppm, phase_jumps,
                               dropouts, rms_lsb, seed=seed + 1000)
        self.receiver_options = dict(receiver or {})
        self.receiver_options.setdefault("rolloff", rolloff)

    def transmit(self):
        wave, self.signal_power = self.modulator.burst(self.burst.symbols, lead=self.pre)
        wave = np.concatenate([wave, np.zeros(self.post)])
        return self.channel.apply(wave, self.signal_power)

    def marker_times(self):
        """Converter sample (receiver clock) where each block's marker ends."""
        qm = onair.bits_per_symbol(self.modulation)
        last = self.burst.block_start + 64 // qm - 1
        tx = self.pre + (last + self.modulator.span / 2) * self.sps
        return tx / self.channel.ratio

    def receive(self, samples, iterations=30):
        receiver = Receiver(self.modulator.build, self.modulator.ratio, self.modulation,
                            **self.receiver_options)
        blocks = receiver.run(samples)
        self.events = receiver.events
        return decode_blocks(blocks, self.modulation, iterations)

    def evaluate(self, blocks, window_symbols=48):
        """Matches received blocks to sent ones; lock time counts from burst start."""
        expected = self.marker_times()
        window = window_symbols * self.sps
        matched = {}
        lock = None
        for block in blocks:
            index = int(np.argmin(np.abs(expected - block["time"])))
            if abs(expected[index] - block["time"]) > window:
                continue
            sent = self.burst.blocks[index]
            good = block["word"] == sent.word and not block["uncorrectable"] and \
                np.array_equal(block["bits"], sent.info)
            if lock is None and block["word"] == sent.word and \
                    np.mean(block["bits"] != sent.info) < 0.2:
                lock = (block["time"] - self.pre / self.channel.ratio) / self.sps * \
                    self.channel.ratio
            matched[index] = matched.get(index, False) or good
        first = len(self.lead)
        data = range(first, len(self.burst.blocks))
        errors = sum(1 for i in data if not matched.get(i, False))
        lead_found = sum(1 for i in range(first) if i in matched)
        return {"blocks": len(data), "errors": errors, "lock_symbols": lock,
                "lead_found": lead_found, "received": len(blocks)}
