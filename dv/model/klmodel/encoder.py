"""Systematic encoder over the cyclic dual-diagonal parity part."""

import numpy as np

from . import gf, ratematch


def parity_labels(profile):
    """Labels d_j (row j) and l_j (row j + 1 mod Mb) of the parity columns."""
    d = [0] * profile.mb
    l_labels = [0] * profile.mb
    for row, column, _, label in profile.circulants:
        j = column - (profile.nb - profile.mb)
        if j < 0:
            continue
        if row == j:
            d[j] = label
        else:
            l_labels[j] = label
    return d, l_labels


def encode(profile, information, s=0):
    """Codewords (F, N) from the K - S unshortened information symbols (F, K - S)."""
    field = gf.field(profile.m)
    mul = field.mul_table
    z = profile.z
    information = np.atleast_2d(np.asarray(information, dtype=np.int64))
    frames = information.shape[0]
    codeword = np.zeros((frames, profile.n), dtype=np.int64)
    codeword[:, : profile.k - s] = information

    # partial syndrome of the information part, per row and offset
    partial = np.zeros((frames, profile.mb, z), dtype=np.int64)
    offsets = np.arange(z)
    for row, column, shift, label in profile.circulants:
        if column >= profile.nb - profile.mb:
            continue
        symbols = column * z + (offsets + shift) % z
        partial[:, row, :] ^= mul[label, codeword[:, symbols]]

    # Row j reads d_j p_j + l_(j-1) p_(j-1) = partial_j. We run the chain from
    # p_0 = 0 and p_0 = 1 and solve the closing row 0 for the true p_0.
    d, l_labels = parity_labels(profile)
    inv = field.inv_table
    mb = profile.mb

    def chain(p0):
        parity = [p0]
        for j in range(1, mb):
            parity.append(mul[inv[d[j]], partial[:, j, :] ^ mul[l_labels[j - 1], parity[j - 1]]])
        return parity

    zero = chain(np.zeros((frames, z), dtype=np.int64))
    one = chain(np.ones((frames, z), dtype=np.int64))
    alpha = zero[mb - 1]
    beta = one[mb - 1] ^ alpha  # linear part of p_(Mb-1) in p_0
    coefficient = d[0] ^ mul[l_labels[mb - 1], beta]
    right = partial[:, 0, :] ^ mul[l_labels[mb - 1], alpha]
    if np.any(coefficient == 0):
        raise ValueError("parity part is singular")
    p0 = mul[inv[coefficient], right]
    parity = chain(p0)
    for j in range(mb):
        start = (profile.nb - mb + j) * z
        codeword[:, start : start + z] = parity[j]
    return codeword


def transmit(profile, codeword, s, p, k0, e):
    """The E transmitted symbols (F, E)."""
    symbols = ratematch.transmission(profile, s, p, k0, e)
    return np.atleast_2d(codeword)[:, symbols]
