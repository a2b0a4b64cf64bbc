import numpy as np


def degree(poly):
    return poly.bit_length() - 1


def remainder_slow(value, poly):
    """Bit-serial long division over GF(2), used to build the tables."""
    deg = degree(poly)
    while value.bit_length() - 1 >= deg:
        value ^= poly << (value.bit_length() - 1 - deg)
    return value


class Remainder:
    """value mod poly over GF(2), a table per input byte."""

    def __init__(self, poly, in_bits):
        self.poly = poly
        self.in_bits = in_bits
        self.nbytes = (in_bits + 7) // 8
        self.tables = []
        for position in range(self.nbytes):
            base = [remainder_slow(byte << (8 * position), poly) for byte in range(256)]
            self.tables.append(base)

    def __call__(self, value):
        result = 0
        tables = self.tables
        for position in range(self.nbytes):
            byte = (value >> (8 * position)) & 0xFF
            if byte:
                result ^= tables[position][byte]
        return result

    def matrix(self):
        """Bit matrix M (deg x in_bits) with remainder bits = M @ input bits mod 2."""
        deg = degree(self.poly)
        columns = np.zeros((deg, self.in_bits), dtype=np.uint8)
        for bit in range(self.in_bits):
            rem = remainder_slow(1 << bit, self.poly)
            for row in range(deg):
                columns[row, bit] = (rem >> row) & 1
        return columns


def bits_of(values, width):
    """Rows of little-endian bits for a list of Python integers."""
    out = np.zeros((len(values), width), dtype=np.uint8)
    for index, value in enumerate(values):
        for word in range((width + 63) // 64):
            chunk = (value >> (64 * word)) & ((1 << 64) - 1)
            span = min(64, width - 64 * word)
            out[index, 64 * word:64 * word + span] = (
                (np.uint64(chunk) >> np.arange(span, dtype=np.uint64)) & np.uint64(1)).astype(np.uint8)
    return out


def remainders_by_matrix(matrix, values):
    bits = bits_of(values, matrix.shape[1])
    product = (bits.astype(np.int64) @ matrix.T.astype(np.int64)) & 1
    weights = (1 << np.arange(matrix.shape[0], dtype=np.int64))
    return [int(x) for x in (product * weights).sum(axis=1)]
