#!/usr/bin/env python3
# Idle-block payload search and check
import argparse
import re
import sys

import numpy as np

MARKER = 0xFF8C_9CDA_3708_A7AD
HDR_MASK = 0x9E37_79B9
IDLE_HEADER = (0, 3, 0)
PAYLOAD_BITS = 512
ROLLOFFS = (0.25, 0.35, 0.5)
MODULATIONS = ("bpsk", "qpsk", "dbpsk", "dqpsk")
SEED = 20
SWEEPS = 6

# band-edge filters of the frequency acquisition: taps and CIC samples per symbol
BAND_EDGE = {"large": (11, 4.8), "small": (17, 8.0)}

# marker search: segment length, frequency bins in cycles per symbol, and the cap on
# the normalized metric at every position other than the marker
SEGMENT = 8
BINS = (0.0, 1 / 32, -1 / 32)
BIAS_LIMIT = 0.002
CORRELATION_CAP = 0.33


def bits_of(value, count):
    return np.array([(value >> k) & 1 for k in range(count)], dtype=np.int64)


def header_bits(rate, block_type, size_class):
    word = (size_class << 4) | (block_type << 2) | rate
    u = bits_of(word, 6)
    j = np.arange(32)
    code = u[0] ^ (u[1] & j) ^ (u[2] & (j >> 1)) ^ (u[3] & (j >> 2)) ^ (u[4] & (j >> 3)) \
        ^ (u[5] & (j >> 4))
    return (code & 1) ^ bits_of(HDR_MASK, 32)


def scrambler(count):
    state = 0x7FFF
    out = np.zeros(count, dtype=np.int64)
    for k in range(count):
        feedback = ((state >> 14) ^ (state >> 13)) & 1
        out[k] = feedback
        state = ((state << 1) | feedback) & 0x7FFF
    return out


MARKER_BITS = bits_of(MARKER, 64)
HEADER_BITS = header_bits(*IDLE_HEADER)
SCRAMBLER = scrambler(PAYLOAD_BITS)


def block_bits(payload):
    return np.concatenate([MARKER_BITS, HEADER_BITS, np.asarray(payload) ^ SCRAMBLER])


def map_bits(bits, modulation, blocks=1):
    """Symbols of a run of identical blocks, unit modulus."""
    bits = np.tile(bits, blocks)
    if modulation == "bpsk":
        return (1.0 - 2.0 * bits).astype(np.complex128)
    if modulation == "dbpsk":
        return (1.0 - 2.0 * (np.cumsum(bits) & 1)).astype(np.complex128)
    pairs = bits.reshape(-1, 2)
    if modulation == "qpsk":
        return ((1 - 2 * pairs[:, 0]) + 1j * (1 - 2 * pairs[:, 1])) / np.sqrt(2)
    step = np.array([0, 1, 3, 2])[pairs[:, 0] * 2 + pairs[:, 1]]
    return np.exp(1j * (np.pi / 4 + np.pi / 2 * (np.cumsum(step) & 3)))


def marker_reference(modulation):
    """Marker symbols as the search expects them, up to a rotation."""
    if modulation in ("bpsk", "qpsk"):
        return map_bits(MARKER_BITS, modulation)
    return map_bits(MARKER_BITS, modulation) * (np.exp(-1j * np.pi / 4) if modulation == "dqpsk"
                                                  else 1.0)


def magnitude(x):
    a, b = np.abs(x.real), np.abs(x.imag)
    return np.maximum(a, b) + 0.375 * np.minimum(a, b)


def search_metric(windows, reference):
    """Normalized marker-search metric of each row of windows, the best frequency bin."""
    length = reference.shape[-1]
    k = np.arange(length)
    power = np.sum(np.abs(windows) ** 2, axis=-1)
    best = np.zeros(windows.shape[0])
    for frequency in BINS:
        z = windows * np.conj(reference) * np.exp(-2j * np.pi * frequency * k)
        segments = z.reshape(len(z), length // SEGMENT, SEGMENT).sum(axis=-1)
        total = magnitude(segments).sum(axis=-1)
        best = np.maximum(best, total ** 2 / (length * np.maximum(power, 1e-30)))
    return best


def correlation(payload, modulation):
    """Search metric at every symbol of a lead-in but the marker's own, and the worst
    position that the payload cannot change (windows over marker and header alone)."""
    qm = 1 if modulation in ("bpsk", "dbpsk") else 2
    period = len(block_bits(payload)) // qm
    symbols = map_bits(block_bits(payload), modulation, blocks=6)
    reference = marker_reference(modulation)
    length = len(reference)
    starts = np.arange(2 * period, 6 * period - length)
    starts = starts[(starts - 2 * period) % period != 0]
    windows = symbols[starts[:, None] + np.arange(length)[None, :]]
    metric = search_metric(windows, reference)
    offset = (starts - 2 * period) % period
    fixed = (offset < (64 + 32) // qm - length + 1) | (offset > period - 1)
    return float(metric.max()), float(metric[fixed].max()) if np.any(fixed) else 0.0


def band_edge_upper(rolloff, taps, sps):
    centre = (taps - 1) / 2
    offset = np.arange(taps) - centre
    k = offset * 2 / sps
    prototype = np.sinc(rolloff * k - 0.5) + np.sinc(rolloff * k + 0.5)
    prototype /= np.sum(prototype)
    edge = (1 + rolloff) / (2 * sps)
    real = np.round(32768 * prototype * np.cos(2 * np.pi * edge * offset))
    imag = np.round(32768 * prototype * np.sin(2 * np.pi * edge * offset))
    return (real + 1j * imag) / 32768, offset


def rrc(t, rolloff):
    t = np.asarray(t, dtype=np.float64)
    a = rolloff
    out = np.empty_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1 / (4 * a)) < 1e-9
    rest = ~(centre | edge)
    out[centre] = 1 - a + 4 * a / np.pi
    out[edge] = a / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * a))
                                  + (1 - 2 / np.pi) * np.cos(np.pi / (4 * a)))
    x = t[rest]
    out[rest] = (np.sin(np.pi * x * (1 - a)) + 4 * a * x * np.cos(np.pi * x * (1 + a))) / (
        np.pi * x * (1 - (4 * a * x) ** 2))
    return out


class Discriminator:
    """Band-edge power difference of a periodic lead-in, by its spectral lines."""

    def __init__(self, modulation, rolloff, build):
        self.modulation = modulation
        self.blocks = 4 if modulation == "dqpsk" else (2 if modulation == "dbpsk" else 1)
        qm = 1 if modulation in ("bpsk", "dbpsk") else 2
        self.period = (64 + 32 + PAYLOAD_BITS) // qm * self.blocks
        lines = np.arange(-self.period, self.period)
        self.index = lines % self.period
        self.frequency = lines / self.period

        # transmit pulse as sent, 64 phases over 8 symbols
        t = np.arange(-4 * 64, 4 * 64 + 1) / 64
        pulse = rrc(t, rolloff)
        shape = np.abs(np.exp(-2j * np.pi * self.frequency[:, None] * t[None, :]) @ pulse) ** 2
        self.taps, self.offset = band_edge_upper(rolloff, *BAND_EDGE[build])
        self.sps = BAND_EDGE[build][1]
        self.shape = shape

    def response(self, shift):
        f = self.frequency + shift
        steer = np.exp(-2j * np.pi * f[:, None] * self.offset[None, :] / self.sps)
        upper = np.abs(steer @ self.taps) ** 2
        lower = np.abs(steer @ np.conj(self.taps)) ** 2
        return self.shape * upper, self.shape * lower

    def prepare(self, step=1e-4):
        self.upper, self.lower = self.response(0.0)
        up_plus, low_plus = self.response(step)
        up_minus, low_minus = self.response(-step)
        self.slope_upper = (up_plus - up_minus) / (2 * step)
        self.slope_lower = (low_plus - low_minus) / (2 * step)

    def lines(self, payload):
        symbols = map_bits(block_bits(payload), self.modulation, self.blocks)
        return (np.abs(np.fft.fft(symbols)) ** 2)[self.index]

    def bias(self, payload):
        """Carrier offset in symbol rates at which the discriminator settles, linearized."""
        weight = self.lines(payload)
        difference = weight @ (self.upper - self.lower)
        slope = weight @ (self.slope_upper - self.slope_lower)
        return -difference / slope

    def settle(self, payload):
        """The same, solved on the exact responses."""
        weight = self.lines(payload)

        def r(shift):
            upper, lower = self.response(shift)
            return weight @ (upper - lower) / (weight @ (upper + lower))

        low, high = -0.02, 0.02
        if r(low) * r(high) > 0:
            return float("nan")
        for _ in range(40):
            middle = (low + high) / 2
            if r(low) * r(middle) <= 0:
                high = middle
            else:
                low = middle
        return (low + high) / 2


def cases():
    return [(m, a, b) for b in BAND_EDGE for m in ("qpsk", "dqpsk") for a in ROLLOFFS]


def cost(payload, discriminators):
    worst_bias = max(abs(d.bias(payload)) for d in discriminators)
    worst_correlation = max(correlation(payload, m)[0] for m in MODULATIONS)
    return worst_bias / BIAS_LIMIT + 50 * max(0.0, worst_correlation - CORRELATION_CAP) / \
        CORRELATION_CAP, worst_bias, worst_correlation


def search(seed=SEED, sweeps=SWEEPS, verbose=True):
    """Greedy bit flips from a seeded random payload, against every case at once."""
    discriminators = [Discriminator(m, a, b) for m, a, b in cases()]
    for d in discriminators:
        d.prepare()
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, PAYLOAD_BITS, dtype=np.int64)
    best = cost(payload, discriminators)
    for sweep in range(sweeps):
        improved = False
        for position in rng.permutation(PAYLOAD_BITS):
            payload[position] ^= 1
            trial = cost(payload, discriminators)
            if trial[0] < best[0]:
                best = trial
                improved = True
            else:
                payload[position] ^= 1
        if verbose:
            print(f"sweep {sweep}: worst bias {best[1]:.5f} Rs, worst search metric "
                  f"{best[2]:.3f}", file=sys.stderr, flush=True)
        if not improved:
            break
    return payload


def words(payload):
    """Payload as eight 64-bit words, bit k in bit k mod 64 of word k / 64."""
    return [int(sum(int(b) << j for j, b in enumerate(payload[64 * w:64 * w + 64])))
            for w in range(PAYLOAD_BITS // 64)]


def check(payload):
    """Print the bias and the correlation cap of a payload, and whether they meet the limits."""
    good = True
    print("FLL bias of a lead-in, noise free (carrier offset where the discriminator is zero)")
    for modulation, rolloff, build in cases():
        d = Discriminator(modulation, rolloff, build)
        bias = d.settle(payload)
        ok = abs(bias) < BIAS_LIMIT
        good &= ok
        print(f"  {build:5s} {modulation:5s} roll-off {rolloff:4.2f}: {bias:+.5f} Rs "
              f"{'ok' if ok else 'OVER'}")
    print(f"marker search metric at every other position of a lead-in (cap {CORRELATION_CAP})")
    for modulation in MODULATIONS:
        worst, fixed = correlation(payload, modulation)
        ok = worst <= CORRELATION_CAP
        good &= ok
        print(f"  {modulation:5s}: worst {worst:.3f}, of which marker and header alone "
              f"{fixed:.3f} {'ok' if ok else 'OVER'}")
    scrambled = np.zeros(PAYLOAD_BITS, dtype=np.int64)
    print("for comparison, the all-zero payload: bias "
          + ", ".join(f"{Discriminator('qpsk', a, 'large').settle(scrambled):+.4f}"
                      for a in ROLLOFFS) + " Rs (QPSK, large build)")
    return good


def table_words(path):
    """IDLE_PAYLOAD words of the generated table package."""
    text = open(path).read()
    body = text[text.index("IDLE_PAYLOAD"):]
    body = body[:body.index("};")]
    return [int(value, 16) for value in re.findall(r"64'h([0-9a-fA-F]+)", body)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true",
                        help="search, then print the bias and correlation achieved")
    parser.add_argument("--table", help="also compare with the IDLE_PAYLOAD of this package")
    args = parser.parse_args()
    payload = search()
    for w in words(payload):
        print(f"{w:016x}")
    good = True
    if args.check:
        good = check(payload)
    if args.table:
        same = table_words(args.table) == words(payload)
        print(f"table {args.table}: {'matches' if same else 'DIFFERS from'} the search")
        good &= same
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
