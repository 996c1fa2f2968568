import numpy as np


def _packed(h):
    rows, columns = h.shape
    width = -(-columns // 64)
    packed = np.zeros((rows, width * 8), dtype=np.uint8)
    packed[:, :-(-columns // 8)] = np.packbits(h, axis=1, bitorder="little")
    return packed.view(np.uint64)


class Encoder:
    """Codewords of any legal code, from the null space of its expanded H over GF(2).

    Elimination takes pivots from the last column backwards, so when the parity part has
    full rank the free columns are exactly the information columns and encode() is
    systematic. dimension is the null space's dimension (at least K).
    """

    def __init__(self, code):
        self.code = code
        h = code.expand()
        order = np.arange(code.n)[::-1]
        rows = _packed(h[:, order])

        pivots, rank = [], 0
        for position in range(code.n):
            word, bit = divmod(position, 64)
            mask = np.uint64(1) << np.uint64(bit)
            hits = np.flatnonzero(rows[rank:, word] & mask)
            if not hits.size:
                continue
            pivot = rank + hits[0]
            if pivot != rank:
                rows[[rank, pivot]] = rows[[pivot, rank]]
            others = np.flatnonzero(rows[:, word] & mask)
            others = others[others != rank]
            rows[others] ^= rows[rank]
            pivots.append(position)
            rank += 1
            if rank == rows.shape[0]:
                break

        reduced = np.unpackbits(rows[:rank].view(np.uint8), axis=1, bitorder="little")[:, :code.n]
        free = np.setdiff1d(np.arange(code.n), pivots)
        self.rank = rank
        self.pivot_columns = order[pivots]
        self.free_columns = order[free]
        self.dimension = free.size
        self._solve = reduced[:, free].astype(np.float32)
        self.systematic = np.array_equal(np.sort(self.free_columns), np.arange(code.k))

    def _word(self, free_bits):
        word = np.zeros(self.code.n, dtype=np.uint8)
        word[self.free_columns] = free_bits
        if self.rank:
            parity = self._solve @ free_bits.astype(np.float32)
            word[self.pivot_columns] = parity.astype(np.int64) & 1
        return word

    def random_codeword(self, rng):
        """A uniformly drawn codeword, N bits (uint8)."""
        return self._word(rng.integers(0, 2, self.dimension, dtype=np.uint8))

    def encode(self, info):
        """The codeword whose first K bits are info; needs a systematic code."""
        if not self.systematic:
            raise ValueError("the parity part of this code is singular")
        info = np.asarray(info, dtype=np.uint8)
        return self._word(info[self.free_columns])

    def basis(self):
        """Null-space basis, one codeword a row, uint8 (dimension, N)."""
        return np.array([self._word(np.eye(self.dimension, dtype=np.uint8)[i])
                         for i in range(self.dimension)])


def random_codeword(rng, code):
    return Encoder(code).random_codeword(rng)
