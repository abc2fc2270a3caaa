"""Shortening, puncturing and the circular buffer."""

import numpy as np


def shortened(profile, s):
    mask = np.zeros(profile.n, dtype=bool)
    mask[profile.k - s : profile.k] = True
    return mask


def punctured(profile, s, p):
    mask = np.zeros(profile.n, dtype=bool)
    for column in range(profile.nb):
        if profile.puncture_mask >> column & 1:
            mask[column * profile.z : (column + 1) * profile.z] = True
    if p:
        mask[profile.n - p :] = True
    return mask & ~shortened(profile, s)


def circular_buffer(profile, s, p):
    """Symbols B[0] to B[T - 1] in increasing order."""
    sent = ~(shortened(profile, s) | punctured(profile, s, p))
    return np.nonzero(sent)[0]


def transmission(profile, s, p, k0, e):
    """Codeword symbol of every transmission position."""
    buffer = circular_buffer(profile, s, p)
    if buffer.size == 0:
        raise ValueError("T = 0")
    return buffer[(k0 + np.arange(e)) % buffer.size]


def field_errors(profile, s, p, k0, e):
    """Rate-matching fields that make a DECODE or ENCODE DESC_INVALID."""
    errors = []
    if not 1 <= e <= 8192:
        errors.append("E")
    if s >= profile.k:
        errors.append("S")
    if p > profile.n - profile.k:
        errors.append("P")
    if errors:
        return errors
    t = circular_buffer(profile, s, p).size
    if t == 0:
        errors.append("T = 0")
    elif k0 >= t:
        errors.append("K0")
    return errors
