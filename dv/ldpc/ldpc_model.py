# LDPC codec reference model

import functools

import numpy as np
from py3gpp.nrDLSCHInfo import getBGNInfo, getCBSInfo
from py3gpp.nrLDPCEncode import _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

RATES = {0: None, 1: (1, 2), 2: (2, 3), 3: (4, 5)}
SIZES = {0: 512, 1: 768, 2: 1024}
MODULATIONS = {1: "BPSK", 2: "QPSK"}
LLR_MAX = 31

# One LLR step is 0.375 nat at the demapper output
LLR_SCALE = 1 / 0.375


class Code:
    def __init__(self, rate):
        numerator, denominator = RATES[rate]
        self.bgn = getBGNInfo(1024, numerator / denominator)["BGN"]
        info = getCBSInfo(1024, self.bgn)
        self.zc = int(info["Zc"])
        self.k = int(info["K"])
        self.kb = self.k // self.zc
        self.n = (self.kb + (42 if self.bgn == 2 else 46) - 2) * self.zc

        # Look up the set index as TS 38.212 Table 5.3.2-1 does
        sets = [2, 3, 5, 7, 9, 11, 13, 15]
        self.ils = next(i for i, a in enumerate(sets) if self.zc % a == 0 and (self.zc // a) & (self.zc // a - 1) == 0)
        shifts = _load_basegraph(self.ils, self.bgn).astype(int)
        self.shift = np.where(shifts >= 0, shifts % self.zc, -1)
        self.rows, self.cols = self.shift.shape


@functools.lru_cache(maxsize=None)
def code(rate):
    return Code(rate)


class Block:
    """Positions of one (rate, size, Qm) block in the full lifted codeword."""

    def __init__(self, rate, size, qm):
        self.rate, self.size, self.qm = rate, size, qm
        self.kprime = SIZES[size]
        if rate == 0:
            self.e = self.kprime
            return
        numerator, denominator = RATES[rate]
        self.e = self.kprime * denominator // numerator
        self.code = c = code(rate)
        z = c.zc

        # Read the circular buffer from k0 = 0, skipping filler bits
        buffer = np.arange(2 * z, 2 * z + c.n)
        buffer = buffer[(buffer < self.kprime) | (buffer >= c.k)]
        assert self.e <= buffer.size
        sent = buffer[: self.e]

        # Interleave for Qm rows
        self.position = sent.reshape(qm, self.e // qm).T.reshape(-1)

        self.filler = np.zeros(c.cols * z, bool)
        self.filler[self.kprime : c.k] = True
        last_column = int(sent.max()) // z
        self.layers = max(4, last_column - c.kb + 1)
        used = c.shift[: self.layers] >= 0
        self.columns = [
            column for column in range(c.cols)
            if used[:, column].any() and not self.filler[column * z : (column + 1) * z].all()
        ]


def encode(info, rate, qm):
    """Encode and rate match rows of K' bits with py3gpp, returning the E interleaved bits of each row."""
    info = np.atleast_2d(info)
    block = Block(rate, size_of(info.shape[1]), qm)
    if rate == 0:
        return info.astype(np.int8)
    c = block.code
    segments = np.full((c.k, info.shape[0]), -1, int)
    segments[: block.kprime] = info.T
    coded = nrLDPCEncode(segments, c.bgn).astype(int)
    matched = [nrRateMatchLDPC(coded[:, [i]], block.e, 0, MODULATIONS[qm], 1) for i in range(info.shape[0])]
    return np.array(matched, np.int8)


def size_of(kprime):
    return {v: k for k, v in SIZES.items()}[kprime]


def syndrome_ok(word, block):
    """Check a full codeword (punctured columns included) against the block's layers."""
    c = block.code
    z = c.zc
    lanes = np.arange(z)
    for row in range(block.layers):
        parity = np.zeros(z, np.int8)
        for column in range(c.cols):
            s = c.shift[row, column]
            if s >= 0:
                parity ^= word[column * z + (lanes + s) % z]
        if parity.any():
            return False
    return True


def channel_llr(bits, qm, esn0_db, rng, scale=LLR_SCALE, quantize=True):
    """AWGN channel LLRs, positive for bit 0, in sent order."""
    bits = np.asarray(bits)
    if esn0_db is None:
        return np.where(bits == 0, LLR_MAX, -LLR_MAX)
    if esn0_db == -np.inf:
        return rng.integers(-LLR_MAX - 1, LLR_MAX + 1, bits.shape)

    # Normalize each I or Q amplitude to 1, so the noise variance per component is Qm / (2 Es/N0)
    sigma2 = qm / (2.0 * 10.0 ** (esn0_db / 10.0))
    y = (1.0 - 2.0 * bits) + np.sqrt(sigma2) * rng.standard_normal(bits.shape)
    llr = scale * 2.0 * y / sigma2
    if not quantize:
        return llr
    return np.clip(np.rint(llr), -LLR_MAX, LLR_MAX).astype(int)


class Decoder:
    """Layered normalized min-sum, in floating point or in the decoder's fixed point."""

    def __init__(self, fixed=False, iterations=30, alpha=0.75, posterior_bits=8, magnitude_bits=6, norm_offset=0):
        self.fixed = fixed
        self.norm_offset = norm_offset
        self.iterations = min(max(iterations, 1), 30)
        self.alpha = alpha
        self.posterior_max = 2 ** (posterior_bits - 1) - 1
        self.magnitude_max = 2 ** magnitude_bits - 1
        self.known = self.posterior_max if fixed else 1e6

    def normalize(self, magnitude):
        if not self.fixed:
            return self.alpha * magnitude
        return (magnitude * int(self.alpha * 4) + self.norm_offset) >> 2

    def saturate(self, value):
        if not self.fixed:
            return value
        return np.clip(value, -self.posterior_max, self.posterior_max)

    def decode(self, llr, block):
        """Decode a batch of sent-order LLR rows; return bits, iteration counts and uncorrectable flags."""
        llr = np.atleast_2d(llr)
        batch = llr.shape[0]
        if block.rate == 0:
            return (llr < 0).astype(np.int8), np.zeros(batch, int), np.zeros(batch, bool)

        c = block.code
        z = c.zc
        lanes = np.arange(z)
        dtype = np.int32 if self.fixed else np.float64

        # De-rate-match into the lifted codeword
        posterior = np.zeros((batch, c.cols * z), dtype)
        posterior[:, block.position] = llr
        posterior[:, block.filler] = self.known
        posterior = posterior.reshape(batch, c.cols, z)
        filler = block.filler.reshape(c.cols, z)

        # Build the gather index of every layer
        layers = []
        for row in range(block.layers):
            columns = [col for col in block.columns if c.shift[row, col] >= 0]
            index = np.array([(lanes + c.shift[row, col]) % z for col in columns])
            layers.append((np.array(columns), index, filler[columns, :][np.arange(len(columns))[:, None], index]))
        messages = [np.zeros((batch, len(layer[0]), z), dtype) for layer in layers]

        iterations = np.zeros(batch, int)
        active = np.arange(batch)
        for iteration in range(1, self.iterations + 1):
            p = posterior[active]
            parity_ok = np.ones(len(active), bool)
            unchanged = np.ones(len(active), bool)
            for (columns, index, known), message in zip(layers, messages):
                read = p[:, columns[:, None], index]
                q = self.saturate(read - message[active])

                # Find both minima and the sign product
                magnitude = np.abs(q)
                if self.fixed:
                    magnitude = np.minimum(magnitude, self.magnitude_max)
                first = np.argmin(magnitude, axis=1)
                min1 = np.take_along_axis(magnitude, first[:, None, :], 1)
                masked = magnitude.copy()
                np.put_along_axis(masked, first[:, None, :], np.iinfo(np.int32).max if self.fixed else np.inf, 1)
                min2 = masked.min(axis=1, keepdims=True)
                negative = q < 0
                sign = np.logical_xor.reduce(negative, axis=1, keepdims=True)

                # Form new messages and update posteriors
                is_first = np.arange(q.shape[1])[None, :, None] == first[:, None, :]
                r_new = self.normalize(np.where(is_first, min2, min1))
                r_new = np.where(negative ^ sign, -r_new, r_new)
                written = self.saturate(q + r_new)
                written[:, known] = self.known
                p[:, columns[:, None], index] = written
                message[active] = r_new

                # Track the parity of what this layer wrote and any change of hard decision
                hard = written < 0
                parity_ok &= ~np.logical_xor.reduce(hard, axis=1).any(axis=1)
                unchanged &= ~(hard != (read < 0)).any(axis=(1, 2))
            posterior[active] = p

            # Stop blocks that passed both checks
            iterations[active] = iteration
            active = active[~(parity_ok & unchanged)]
            if active.size == 0:
                break

        bits = (posterior.reshape(batch, -1)[:, : block.kprime] < 0).astype(np.int8)
        uncorrectable = np.zeros(batch, bool)
        uncorrectable[active] = True
        return bits, iterations, uncorrectable


def check_facts():
    """Cross-check the on-air code parameters against py3gpp and return them as text lines."""
    expected = {1: (2, 104, 6, 1040, 5200), 2: (2, 104, 6, 1040, 5200), 3: (1, 48, 1, 1056, 3168)}
    rng = np.random.default_rng(1)
    lines = []
    for rate, (bgn, zc, ils, k, n) in expected.items():
        c = code(rate)
        got = (c.bgn, c.zc, c.ils, c.k, c.n)
        if got != (bgn, zc, ils, k, n):
            raise AssertionError(f"rate {rate}: BG, Zc, iLS, K, N = {got}, expected {(bgn, zc, ils, k, n)}")
        for size, kprime in SIZES.items():
            for qm in MODULATIONS:
                block = Block(rate, size, qm)
                info = rng.integers(0, 2, kprime)
                sent = encode(info, rate, qm)[0]
                segment = np.concatenate((info, np.full(k - kprime, -1)))[:, None]
                coded = nrLDPCEncode(segment, c.bgn)[:, 0]
                if sent.size != block.e:
                    raise AssertionError(f"rate {rate} K' {kprime}: py3gpp gave E = {sent.size}, expected {block.e}")
                if np.count_nonzero(coded == -1) != k - kprime:
                    raise AssertionError(f"rate {rate} K' {kprime}: filler count {np.count_nonzero(coded == -1)}")

                # Compare the own rate-matching map and parity checks with py3gpp
                full = np.concatenate((info[: 2 * zc], np.maximum(coded, 0))).astype(np.int8)
                if not np.array_equal(full[block.position], sent):
                    raise AssertionError(f"rate {rate} K' {kprime} Qm {qm}: rate matching differs from py3gpp")
                if not syndrome_ok(full, block):
                    raise AssertionError(f"rate {rate} K' {kprime}: py3gpp codeword fails the parity checks")
                alternate = nrLDPCEncode(segment, c.bgn, "thangaraj")
                if not np.array_equal(alternate[:, 0], coded):
                    raise AssertionError(f"rate {rate} K' {kprime}: py3gpp encoders disagree")
        lines.append(
            f"rate {rate}: BG{bgn} Zc {zc} iLS {ils} K {k} N {n} fillers {k - 1024} "
            f"E {[Block(rate, s, 1).e for s in SIZES]} layers {[Block(rate, s, 1).layers for s in SIZES]}"
        )
    return lines
