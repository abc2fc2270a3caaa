"""Double-precision sum-product decoder over GF(2^m) with the fast Walsh-Hadamard transform."""

import numpy as np

from tabdesign import codes, gf

FLOOR = 1e-30


def walsh_hadamard(values):
    """Unnormalized transform over the last axis (length 2^m)."""
    values = values.copy()
    size = values.shape[-1]
    step = 1
    while step < size:
        shaped = values.reshape(values.shape[:-1] + (size // (2 * step), 2, step))
        low = shaped[..., 0, :].copy()
        high = shaped[..., 1, :]
        shaped[..., 0, :] = low + high
        shaped[..., 1, :] = low - high
        step *= 2
    return values


class SumProduct:
    """Flooding sum-product over one profile, vectorized over frames.

    Messages are probability vectors per circulant and check position, shape
    (frames, C, Z, q). The stop rule is a zero syndrome of the hard decisions
    after a variable-node pass.
    """

    def __init__(self, profile):
        self.profile = profile
        self.field = gf.field(profile.m)
        self.graph = codes_graph(profile)

    def decode(self, posterior, max_iter):
        """posterior (frames, N, q) -> decisions (frames, N), iterations (frames,)."""
        profile, field = self.profile, self.field
        q, z = field.q, profile.z
        frames = posterior.shape[0]
        shifts = self.graph["shift"]
        labels = self.graph["label"]
        columns = self.graph["column"]
        count = len(labels)
        positions = np.arange(z)
        symbol_of = columns[:, None] * z + (positions[None, :] + shifts[:, None]) % z

        log_channel = np.log(np.maximum(posterior, FLOOR))
        decisions_out = np.argmax(posterior, axis=-1)
        iterations_out = np.full(frames, max_iter)
        alive = np.arange(frames)

        v2c = posterior[:, symbol_of, :]
        for iteration in range(1, max_iter + 1):
            c2v = np.empty_like(v2c)

            # check nodes: products in the transform domain, excluding each edge
            for members in self.graph["rows"]:
                spectra = []
                for e in members:
                    permuted = v2c[:, e][..., field.mul[field.inv[labels[e]]]]
                    spectra.append(walsh_hadamard(permuted))
                d = len(members)
                prefix = [np.ones_like(spectra[0])]
                for k in range(d - 1):
                    prefix.append(prefix[-1] * spectra[k])
                suffix = np.ones_like(spectra[0])
                for k in range(d - 1, -1, -1):
                    extrinsic = walsh_hadamard(prefix[k] * suffix) / q
                    extrinsic = np.maximum(extrinsic, FLOOR)
                    extrinsic /= extrinsic.sum(axis=-1, keepdims=True)
                    c2v[:, members[k]] = extrinsic[..., field.mul[labels[members[k]]]]
                    suffix = suffix * spectra[k]

            # variable nodes in the log domain
            total = log_channel.copy()
            logs = np.log(np.maximum(c2v, FLOOR))
            at_symbol = np.zeros((logs.shape[0], count, z, q))
            for e in range(count):
                at_symbol[:, e] = np.roll(logs[:, e], shifts[e], axis=1)
                column = columns[e]
                total[:, column * z : (column + 1) * z] += at_symbol[:, e]
            for e in range(count):
                column = columns[e]
                extrinsic = total[:, column * z : (column + 1) * z] - at_symbol[:, e]
                extrinsic -= extrinsic.max(axis=-1, keepdims=True)
                message = np.exp(extrinsic)
                message /= message.sum(axis=-1, keepdims=True)
                v2c[:, e] = np.roll(message, -shifts[e], axis=1)
            decisions = np.argmax(total, axis=-1)

            done = ~codes.syndrome(profile, decisions).any(axis=1)
            if iteration == max_iter:
                done[:] = True
            if done.any():
                decisions_out[alive[done]] = decisions[done]
                iterations_out[alive[done]] = iteration
                keep = ~done
                alive = alive[keep]
                if alive.size == 0:
                    break
                v2c, log_channel = v2c[keep], log_channel[keep]
        return decisions_out, iterations_out


def codes_graph(profile):
    entries = np.array(profile.circulants, dtype=np.int64)
    rows = []
    for index, entry in enumerate(profile.circulants):
        if not rows or profile.circulants[rows[-1][0]][0] != entry[0]:
            rows.append([])
        rows[-1].append(index)
    return {
        "row": entries[:, 0],
        "column": entries[:, 1],
        "shift": entries[:, 2],
        "label": entries[:, 3],
        "rows": rows,
    }
