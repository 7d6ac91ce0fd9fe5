# Layered normalized min-sum decoder
import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

from . import onair

LIFTING_SET = {104: 6, 48: 1}
KNOWN_ZERO = 1.0e6


class Code:
    """One rate and size class: base graph rows in use and the rate-matching map."""

    def __init__(self, rate, size_class, modulation):
        base_graph, lifting, columns = onair.CODE[rate]
        self.lifting = lifting
        self.columns = columns
        self.size = onair.SIZES[size_class]
        self.length = onair.codeblock_length(rate, size_class)
        self.qm = onair.bits_per_symbol(modulation)
        matrix = _load_basegraph(LIFTING_SET[lifting], base_graph)
        total_columns = matrix.shape[1]

        # map each received bit to its position in the punctured buffer
        buffer_length = (total_columns - 2) * lifting
        filler = np.zeros(buffer_length, dtype=bool)
        filler[self.size - 2 * lifting:columns * lifting - 2 * lifting] = True
        positions = np.flatnonzero(~filler)
        positions = np.resize(positions, self.length)
        interleaved = np.arange(self.length).reshape(self.qm, -1).ravel(order="F")
        self.buffer_index = positions[interleaved] + 2 * lifting
        self.filler_index = np.flatnonzero(filler) + 2 * lifting

        # keep the core rows and every row whose parity column is sent
        last_column = int(self.buffer_index.max()) // lifting
        rows = max(4, last_column - columns + 1)
        self.used_columns = columns + rows
        self.layers = []
        for row in range(rows):
            entries = [(c, int(matrix[row, c])) for c in range(self.used_columns)
                       if matrix[row, c] >= 0]
            self.layers.append(entries)

    def channel(self, llr):
        """Received LLRs (batch, E) to column-major channel values (batch, columns, Z)."""
        llr = np.atleast_2d(llr)
        values = np.zeros((llr.shape[0], self.used_columns * self.lifting))
        np.add.at(values, (slice(None), self.buffer_index), llr)
        values[:, self.filler_index] = KNOWN_ZERO
        return values.reshape(llr.shape[0], self.used_columns, self.lifting)


def decode(code, llr, iterations=30, alpha=0.75):
    """Returns information bits (batch, K'), iteration counts and uncorrectable flags."""
    posterior = code.channel(llr)
    batch = posterior.shape[0]
    messages = [np.zeros((batch, len(layer), code.lifting)) for layer in code.layers]
    active = np.ones(batch, dtype=bool)
    used = np.zeros(batch, dtype=np.int64)
    for iteration in range(1, iterations + 1):
        index = np.flatnonzero(active)
        if index.size == 0:
            break
        used[index] = iteration
        for layer, stored in zip(code.layers, messages):
            # gather the shifted variable nodes of this layer
            gathered = np.stack([np.roll(posterior[index, column], -shift, axis=-1)
                                 for column, shift in layer], axis=1)
            extrinsic = gathered - stored[index]
            magnitude = np.abs(extrinsic)
            sign = np.where(extrinsic < 0, -1.0, 1.0)
            order = np.argsort(magnitude, axis=1)
            first = np.take_along_axis(magnitude, order[:, :1], axis=1)
            second = np.take_along_axis(magnitude, order[:, 1:2], axis=1)
            is_first = np.arange(len(layer))[None, :, None] == order[:, :1]
            minimum = np.where(is_first, second, first)
            update = alpha * minimum * sign * np.prod(sign, axis=1, keepdims=True)
            stored[index] = update
            updated = extrinsic + update

            # scatter back with the inverse shift
            for slot, (column, shift) in enumerate(layer):
                posterior[index, column] = np.roll(updated[:, slot], shift, axis=-1)

        # stop blocks whose syndrome is zero
        hard = (posterior[index] < 0).astype(np.int64)
        satisfied = np.ones(index.size, dtype=bool)
        for layer in code.layers:
            parity = np.zeros((index.size, code.lifting), dtype=np.int64)
            for column, shift in layer:
                parity ^= np.roll(hard[:, column], -shift, axis=-1)
            satisfied &= ~parity.any(axis=1)
        active[index[satisfied]] = False

    bits = (posterior.reshape(batch, -1)[:, :code.size] < 0).astype(np.int8)
    return bits, used, active.copy()
