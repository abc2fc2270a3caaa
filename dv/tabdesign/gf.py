"""GF(2^m) tables for the designer and the accuracy reference."""

import numpy as np

POLYNOMIALS = {2: 0b111, 3: 0b1011, 4: 0b10011, 5: 0b100101, 6: 0b1000011}


class Field:
    def __init__(self, m):
        self.m = m
        self.q = 1 << m
        q = self.q

        # log and antilog tables over the primitive element x
        exp = np.zeros(2 * q, dtype=np.int64)
        log = np.zeros(q, dtype=np.int64)
        value = 1
        for power in range(q - 1):
            exp[power] = value
            log[value] = power
            value <<= 1
            if value & q:
                value ^= POLYNOMIALS[m]
        exp[q - 1 : 2 * q - 2] = exp[: q - 1]
        self.exp = exp[: q - 1].copy()
        self.log = log

        mul = np.zeros((q, q), dtype=np.int64)
        for a in range(1, q):
            for b in range(1, q):
                mul[a, b] = exp[log[a] + log[b]]
        self.mul = mul
        self.inv = np.zeros(q, dtype=np.int64)
        for a in range(1, q):
            self.inv[a] = exp[(q - 1 - log[a]) % (q - 1)]

        # xor[x, i] = x + i, the symbol that pairs with i to give x
        symbols = np.arange(q)
        self.xor = symbols[:, None] ^ symbols[None, :]

    def power(self, exponent):
        return int(self.exp[exponent % (self.q - 1)])


_FIELDS = {}


def field(m):
    if m not in _FIELDS:
        _FIELDS[m] = Field(m)
    return _FIELDS[m]
