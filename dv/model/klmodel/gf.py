"""GF(2^m) arithmetic for m = 2 to 6 in the polynomial basis."""

import numpy as np

POLYNOMIALS = {2: 0b111, 3: 0b1011, 4: 0b10011, 5: 0b100101, 6: 0b1000011}


def _multiply_slow(a, b, m):
    poly = POLYNOMIALS[m]
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a >> m:
            a ^= poly
    return product


class Field:
    """Lookup tables of one field, indexable with NumPy arrays."""

    def __init__(self, m):
        if m not in POLYNOMIALS:
            raise ValueError(f"m = {m} is not supported")
        self.m = m
        self.q = 1 << m
        q = self.q
        self.mul_table = np.array(
            [[_multiply_slow(a, b, m) for b in range(q)] for a in range(q)], dtype=np.uint8
        )
        inverse = np.zeros(q, dtype=np.uint8)
        for a in range(1, q):
            inverse[a] = int(np.nonzero(self.mul_table[a] == 1)[0][0])
        self.inv_table = inverse
        self.alpha = 2

    def mul(self, a, b):
        return self.mul_table[a, b]

    def inv(self, a):
        if np.any(np.asarray(a) == 0):
            raise ZeroDivisionError("inverse of 0")
        return self.inv_table[a]

    def div(self, a, b):
        return self.mul_table[a, self.inv(b)]

    def power(self, exponent):
        value = 1
        for _ in range(exponent % (self.q - 1)):
            value = int(self.mul_table[value, self.alpha])
        return value


_FIELDS = {}


def field(m):
    if m not in _FIELDS:
        _FIELDS[m] = Field(m)
    return _FIELDS[m]
