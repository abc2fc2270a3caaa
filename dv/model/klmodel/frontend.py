"""Samples to channel indices, and de-rate-matching with combining."""

import numpy as np

from . import ratematch


def channel_indices(samples, fe_tables, m):
    """samples (..., E, m) of 4-bit codes -> channel indices (..., E)."""
    samples = np.asarray(samples, dtype=np.int64)
    index = np.asarray(fe_tables.t1)[samples[..., 0], samples[..., 1]]
    for k, table in enumerate(fe_tables.stages(m), start=2):
        index = np.asarray(table)[index, samples[..., k]]
    return index


def combine(profile, fe_tables, x, s, p, k0, harq=None):
    """Channel indices (F, E) in transmission order -> stored values (F, N).

    harq holds the HARQ bytes (F, N) with HARQ_IN, or None.
    """
    x = np.atleast_2d(np.asarray(x, dtype=np.int64))
    frames, e = x.shape
    comb = np.asarray(fe_tables.comb)
    if harq is None:
        y = np.full((frames, profile.n), profile.erasure, dtype=np.int64)
    else:
        y = np.atleast_2d(np.asarray(harq, dtype=np.int64)) & 0x3F
        y = y.copy()
    short = ratematch.shortened(profile, s)
    y[:, short] = profile.known_zero

    buffer = ratematch.circular_buffer(profile, s, p)
    t = buffer.size
    symbols = ratematch.transmission(profile, s, p, k0, e)
    # Positions within one run of T symbols name distinct symbols, so each
    # run is combined at once.
    for start in range(0, e, t):
        stop = min(start + t, e)
        v = symbols[start:stop]
        if harq is None and start == 0:
            y[:, v] = x[:, start:stop]
        else:
            y[:, v] = comb[y[:, v], x[:, start:stop]]
    return y
