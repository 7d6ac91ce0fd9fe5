# On-air block format
import numpy as np
from py3gpp import nrLDPCEncode, nrRateMatchLDPC

MARKER = 0xFF8C9CDA3708A7AD
HEADER_MASK = 0x9E3779B9
MARKER_BITS = np.array([(MARKER >> k) & 1 for k in range(64)], dtype=np.int8)
MASK_BITS = np.array([(HEADER_MASK >> j) & 1 for j in range(32)], dtype=np.int8)

UNCODED, RATE_1_2, RATE_2_3, RATE_4_5 = 0, 1, 2, 3
FRAME_START, FRAME_CONT, CONTROL, IDLE = 0, 1, 2, 3
SIZES = (512, 768, 1024)
MODULATIONS = ("bpsk", "qpsk", "dbpsk", "dqpsk")

# code parameters per rate: base graph, lifting size, information columns
CODE = {RATE_1_2: (2, 104, 10), RATE_2_3: (2, 104, 10), RATE_4_5: (1, 48, 22)}
RATE_FRACTION = {UNCODED: (1, 1), RATE_1_2: (1, 2), RATE_2_3: (2, 3), RATE_4_5: (4, 5)}


def bits_per_symbol(modulation):
    return 1 if modulation in ("bpsk", "dbpsk") else 2


def codeblock_length(rate, size_class):
    num, den = RATE_FRACTION[rate]
    return SIZES[size_class] * den // num


def block_symbols(modulation, rate, size_class):
    return (96 + codeblock_length(rate, size_class)) // bits_per_symbol(modulation)


# Reed-Muller (32,6) generator, row i is the contribution of u_i
RM_GENERATOR = np.array(
    [[1] * 32] + [[(j >> i) & 1 for j in range(32)] for i in range(5)], dtype=np.int8)
HADAMARD = np.array([[1 - 2 * (bin(j & k).count("1") & 1) for j in range(32)]
                     for k in range(32)], dtype=np.float64)


def header_word(rate, block_type, size_class):
    return (size_class << 4) | (block_type << 2) | rate


def header_fields(word):
    return word & 3, (word >> 2) & 3, (word >> 4) & 3


def header_bits(rate, block_type, size_class):
    word = header_word(rate, block_type, size_class)
    u = np.array([(word >> i) & 1 for i in range(6)], dtype=np.int8)
    code = (u @ RM_GENERATOR) & 1
    return (code ^ MASK_BITS).astype(np.int8)


def decode_header(soft):
    """Soft header values (positive means bit 0) to (word, metric)."""
    unmasked = np.asarray(soft, dtype=np.float64) * (1 - 2 * MASK_BITS)
    spectrum = HADAMARD @ unmasked
    index = int(np.argmax(np.abs(spectrum)))
    u0 = 1 if spectrum[index] < 0 else 0
    word = u0 | (index << 1)
    metric = abs(spectrum[index]) / max(np.sum(np.abs(unmasked)), 1e-30)
    return word, metric


def scrambler_sequence(length):
    state = 0x7FFF
    out = np.zeros(length, dtype=np.int8)
    for k in range(length):
        feedback = ((state >> 14) ^ (state >> 13)) & 1
        out[k] = feedback
        state = ((state << 1) | feedback) & 0x7FFF
    return out


SCRAMBLER = scrambler_sequence(2048)


def encode_codeblock(info, rate, modulation):
    """Information bits to the E rate-matched and interleaved bits, before scrambling."""
    info = np.asarray(info, dtype=np.int8)
    if rate == UNCODED:
        return info.copy()
    base_graph, lifting, columns = CODE[rate]
    size = len(info)
    message = -np.ones((lifting * columns, 1), dtype=np.int64)
    message[:size, 0] = info
    coded = nrLDPCEncode(message, base_graph)
    num, den = RATE_FRACTION[rate]
    length = size * den // num
    qm = "BPSK" if bits_per_symbol(modulation) == 1 else "QPSK"
    return nrRateMatchLDPC(coded, length, 0, qm, 1).astype(np.int8)


class Block:
    def __init__(self, rate, block_type, size_class, info):
        self.rate = rate
        self.block_type = block_type
        self.size_class = size_class
        self.info = np.asarray(info, dtype=np.int8)

    @property
    def word(self):
        return header_word(self.rate, self.block_type, self.size_class)

    def bits(self, modulation):
        coded = encode_codeblock(self.info, self.rate, modulation)
        coded ^= SCRAMBLER[:len(coded)]
        return np.concatenate([MARKER_BITS, header_bits(self.rate, self.block_type,
                                                        self.size_class), coded])


# idle-block payload of the on-air format, eight 64-bit words, bit k in bit k mod 64 of
# word k / 64
IDLE_WORDS = (0x414A7856C537C091, 0xF0ECC046793723B8, 0xE4958AB477661C16, 0x735539AC8F534ABA,
              0xE55109ED8087B408, 0x4693E4F4D899C8F7, 0x7DE3FAB96D0AB223, 0x4E3A5173FE9183CC)
IDLE_PAYLOAD = np.array([(IDLE_WORDS[k // 64] >> (k % 64)) & 1 for k in range(512)], dtype=np.int8)


def idle_block():
    return Block(UNCODED, IDLE, 0, IDLE_PAYLOAD)


def lead_in(modulation, symbols=1500):
    """Idle blocks lasting the acquisition time plus one block."""
    per_block = block_symbols(modulation, UNCODED, 0)
    count = -(-(symbols + per_block) // per_block)
    return [idle_block() for _ in range(count)]


def random_blocks(rng, count, rate, size_class=2, block_type=FRAME_CONT):
    return [Block(rate, block_type, size_class,
                  rng.integers(0, 2, SIZES[size_class], dtype=np.int8)) for _ in range(count)]


def map_bits(bits, modulation):
    """Bits of a whole burst to unit-energy symbols."""
    bits = np.asarray(bits, dtype=np.int64)
    if modulation == "bpsk":
        return (1.0 - 2.0 * bits).astype(np.complex128)
    if modulation == "qpsk":
        pairs = bits.reshape(-1, 2)
        return ((1 - 2 * pairs[:, 0]) + 1j * (1 - 2 * pairs[:, 1])) / np.sqrt(2)
    if modulation == "dbpsk":
        return (1.0 - 2.0 * (np.cumsum(bits) & 1)).astype(np.complex128)
    pairs = bits.reshape(-1, 2)
    # phase step in quarter turns: 00 -> 0, 01 -> +1, 11 -> 2, 10 -> -1
    step = np.array([0, 1, 3, 2])[pairs[:, 0] * 2 + pairs[:, 1]]
    quarter = np.cumsum(step) & 3
    return np.exp(1j * (np.pi / 4 + np.pi / 2 * quarter))


class Burst:
    """A burst of blocks with the symbol index where each block starts."""

    def __init__(self, blocks, modulation):
        self.blocks = blocks
        self.modulation = modulation
        qm = bits_per_symbol(modulation)
        streams = [block.bits(modulation) for block in blocks]
        lengths = np.array([len(s) // qm for s in streams])
        self.block_start = np.concatenate([[0], np.cumsum(lengths)[:-1]])
        self.bits = np.concatenate(streams)
        self.symbols = map_bits(self.bits, modulation)
