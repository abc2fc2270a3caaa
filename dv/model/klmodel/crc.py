"""CRC-16 (0x1021) and CRC-24 (0x864CFB) over bit streams, MSB-first."""

import numpy as np

POLYNOMIAL = {16: 0x1021, 24: 0x864CFB}


def crc_bits(bits, length):
    """CRC of bit streams (..., n) in stream order, register starting at 0."""
    bits = np.asarray(bits, dtype=np.int64)
    poly = POLYNOMIAL[length]
    top = 1 << (length - 1)
    mask = (1 << length) - 1
    register = np.zeros(bits.shape[:-1], dtype=np.int64)
    for j in range(bits.shape[-1]):
        feedback = ((register & top) != 0).astype(np.int64) ^ bits[..., j]
        register = ((register << 1) & mask) ^ (feedback * poly)
    return register


def field_value(bits, length):
    """The last length bits of each stream read MSB first."""
    bits = np.asarray(bits, dtype=np.int64)[..., -length:]
    weights = 1 << np.arange(length - 1, -1, -1, dtype=np.int64)
    return (bits * weights).sum(axis=-1)


def check(bits, length):
    """(received, computed) of result streams (..., n)."""
    bits = np.asarray(bits, dtype=np.int64)
    return field_value(bits, length), crc_bits(bits[..., :-length], length)


def append(bits, length):
    """Replace the last length bits of each stream with the CRC of the rest."""
    bits = np.array(bits, dtype=np.int64)
    value = crc_bits(bits[..., :-length], length)
    for i in range(length):
        bits[..., bits.shape[-1] - length + i] = (value >> (length - 1 - i)) & 1
    return bits
